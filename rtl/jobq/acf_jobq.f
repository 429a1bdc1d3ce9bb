acf_jobq_pkg.sv
acf_jobq_admit.sv
acf_jobq_pending.sv
acf_jobq_dispatch.sv
acf_jobq_table.sv
acf_jobq_order.sv
acf_jobq_soft_order.sv
acf_jobq_ring.sv
acf_jobq_contexts.sv
acf_jobq_launch.sv
acf_jobq_flags.sv
acf_jobq_restart.sv
acf_jobq_soft_verdicts.sv
acf_jobq_soft_start.sv
acf_jobq_soft_update.sv
acf_jobq_soft_done.sv
acf_jobq_soft.sv
acf_jobq.sv

[tasks]
safety
progress
cover
soft
soft_progress
soft_cover
parity
parity_bmc
parity_progress
parity_cover
parity_late
soft_cover_deep
parity_cover_deep
parity_algorithm

[options]
safety: mode prove
progress: mode prove
cover: mode cover
cover: depth 24
safety: depth 2
progress: depth 17
soft: mode prove
soft: depth 2
soft_progress: mode prove
soft_progress: depth 22
soft_progress: vcd off
soft_cover: mode cover
soft_cover: depth 15
soft_cover: vcd off
parity: mode prove
parity: depth 3
parity_bmc: mode bmc
parity_bmc: depth 15
parity_progress: mode prove
parity_progress: depth 20
parity_progress: vcd off
parity_cover: mode cover
parity_cover: depth 19
parity_cover: vcd off
parity_late: mode bmc
soft_cover_deep: mode cover
soft_cover_deep: depth 36
soft_cover_deep: vcd off
parity_cover_deep: mode cover
parity_cover_deep: depth 36
parity_cover_deep: vcd off
parity_late: depth 28
parity_algorithm: mode prove
parity_algorithm: depth 3

[engines]
safety: smtbmc bitwuzla
progress: smtbmc bitwuzla
cover: smtbmc yices
soft: smtbmc bitwuzla
soft_progress: smtbmc bitwuzla
soft_cover: btor btormc
parity: smtbmc bitwuzla
parity_bmc: abc bmc3
parity_progress: smtbmc bitwuzla
parity_cover: btor btormc
parity_late: smtbmc bitwuzla
soft_cover_deep: btor btormc
parity_cover_deep: btor btormc
parity_algorithm: smtbmc bitwuzla

[script]
safety: read_slang --top acf_jobq_formal -F jobq.f
progress: read_slang --top acf_jobq_formal -G PROGRESS=1 -F jobq.f
cover: read_slang --top acf_jobq_formal -F jobq.f
soft: read_slang --top acf_jobq_formal -G SOFT=1 -F jobq.f
soft_progress: read_slang --top acf_jobq_formal -G SOFT=1 -G PROGRESS=1 -F jobq.f
soft_cover: read_slang --top acf_jobq_formal -G SOFT=1 -F jobq.f
parity: read_slang --top acf_jobq_formal -G SOFT=1 -G FLAGS=1 -F jobq.f
parity_bmc: read_slang --top acf_jobq_formal -G SOFT=1 -G FLAGS=1 -F jobq.f
parity_progress: read_slang --top acf_jobq_formal -G SOFT=1 -G FLAGS=1 -G PROGRESS=1 -F jobq.f
parity_cover: read_slang --top acf_jobq_formal -G SOFT=1 -G FLAGS=1 -F jobq.f
parity_late: read_slang --top acf_jobq_formal -G SOFT=1 -G FLAGS=1 -F jobq.f
soft_cover_deep: read_slang --top acf_jobq_formal -G SOFT=1 -G DEEP_COVER=1 -F jobq.f
parity_cover_deep: read_slang --top acf_jobq_formal -G SOFT=1 -G FLAGS=1 -G DEEP_COVER=1 -F jobq.f
parity_algorithm: read_slang --top acf_jobq_formal -G SOFT=1 -G FLAGS=1 -F jobq.f
prep -top acf_jobq_formal
progress: chformal -assert2assume t:$check acf_jobq_formal/g_progress.* %d
soft_progress: chformal -assert2assume t:$check acf_jobq_formal/g_progress.* acf_jobq_formal/g_soft_progress.* %u %d
parity_progress: chformal -assert -remove acf_jobq_formal/g_progress.* acf_jobq_formal/g_soft_progress.* %u
parity_progress: chformal -assert2assume t:$check acf_jobq_formal/g_restart_progress.* %d
parity_bmc: chformal -assert -remove t:$check acf_jobq_formal/a_tag_single acf_jobq_formal/a_handover_once acf_jobq_formal/a_complete_once acf_jobq_formal/a_index_free acf_jobq_formal/g_parity.a_corrupt_not_ok acf_jobq_formal/g_parity.a_restart_limit acf_jobq_formal/g_parity.a_restart_count acf_jobq_formal/g_parity.a_hard_restarts acf_jobq_formal/g_parity.a_state_error_record acf_jobq_formal/g_parity.a_attempt_fresh acf_jobq_formal/g_parity.a_stale_dropped acf_jobq_formal/g_parity.a_line_drained acf_jobq_formal/g_soft.a_phase_algorithm %u %u %u %u %u %u %u %u %u %u %u %u %d
soft_cover: chformal -assert -remove
parity_cover: chformal -assert -remove
soft_cover_deep: chformal -assert -remove
parity_cover_deep: chformal -assert -remove
parity_algorithm: chformal -assert2assume t:$check acf_jobq_formal/g_soft.a_phase_algorithm acf_jobq_formal/g_soft.a_soft_algorithm %u %d
parity_late: chformal -assert -remove t:$check acf_jobq_formal/g_parity.a_corrupt_not_ok acf_jobq_formal/g_parity.a_line_drained acf_jobq_formal/g_soft.a_bit_after_line %u %u %d

[file jobq.f]
acf_pkg.sv
acf_admit_if.sv
acf_profile_if.sv
acf_abort_if.sv
acf_dispatch_if.sv
acf_pass_if.sv
acf_verdict_if.sv
acf_done_if.sv
acf_load_if.sv
acf_phase_if.sv
acf_parity_if.sv
acf_state_error_if.sv
acf_stale_if.sv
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
acf_formal_fifo.sv
acf_formal_ring.sv
acf_jobq_formal.sv

[files]
../rtl/pkg/acf_pkg.sv
../rtl/if/acf_admit_if.sv
../rtl/if/acf_profile_if.sv
../rtl/if/acf_abort_if.sv
../rtl/if/acf_dispatch_if.sv
../rtl/if/acf_pass_if.sv
../rtl/if/acf_verdict_if.sv
../rtl/if/acf_done_if.sv
../rtl/if/acf_load_if.sv
../rtl/if/acf_phase_if.sv
../rtl/if/acf_parity_if.sv
../rtl/if/acf_state_error_if.sv
../rtl/if/acf_stale_if.sv
../rtl/jobq/acf_jobq_pkg.sv
../rtl/jobq/acf_jobq_admit.sv
../rtl/jobq/acf_jobq_pending.sv
../rtl/jobq/acf_jobq_dispatch.sv
../rtl/jobq/acf_jobq_table.sv
../rtl/jobq/acf_jobq_order.sv
../rtl/jobq/acf_jobq_soft_order.sv
../rtl/jobq/acf_jobq_ring.sv
../rtl/jobq/acf_jobq_contexts.sv
../rtl/jobq/acf_jobq_launch.sv
../rtl/jobq/acf_jobq_flags.sv
../rtl/jobq/acf_jobq_restart.sv
../rtl/jobq/acf_jobq_soft_verdicts.sv
../rtl/jobq/acf_jobq_soft_start.sv
../rtl/jobq/acf_jobq_soft_update.sv
../rtl/jobq/acf_jobq_soft_done.sv
../rtl/jobq/acf_jobq_soft.sv
../rtl/jobq/acf_jobq.sv
acf_formal_fifo.sv
acf_formal_ring.sv
acf_jobq_formal.sv

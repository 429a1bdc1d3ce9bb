# Acanthus-FEC 1.1

Acanthus-FEC is a codec for the two-fold Euclidean-geometry cyclic codes (63,45), (255,191) and (1023,813), written in
SystemVerilog for the read path of a NAND mass-memory controller. One instance serves one flash channel on a single
80 MHz clock, targeting IHP SG13G2.

```
            APB4                  command                   completion    irq
              |                      |                           ^         ^
        +-----v-----+  admission +---v-------+                   |         |
        | acf_regs  |<---------->| acf_jobq  |----records------->+---------+
        | profiles, |  profiles  | queue,    |                   | acf_out |--> output stream
        | commit    |  abort     | dispatch, |                   | arbiter,|
        +-----------+            | order,    |                   | counters|
                                 | soft      |                   +----^----+
                                 | scheduler |                        | staging and read 0
                                 +--+-----+--+                        |
                 dispatch, verdicts |     | load requests, phase slots |
  input   +----------+  aligned  +--v-------+  words  +---------+     |
  stream->| acf_soft |---------->| acf_mlgd |-------->| acf_syn |     |
          | ingress, |           +----------+         +---------+     |
          | loader   |---+   +---------+                 ^ hard        |
          +----------+   +-->| acf_enc |---+             | decisions   |
               |             +---------+   v             |             |
               |   raw passes, +--------------------------+-----+      |
               +-------------->| acf_mem: read buffer, staging, |------+
                 channel LLRs  | channel LLRs (SRAM), rings of  |<--> acf_line
                               | two contexts, ring controller  |<--> acf_bund, acf_vnu
                               +--------------------------------+
```

The design notes (``doc/design.rst``) describe the units and the pipelines, and the interface specification
(``doc/interface.rst``) defines every port, register and ordering rule. The design reviews are kept in
``doc/design_review.rst``.

## Features

- Systematic encoder, 32 bits per cycle, for all three codes with any shortening.
- Two-step majority-logic hard decoder, 32 lines or bits per cycle per step, three codewords in flight.
- Min-sum two-step iterative decoder with 16 lanes and two codewords in flight, one per context, up to eight
  iterations. Working LLRs, line messages and channel LLRs sit in flop rings with fixed taps, one per context, and
  the line and bit phases of the two contexts run side by side.
- One-read and three-read soft decoding through the profile's LLR maps, with escalation from HARD to SOFT1 or SOFT3
  and a three-read retry request.
- Remainder unit with a 32-bit engine for the hard path and two 16-bit engines for the iterative path.
- Input framing by a first-beat flag, TLAST and the pass length, so that the stream recovers at the next pass after
  any fault, and every command completes exactly once.
- 16 pending and 4 in-flight jobs, completions in order within each path, abort by tag.
- Eight profile slots with a staging profile and two parity-protected banks each. A commit switches the admission
  bank at once and keeps the old bank until its last job completes. The bound bank is checked again at every stage
  start.
- Per-slot counters of corrected bits, uncorrectable jobs and soft iterations, and a level interrupt.
- State parity on the iterative decoder's working state: an even parity bit on every slot of the channel, working LLR
  and line message rings and on every bundle total of both contexts, checked at every read that feeds a result. An
  error makes the job's attempt corrupt, and the soft stage is decoded again from the job's reads, up to
  `RESTART_LIMIT` times (0 to 3, reset value 1), before the job completes as STATE_ERROR (status 6, no data).
  Completions report the restarts made (`cpl_restarts`), and per-slot error counters, `STATE_ERROR_LAST` and the
  STATE interrupt report each error. `STATE_INJECT` flips a stored parity bit for test.
- Laid out unit by unit on IHP SG13G2 at 80 MHz with positive setup and hold slack at the slow and fast corners,
  every routed unit proved equal to its RTL, and the whole block placed and timed with its nine SRAM macros.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Packages, interfaces, units and bound checkers. `rtl/acf_rtl.f` lists the design, `rtl/acf_sim.f` adds the SRAM simulation model and the checkers. |
| `dv/` | Reference model (`dv/model`), top-level testbench (`dv/tb`), test cases and list (`dv/tests`), unit benches (`dv/unit`), coverage report (`dv/coverage`), planted faults (`dv/mutants`), the gate-level monitor (`dv/gate`). |
| `formal/` | SymbiYosys proofs of job tracking and bank drain with their harnesses. |
| `doc/` | Interface specification, design notes and design review. |
| `syn/` | Timing constraints, the SRAM macro's port declaration, and the layout's configuration, hooks and results table (`syn/layout`). |
| `sw/acf_regs.h` | Register header for software. |
| `tools/` | Everything that names the simulation, synthesis, layout and equivalence tools, and their versions. |

## Running

The tools are listed in `tools/README.rst`. The reference model needs Python 3 with NumPy, galois 0.4 and pytest.
`PDK_ROOT` must name the folder that holds `ihp-sg13g2`, and the layout targets need `FLOW_HOME`, the flow folder of
OpenROAD-flow-scripts.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design alone and with the checkers |
| `make test` | The model's own tests, then every unit bench and top-level test (`N passed, N failed`) |
| `make elab` | The synthesis tool's check for latches, loops, undriven and multiply driven nets |
| `make synth` | Synthesis of `acf_top` at the slow corner, 80 MHz (`make synth-unit UNIT=acf_line` for one unit) |
| `make model-check` | Geometry and galois checks of the three codes |
| `make fixed-point-study` | Fixed-point loss of the min-sum decoder against floating point |
| `make throughput` | Hard-path code bits per cycle over 200 back-to-back (1023,813) jobs |
| `make iterative-throughput` | Cycles per codeword over back-to-back (1023,813) SOFT1 jobs at Kmax 5 |
| `make lone-latency` | Cycles from the last input beat to completion of a lone (1023,813) codeword, per policy |
| `make coverage` | Line and branch coverage of the RTL from every top-level test on a Verilator build |
| `make formal` | SymbiYosys proofs of job tracking (hard and soft paths, restarts) and bank drain |
| `make mutants` | Planted one-line faults, each run against its catching test |
| `make verilator-test` | The top-level tests on the Verilator build (the coverage build, shared with `make coverage`) |
| `make random-long` | The long random run, 4,000 commands by default (`SEED=7 JOBS=3500` to change) |
| `make pnr` | Layout of every unit in turn under OpenROAD-flow-scripts, then the results table (`make pnr-unit UNIT=acf_enc` for one unit, `make pnr-report` for the table alone) |
| `make pnr-top` | The whole block with its macros through placement, clock tree and global route, timed at both corners |
| `make equiv` | Equivalence of every routed unit with its RTL (`make equiv-unit UNIT=acf_enc` for one) |
| `make gate-test` | Top-level tests on the synthesized netlist of `acf_top` (`GATE_TESTS` names them) |
| `make gate-x` | The synthesized netlist started from X, checking that every control output is known after reset |
| `bash .ci/run` | What CI runs: lint, the model checks and tests, simulation tests, the Verilator tests and coverage, formal proofs, elaboration and the planted faults, in five lanes side by side. Layout, equivalence and the gate-level runs stay outside it. |

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Hard-path throughput, 200 back-to-back (1023,813) jobs | at least 28 code bits per cycle | 29.43 | `make throughput` |
| Iterative path, back-to-back (1023,813) SOFT1 jobs at Kmax 5, each running five iterations | at most 400 cycles per codeword | 367.5 | `make iterative-throughput` |
| Lone (1023,813) codeword at Kmax 5, last input beat to completion, HARD+SOFT1 / SOFT1 / HARD+SOFT3 / SOFT3 | at most 1,000 cycles | 907 / 835 / 843 / 835 | `make lone-latency` |
| The same at Kmax 8 (reported only) | | 1,342 / 1,270 / 1,278 / 1,270 | `make lone-latency` |
| Phase slot, start to done, (63,45) / (255,191) / (1023,813) | budget of the plan: 64 steps and at most 8 cycles of drain for (1023,813) | 13 / 25 / 73 cycles (73 = start cycle, 64 steps and 8 of drain) | `make sim-test TESTS=unit_core` |
| RTL bit for bit against the fixed-point model, 300 AWGN codewords per code with one read and 300 with three reads, Kmax 5 | equal | equal on every job of all three codes | `make sim-test TESTS="top_awgn_63 top_awgn_255 top_awgn_1023"` |
| Three-read jobs with read noise between the reads, every map3 entry in use on every code with no, odd and maximum shortening | equal to the model | equal on all 137 jobs, and each of 68 wrong maps changes the model's result of some job | `make sim-test TESTS=top_soft_map3_entries` |
| Fixed-point loss at FER 1e-2, (255,191), 5 iterations | at most 0.15 dB | 0.029 dB | `make fixed-point-study` |
| Fixed-point loss at FER 1e-2, (1023,813), 5 iterations | at most 0.15 dB | 0.058 dB | `make fixed-point-study` |
| Cost of one restart on a lone (1023,813) codeword at Kmax 5 running every iteration, error in the channel ring found by the first line phase (reported beside the targets) | | 988 cycles from the last input beat against 835 without the error, so 153 cycles | `make sim-test TESTS=top_parity_restart_latency` |
| State parity of the iterative path: every store of both contexts corrupted in the phase that reads it, healed flips, speculative phases, limits, aborts, resets, commits and profile flips around restarts | data equal to the model and the restart count, status and error counters the interface specification allows | all 22 `top_parity_*` tests pass, with the expected restart counts, statuses and counter values | `make sim-test GROUP=top` (the `top_parity_*` tests) |
| Flip-flops and cells of state parity, whole block at the slow corner | | +7,992 flip-flops, +67,881 cells, +1.04 mm2 against release 1.0 | `make synth` |
| Idle input cycles caused by commits that flip at once, back-to-back (1023,813) jobs | none | 0 (a second commit before the drain: 103, as allowed) | `make sim-test TESTS=top_commit_traffic` |
| Long random run, seed 1 (mixed codes, shortening, policies and read counts, commits and second commits, parity flips on bound banks, aborts, framing errors, resets in mid-traffic, RESTART_LIMIT writes and state parity injections, backpressure) | every result equal to the model | 4,004 jobs over 291,244 cycles, no error: 11 restarts, 2 STATE_ERROR completions, 74 FRAMING_ERROR completions | `make random-long` |
| Line and branch coverage of the RTL | at least 90% each | 99.62% of lines and 98.65% of branches, every cover point reached by a test that demands it, two checker points of the restart logic demanded by `unit_jobq` alone (see the known issues) | `make coverage` |
| Formal properties | proved | 306 assertions proved by k-induction and 24 covers reached over nine tasks, the restart properties held for 15 cycles from reset, and three restart tasks listed as known issues (their induction does not close, or the harness's free timing breaks the order the design relies on) | `make formal` |
| Planted faults | every row killed or proved, at most two waived | 70 rows: 57 killed by their tests, 12 proved equivalent, 1 waived (M17), of which 12 new rows on the lines that state parity added or changed (M60 to M71, six in control logic), all killed | `make mutants` |
| Setup and hold slack of every unit at the slow and fast corners, 12.5 ns, after routing | no negative slack | all positive, see the layout table | `make pnr-unit UNIT=name` for each unit, then `make pnr-report` |
| Every net routed and no router DRC violation, each unit | yes | yes, all eleven units | `make pnr-unit UNIT=name` for each unit, then `make pnr-report` |
| Routed netlists equal to their RTL | every unit | all eleven proved, acf_vnu in two steps through its synthesized netlist (see the known issues) | `make equiv-unit UNIT=name` for each unit |
| Synthesized `acf_top` in the simulator, `hard_decode_1023`, `awgn_short` and `parity_restart_short` | pass | all pass (10,619, 769 and 584 cycles) | `make gate-test GATE_TESTS="hard_decode_1023 awgn_short parity_restart_short"` |
| Synthesized `acf_top` started from X | every control output known after reset | known from the first cycle after reset, 2,000 idle cycles and `hard_decode_63` (3,543 edges checked) | `make gate-x` |

CI (`bash .ci/run`) passed with 367 passed and 0 failed in 1,288 s (21 minutes) of its own wall time, from a fresh
clone with an empty HOME on our 8-core machine while other work kept the load at about 35, against an aim of half an
hour. It prints that wall time before the closing count. The package installation before it took about eight
minutes more on that run.

The fixed-point study ran 8,000 to 30,000 frames per Eb/N0 point and interpolates the frame error rate in the log
domain. Its working LLRs carry two fractional bits below the channel LLR's unit (`LLR_FRAC_BITS` in the package),
without which the loss exceeds 0.4 dB.

## Layout

Synthesis of the whole block gives 791,779 cells with the nine macros, 120,035 flip-flops and 13.00 mm2 at the slow
corner (`make synth`). State parity added 67,881 cells, 7,992 flip-flops and 1.04 mm2 to release 1.0 (723,898 cells,
112,043 flip-flops and 11.96 mm2), most of them the 6,138 ring parity flops with their move muxes and the wider tap
muxes of acf_mem. That is past the size at which the block is laid out whole, so each unit is laid out on its own at
full size from one configuration (`syn/layout/config.mk`) and the constraints of synthesis (`syn/acf_top.sdc`, with
separate minimum and maximum delays on every port, a quarter of the period at most and 0.4 ns at least). Interface
ports of a unit get the same budgets as the pins of the chip. acf_mem carries all nine SRAM macros and both
contexts' rings. The flow is OpenROAD-flow-scripts on IHP SG13G2 with `CORNERS = slow fast` (1.08 V and 1.32 V) and
a hold margin of 0.2 ns. The table below comes from `make pnr-unit UNIT=name` for each unit and `make pnr-report`,
which are the two steps of `make pnr`. Every unit met its timing and routing on its first run. Run times are the
sums of the flow's step times on a machine shared with other work, so they are longer than on an idle machine.

| Unit | Die (um) | Cells | Util. (%) | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) | Unrouted nets | Router DRC | Run time (min) |
|---|---|---|---|---|---|---|---|---|---|---|
| acf_regs | 830 x 830 | 21,444 | 50.9 | +2.850 | +0.298 | +5.092 | +0.187 | 0 | 0 | 4.9 |
| acf_jobq | 639 x 639 | 13,936 | 51.4 | +2.900 | +0.232 | +4.801 | +0.188 | 0 | 0 | 4.0 |
| acf_soft | 621 x 621 | 13,083 | 51.3 | +4.363 | +0.219 | +5.327 | +0.190 | 0 | 0 | 4.1 |
| acf_enc | 488 x 488 | 7,379 | 47.1 | +5.809 | +0.240 | +7.736 | +0.193 | 0 | 0 | 1.5 |
| acf_syn | 565 x 565 | 9,637 | 48.7 | +8.020 | +0.237 | +8.685 | +0.192 | 0 | 0 | 1.4 |
| acf_out | 883 x 883 | 21,950 | 47.8 | +3.405 | +0.236 | +4.926 | +0.189 | 0 | 0 | 2.9 |
| acf_mlgd | 1157 x 1157 | 42,495 | 50.0 | +5.383 | +0.242 | +5.743 | +0.183 | 0 | 0 | 7.4 |
| acf_line | 1300 x 1300 | 62,399 | 56.7 | +6.400 | +0.372 | +8.267 | +0.191 | 0 | 0 | 8.6 |
| acf_bund | 3105 x 3105 | 202,055 | 29.7 | +3.287 | +0.350 | +6.799 | +0.187 | 0 | 0 | 11.4 |
| acf_vnu | 2087 x 2087 | 190,826 | 52.0 | +3.838 | +0.077 | +6.989 | +0.180 | 0 | 0 | 8.7 |
| acf_mem | 3500 x 3500 | 499,162 | 68.2 | +1.049 | +0.349 | +4.027 | +0.155 | 0 | 0 | 62.3 |

acf_mem's clock tree has 1.87 ns of skew and its hold repair inserts 54,949 buffers. The skew lies between the nine
macro clock pins, reached at 1.15 ns at the slow corner, and the flip-flops, all reached at about 3.0 ns. The ring
shift paths themselves have no skew: their hold buffers come from the 0.2 ns hold margin on flop-to-flop shifts of
about 0.2 ns, as in acf_bund, which has 32 ps of skew and 32,656 hold buffers. One attempt with the stock flow's
clock-tree variables for acf_mem alone (`CTS_CLUSTER_SIZE = 30`, `CTS_CLUSTER_DIAMETER = 100`,
`CTS_BUF_DISTANCE = 1000`) gave 1.89 ns of skew and 54,368 hold buffers, with setup slack down to +0.814 ns (slow) and
+3.809 ns (fast). It was worse, so the configuration keeps the release settings and the table shows that run.

The whole `acf_top` of release 1.0 was run once at full size with its macros through placement, clock tree and
global route (`make pnr-top`). It has not been run again for this release. Its figures from release 1.0 follow. It
had 890,604 cells after the clock tree and repair on a 5,505 um square die at 44.2% utilisation, and was timed
on the global routes at both corners. Nothing fails. Its worst paths:

| Corner and check | Path | Slack |
|---|---|---|
| slow, setup | `u_regs.target_bank` to `pslverr` | +1.559 ns |
| slow, setup | `cmd_slot[2]` to `cmd_ready` | +1.619 ns |
| slow, setup, register to register | `u_bund.bit_code_q[1]` to a super value of acf_bund | +1.985 ns |
| slow, setup | `u_line.valid_delay[3]` to a message ring slot (the tightest path of the synthesis estimate) | +2.714 ns |
| slow, setup | worst path into any message ring slot, through the ring move enable | +2.509 ns |
| slow, hold | loader channel LLR to the data pin of a channel LLR macro | +0.392 ns |
| slow, hold | message ring slot to the next slot | +0.398 ns |
| fast, setup | `cmd_slot[2]` to `cmd_ready` | +4.168 ns |
| fast, hold | working LLR ring slot to a later slot | +0.197 ns |
| fast, hold | channel ring slot to a later slot | +0.199 ns |

## Netlist checks

The equivalence checker proves each routed netlist equal to its RTL with the macros compared at their pins
(`make equiv`). When the direct proof of a unit gives no answer, the unit is proved again in two steps: the RTL
against the synthesized netlist that layout started from, then that netlist against the routed one, gate by gate.
The synthesized netlist of `acf_top` runs the top-level testbench with the PDK's cell models and the
project's SRAM model, without the bound checkers, which reach inside the RTL (`make gate-test`, `make gate-x`).

| Unit | Cells | Result | Time (s) |
|---|---|---|---|
| acf_regs | 21,444 | equal | 253 |
| acf_jobq | 13,936 | equal | 30 |
| acf_soft | 13,077 | equal | 77 |
| acf_enc | 7,379 | equal | 70 |
| acf_syn | 9,637 | equal | 49 |
| acf_mlgd | 42,495 | equal | 812 |
| acf_out | 21,947 | equal | 131 |
| acf_line | 61,893 | equal | 112 |
| acf_bund | 200,189 | equal (routed netlist of the unit's layout against the current RTL, whose bundle sum moved into an array of its own) | 772 |
| acf_vnu | 189,070 | equal in two steps through the synthesized netlist (no answer from the direct proof within 900 s) | 1,362 |
| acf_mem | 498,741 | equal | 524 |

The times were taken on a machine shared with other work. acf_vnu's direct proof was given 900 s
(`EQUIV_WALL=900`) so that the two steps started sooner: RTL to synthesized netlist took 418 s and synthesized to
routed netlist 35 s. The synthesized netlist of the whole block passes `hard_decode_1023` (10,619 cycles),
`awgn_short` (769 cycles) and `parity_restart_short` (584 cycles, one (63,45) job that restarts once and completes
OK) with `make gate-test GATE_TESTS="hard_decode_1023 awgn_short parity_restart_short"`.

Started from X, every valid and ready, `pready`, `pslverr` and `irq` is known from the first cycle after reset. The
payload fields without a reset are X until their first transfer, while their valid is low: `m_axis_tdata`,
`m_axis_tlast`, `m_axis_tuser`, and every `cpl_*` field other than `cpl_valid`. `prdata` is known in every cycle.
This was checked with `make gate-x` (`hard_decode_63` after 2,000 idle cycles, 3,543 edges) before the monitor was
given `cpl_restarts`. The monitor has checked that field since, but the start from X has not been run again.

## Known issues

None of these is data corruption or a hang.

| Issue | Reason |
|---|---|
| The routed netlist of acf_vnu has no direct proof against its RTL. In release 1.0 the equivalence checker left 584 compare points open in the bit-update lanes' partial-sum registers after 1,800 s on four threads (534 after 3,600 s on two), and this release's netlist gave no answer within 900 s. | It is proved in two steps instead, the RTL against the synthesized netlist (418 s) and that netlist against the routed one (35 s), both equal, which makes every power-up of the routed netlist act as one of the RTL. |
| The whole `acf_top` is laid out through global route only, and timed on global-route wires rather than extracted ones. This was done for release 1.0 and not repeated for state parity. Its global route leaves 38 gcell edges one track over capacity at the corners of the macros (2.7% of the die over 100%). | Detailed routing of 890,000 cells was not attempted on our machines. Every unit is routed in full on its own, and a full route of the whole block may find DRC violations at those macro corners. |
| No sign-off DRC or layout-versus-schematic check has been run on any unit. | Only the router's own checks (no open net, no DRC violation, no antenna violation) are clean. |
| Hold slack ends under the 0.2 ns hold margin in every unit at the fast corner and in acf_vnu at the slow corner, lowest +0.077 ns (acf_vnu, slow). | Repair stops near the margin before the final extraction. Every figure is positive. acf_mem's 1.87 ns of clock skew lies between the macros and the flip-flops, and one attempt through the flow's clock-tree variables did not reduce it (see Layout). |
| The state-parity restart logic makes the path from the soft verdict (`u_syn.u_soft.verdict_job`) into the soft scheduler's state (`u_jobq.u_soft.soft_state`) the tightest of the synthesized block, +0.009 ns by the synthesis estimate, and -3.475 ns with ideal clocks before repair over 60 cells from `u_restart.tail_prior`. acf_jobq laid out alone meets timing with +2.900 ns. | No path is negative, but this path got longer, against the aim that parity adds no longer path at 80 MHz. A register between the restart logic's tail and drain state and the state update would take it off the verdict path, and was not done in this release. |
| acf_bund is laid out alone at 30% utilisation. | Its 22,481 interface pins need a die that large. This only concerns the layout of the unit alone, not the block. |
| A (1023,813) phase slot takes 73 cycles from start to done, one more than the plan's 64 steps and 8 cycles of drain, and slots of the whole design start 74 cycles apart. | The first group is issued the cycle after the start pulse from a register, because the issue moves up to 19,000 ring flops, and the scheduler picks the next slot one cycle after done. The 400-cycle target is met with 367.5. |
| At Kmax 8 a lone (1023,813) codeword takes 1,270 to 1,342 cycles from its last input beat. | The 1,000-cycle target is met at Kmax 5, where the requirements set the iterative figures. Eight iterations take sixteen slots. |
| The 32-bit counters' saturation in acf_out_regs is not reached by any test, so one line and one branch stay uncovered. | It takes 2^32 counts, and no register can preload a counter. Verilator also places no coverage points in package functions (`plan_job`, `cfg_word_valid`, `soft_record`), so those are not measured. |
| The formal proofs run on the (63,45) code with host tags limited to 32 values, and their progress bounds assume neighbours that answer within a cycle. | The requirements ask for the (63,45) code. The line-phase side of the slot launch rules has no simulation form, because no port shows which job a line phase belongs to. |
| acf_line's control logic (valid pipeline, group and phase fields, lane masks) has no planted fault. | It is built of shifts, copies and selections that no operator of the fixed list applies to, so the draw finds no control line there. The eight rows of acf_line are in its minimum tree and tau arithmetic. |
| One planted fault (M17) is waived rather than killed or proved. | It appears equivalent: bundle slot 17 takes an unused sum during (255,191) words and is never read before the next restart, but neither the equivalence check nor a miter proof finished. The reason is in `dv/mutants/README.rst`. |
| One random run holds at most about 4,090 jobs, the size of the testbench's job table. | Recycling the table's entries needs changes to the scoreboard and the case files, which were not made, so a longer run takes more seeds. |
| The formal proofs of the restart properties do not close. The `parity` task's induction does not close at depth 3 and `parity_progress`'s at depth 20, and `parity_late` finds `a_corrupt_not_ok` failing at step 19 when the harness lets a bit phase give its verdict three cycles after the line phase before it ended. `parity_bmc` holds for 15 cycles from reset, which ends before the first counted error. | `make formal` runs the three and lists them as known issues. In the design a bit phase's verdict comes at least its groups, acf_bund's two cycles and acf_vnu's five after its start, so its line phase's reports always arrive first, and the simulation checkers assert that order on every run. The harness's neighbours have free timing and have not been given that bound. |
| The speculative hold (an error of a speculative line phase found before the verdict that drops it) and the stale-attempt flag are reached only in the job tracking unit bench. | At the top level the verdict of a bit phase always comes before the first report of the speculative line phase after it, and a restart waits until its old attempt's reports have drained. Both cover points are demanded by `unit_jobq` and listed as unit-only in the coverage report. |
| Review finding 25 asks for a restart when a working LLR slot is upset after its last line tap. The design completes such a job with no error and no restart. | The bit update reads no old working LLR, so the upset word is rewritten unread and the result is correct. `top_parity_llr_after_taps` checks exactly that. |
| The cost of a restart is measured only for an error found in the first line phase (153 cycles on a lone (1023,813) codeword). | An error in a later phase costs more, up to a whole soft stage when it is found in the last bit phase. That case has no measurement. |
| The layout ran on acf_bund's RTL before its bundle sum moved into an array of its own, a change that leaves the logic as it is. | The routed acf_bund netlist was proved against the changed RTL (see Netlist checks). |
| `m_axis_tdata`, `m_axis_tlast`, `m_axis_tuser` and the `cpl_*` fields other than `cpl_valid` come from registers without reset. | They are X after reset until the first job, while their valid signals are low, as the start from X shows. |
| The (63,45) generator is compared with galois's BCH generator built over the same field as the code (`galois.BCH(63, 45, extension_field=GF)`). | `galois.BCH(63, 45)` on its own picks the primitive polynomial x^6 + x + 1, whose code differs from the one built on galois's default GF(2^6). |

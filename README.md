# Acanthus-FEC 1.4.1

Acanthus-FEC is a codec for the two-fold Euclidean-geometry cyclic codes (63,45), (255,191) and (1023,813), written in
SystemVerilog for the read path of a NAND mass-memory controller. One instance serves one flash channel on a single
80 MHz clock, targeting IHP SG13G2.

```
            APB4                  command                   completion    irq
              |                      |                           ^         ^
        +-----v-----+  admission +---v-------+                   |         |
        | acf_regs  |<---------->| acf_jobq  |----records------->+---------+
        | profiles, |  profiles  | queue,    |<--write bits------| acf_out |--> output stream
        | commit,   |  abort     | dispatch, |                   | arbiter,|
        | tracking  |            | order,    |                   | counters|--> read_offset
        | bound     |            | soft      |                   | tracker |
        +-----------+            | scheduler |                   +----^----+
                                 |           |                        | staging and read 0
                                 +--+-----+--+                        |
                 dispatch, verdicts |     | load requests, phases      |
  input   +----------+  aligned  +--v-------+  words  +---------+     |
  stream->| acf_soft |---------->| acf_mlgd |-------->| acf_syn |     |
          | ingress, |           +----------+         +---------+     |
          | loader   |---+   +---------+                 ^ hard        |
          +----------+   +-->| acf_enc |---+             | decisions   |
               |             +---------+   v             |             |
               |   raw passes, +--------------------------+-----+      |
               +-------------->| acf_mem: read buffer, staging, |------+
                 channel LLRs  | channel LLRs (SRAM), rings of  |<--> acf_line
                               | three contexts, ring issuers   |<--> acf_bund, acf_vnu
                               +--------------------------------+
```

The design notes (``doc/design.rst``) describe the units and the pipelines, and the interface specification
(``doc/interface.rst``) defines every port, register and ordering rule. The design reviews are kept in
``doc/design_review.rst``.

## Features

- Systematic encoder, 32 bits per cycle, for all three codes with any shortening.
- Two-step majority-logic hard decoder, 32 lines or bits per cycle per step, three codewords in flight.
- Two-step iterative decoder with 16 lanes and up to three codewords iterating, one per context, up to
  eight iterations, and a fourth loaded and waiting. Working LLRs and line messages sit in flop rings with fixed
  taps, one set per context, and the channel LLRs of the next job in one shared channel ring. The line unit and
  the bit unit each have a launcher of their own, which picks the next phase at the next-to-last group, so phases
  of different contexts follow each other with no idle cycle while a context is ready, every group carrying its own
  code, shortening, algorithm, tau and lambda. `CONTEXTS` (2 or 3, reset value 3) sets how many contexts
  jobs may take.
- Two decoding algorithms, selected per profile by `ALGORITHM` (bit 31 of the configuration word): the min-sum form of
  the reference paper's Table II with tau and lambda (the reset value), and its Table I with phi taken from two
  generated 64-entry tables (`rtl/pkg/acf_phi_tables_pkg.sv`), with lambda. Both run on the same rings, phases and
  pipelines with the same latencies, so phases of the two algorithms follow each other with no gap, a job decodes
  every soft stage in the algorithm of the bank it was admitted with, and a commit changes the algorithm under
  traffic like any other field.
- One-read and three-read soft decoding through the profile's LLR maps, with escalation from HARD to SOFT1 or SOFT3
  and a three-read retry request.
- Remainder unit with a 32-bit engine for the hard path and two 16-bit engines for the iterative path.
- Input framing by a first-beat flag, TLAST and the pass length, judged against every job that still expects passes,
  so that the stream recovers at the next pass after any fault or run of lost passes, and every command completes
  exactly once.
- 16 pending and 4 in-flight jobs, completions in order within each path, abort by tag.
- Eight profile slots with a staging profile and two parity-protected banks each. A commit switches the admission
  bank at once and keeps the old bank until its last job completes. The bound bank is checked again at every stage
  start.
- Per-slot counters of corrected bits, uncorrectable jobs and soft iterations, and a level interrupt.
- State parity on the iterative decoder's working state: an even parity bit on every slot of the channel, working LLR
  and line message rings and on every bundle total of the three contexts, checked at every read that feeds a result. An
  error makes the job's attempt corrupt, and the soft stage is decoded again from the job's reads, up to
  `RESTART_LIMIT` times (0 to 3, reset value 1), before the job completes as STATE_ERROR (status 6, no data).
  Completions report the restarts made (`cpl_restarts`), and per-slot error counters, `STATE_ERROR_LAST` and the
  STATE interrupt report each error. `STATE_INJECT` flips a stored parity bit for test.
- Read-threshold tracking: every OK decode reports in `cpl_up` how many of its corrected positions were decoded 1
  where read 0 gave 0, counted against read 0's own bits by the majority-logic decoder, the loader and the bit
  update. A tracker in acf_out adds up minus down per profile slot and steps that slot's signed offset by one when
  the sum reaches the profile's limit L (MAP1 [31:16], 0 turns it off), within a global bound (`TRACK_BOUND`,
  0 to 127). The eight offsets drive the flat `read_offset` port for the flash sequencer and can be read and seeded
  over APB (`TRACK_OFFSET`, `TRACK_ACCUMULATOR`, per-slot `UP` counters, interrupt bit TRACK). Each offset is kept
  under a single-error-correcting code and rewritten every cycle. Every job that is live when its slot's offset is
  written is marked stale, however many writes it meets, and stale completions are ignored.
- Laid out unit by unit on IHP SG13G2 at 80 MHz with positive setup and hold slack at the slow and fast corners,
  every routed unit proved equal to its RTL, and the whole block placed and timed with its nine SRAM macros.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Packages, interfaces, units and bound checkers. `rtl/acf_rtl.f` lists the design, `rtl/acf_sim.f` adds the SRAM simulation model and the checkers. |
| `dv/` | Reference model (`dv/model`), top-level testbench (`dv/tb`), test cases and list (`dv/tests`), unit benches (`dv/unit`), coverage report (`dv/coverage`), planted faults (`dv/mutants`), the gate-level monitor (`dv/gate`). |
| `formal/` | SymbiYosys proofs of job tracking, bank drain and the tracker's offset rules with their harnesses. |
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
| `make fixed-point-study` | Fixed-point loss of the min-sum and table decoders against floating point |
| `make phi-tables` | The table-mode tables F and G written from the model into their package, with their two properties checked |
| `make drift-study` | The reference model's read-threshold tracking on a drifting flash channel, tracked and untracked |
| `make throughput` | Hard-path code bits per cycle over 200 back-to-back (1023,813) jobs |
| `make iterative-throughput` | Cycles per codeword over back-to-back (1023,813) SOFT1 jobs at Kmax 5, at `CONTEXTS` 3 and 2, in min-sum and in table mode |
| `make lone-latency` | Cycles from the last input beat to completion of a lone (1023,813) codeword, per policy, in min-sum and in table mode |
| `make coverage` | Line and branch coverage of the RTL from the listed top-level tests on a Verilator build, with the cover points also credited from the simulation tests' results in `build/test` (run `make sim-test` first) |
| `make coverage-rank` | Every top-level test on the Verilator build, then a new list of the tests that Verilator runs (`dv/coverage/verilator_tests.txt`), to be made again after a change to the RTL or the tests |
| `make formal` | SymbiYosys proofs of job tracking (hard and soft paths, restarts), bank drain and the tracker's offset rules |
| `make mutants` | Planted one-line faults, each run against its catching test |
| `make verilator-test` | The listed top-level tests on the Verilator build (the coverage build, shared with `make coverage`), `make verilator-test-all` every top-level test |
| `make verilator-units` | The Verilator builds of the unit benches that `make verilator-run` also runs, made ahead |
| `make random-long` | The long random run, 4,000 commands by default (`SEED=7 JOBS=10000` to change) |
| `make pnr` | Layout of every unit in turn under OpenROAD-flow-scripts, then the results table (`make pnr-unit UNIT=acf_enc` for one unit, `make pnr-report` for the table alone) |
| `make pnr-top` | The whole block with its macros through placement, clock tree and global route, timed at both corners |
| `make equiv` | Equivalence of every routed unit with its RTL (`make equiv-unit UNIT=acf_enc` for one) |
| `make gate-test` | Top-level tests on the synthesized netlist of `acf_top` (`GATE_TESTS` names them) |
| `make gate-x` | The synthesized netlist started from X, checking that every control output is known after reset |
| `bash .ci/run` | What CI runs: lint, the model checks and tests, every simulation test, the listed Verilator tests and coverage, formal proofs, elaboration and the planted faults, in five lanes side by side. Layout, equivalence and the gate-level runs stay outside it. |

CI starts the simulation tests that planted-fault rows name ahead of the rest, so that the planted faults have their
clean verdicts within minutes, runs one formal task per two cores, and ends with the wall and CPU time of every step.
A simulation or planted-fault test gets two hours of wall time and a formal task one hour, because the testbench's
cycle watchdog, not the wall clock, is what ends a hung test.

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Hard-path throughput, 200 back-to-back (1023,813) jobs | at least 28 code bits per cycle | 29.43 | `make throughput` |
| Iterative path, 200 back-to-back (1023,813) SOFT1 jobs at Kmax 5, each running five iterations, `CONTEXTS` = 2 (two codewords interleaved), min-sum / table mode | at most 400 cycles per codeword | 360.2 / 360.2 | `make iterative-throughput` |
| The same with `CONTEXTS` = 3, min-sum / table mode | at most 340 cycles per codeword (the design's own figure for the third context) | 319.0 / 319.0 | `make iterative-throughput` |
| Lone (1023,813) codeword at Kmax 5, last input beat to completion, HARD+SOFT1 / SOFT1 / HARD+SOFT3 / SOFT3, the same in min-sum and in table mode | at most 1,000 cycles | 905 / 833 / 841 / 833 | `make lone-latency` |
| The same at Kmax 8 (reported only) | | 1,337 / 1,265 / 1,273 / 1,265 in both algorithms | `make lone-latency` |
| Phase length per unit with a ready context waiting, (63,45) / (255,191) / (1023,813) | S + 2 cycles at most (S = 4, 16, 64 groups) | S: 4 / 16 / 64 cycles on both units, the next phase's first group right behind the last group of the phase before; start to done S + 6 for a line phase and S + 10 for a bit phase | `make sim-test TESTS=unit_core` |
| RTL bit for bit against the fixed-point model, 300 AWGN codewords per code with one read and 300 with three reads, Kmax 5 | equal | equal on every job of all three codes | `make sim-test TESTS="top_awgn_63 top_awgn_255_first_half top_awgn_255_second_half top_awgn_1023_first_half top_awgn_1023_second_half"` |
| RTL bit for bit against the table-mode model, 300 AWGN codewords per code with one read and 300 with three reads, Kmax 5 | equal | equal on every job of all three codes | `make sim-test TESTS="top_table_awgn_63 top_table_awgn_255 top_table_awgn_1023_first_half top_table_awgn_1023_second_half"` |
| Table mode at the top level: both algorithms interleaved at `CONTEXTS` 2 and 3 with phases of one algorithm right behind the other, commits that change `ALGORITHM` under full traffic, a line holding one and two LLRs of 0, maximum shortening with errors only in parity (also against the floating-point Table I), a word that is already a codeword and one that exhausts Kmax, an abort of a table-mode codeword beside a min-sum one, working LLR upsets after the last line tap and between two line taps, tracking of a table-mode slot, reset in mid-traffic, a start from random state, and the long random run with half its profiles in table mode | every result equal to the model, no idle input cycle caused by a commit that flips at once | all 23 `top_table_*` tests and `top_random_long` pass. The commit test loses 0 input cycles to its flips, and the upsets between taps end in one restart each with the model's data | `make sim-test TESTS="top_table_contexts_two ..."` (the `top_table_*` tests) |
| Three soft jobs of the three codes iterating at once, four jobs with one waiting loaded, aborts and state parity errors of parked jobs, `CONTEXTS` changes, resets and commits with three contexts busy | every result equal to the model | all ten `top_context_*` tests pass | `make sim-test TESTS="top_context_three_codes ..."` (the `top_context_*` tests) |
| Three-read jobs with read noise between the reads, every map3 entry in use on every code with no, odd and maximum shortening | equal to the model | equal on all 137 jobs, and each of 68 wrong maps changes the model's result of some job on every profile | `make sim-test TESTS="top_soft_map3_entries_63 top_soft_map3_entries_255 top_soft_map3_entries_1023"` |
| Read-threshold tracking in the reference model's drift study, seed 1, recommended limits (12 for (255,191), 40 for (1023,813)), 3,000 jobs per code with the best threshold moving 12 steps: largest distance of the tracked offset from the threshold of fewest errors after the first 300 jobs | within 2 steps (the design's plan) | 1.97 steps for (255,191) and 1.74 for (1023,813), against 12.00 untracked | `make drift-study` |
| The same run: read 0's raw errors against those at the best threshold, worst window of 250 jobs | within 20% (the design's plan) | 1.091 and 1.044 times, against 5.797 and 5.763 untracked | `make drift-study` |
| Closed-loop tracking at the top level: offsets following a drifting channel through HARD and through HARD, SOFT1 and SOFT3, a SOFT3 map whose sign boundary sits at read 1, an upset stored offset bit, steps at both bounds and a lowered bound, a seed with jobs of its slot in flight, two seeds with jobs of the slot live, an offset write meeting a step, an admission and a completion handshake, commits changing L, completions that feed nothing, reset in mid-traffic, and tracking in two slots of the long random run | offsets, port, registers and every `cpl_up` equal to the scoreboard's tracker fed the model's counts | all twelve `top_track_*` tests and `top_random_long` pass, `top_track_rewrite_live` with two offset writes while nine jobs of the slot are live and writes in the cycles of an admission and of a completion handshake, whose completions leave the second seed unchanged | `make sim-test TESTS="top_track_drift_hard ..."` (the `top_track_*` tests) |
| Fixed-point loss at FER 1e-2, (255,191), 5 iterations | at most 0.15 dB | 0.030 dB | `make fixed-point-study` |
| Fixed-point loss at FER 1e-2, (1023,813), 5 iterations | at most 0.15 dB | 0.058 dB | `make fixed-point-study` |
| Fixed-point loss of table mode against the float Table I at FER 1e-2, (255,191), lambda 5/8, 5 iterations | at most 0.15 dB | 0.033 dB | `make fixed-point-study` |
| The same on (1023,813), lambda 6/8 | at most 0.15 dB | 0.054 dB | `make fixed-point-study` |
| Cost of one restart on a lone (1023,813) codeword at Kmax 5 that decodes OK at its fifth iteration, against the same word without the error, for an error found by the first line phase (channel ring), the line phase of iteration 3 (working LLR ring) and the bit phase of iteration 5 (line message ring) (reported beside the targets) | no target. The test fails above the latency without the error, which a restart stays within because it repeats the stage start, the load and the phases | 155 / 443 / 803 cycles (988 / 1,276 / 1,636 cycles from the last input beat against 833 without the error), each job OK with one restart and the model's data. A word that fails all five iterations gives the same 155 cycles for the first line phase (`top_parity_restart_latency`) | `make sim-test TESTS=top_parity_restart_cost` |
| State parity of the iterative path: every store of every context and the channel ring corrupted in the phase that reads it, healed flips, speculative phases, limits, aborts, resets, commits and profile flips around restarts, and next-write injections of every bundle past the q of the job that takes them | data equal to the model and the restart count, status and error counters the interface specification allows | all 26 `top_parity_*` tests and `top_context_inject_stores` pass, with the expected restart counts, statuses and counter values. `top_parity_inject_past_q` and `_limit` see no error, restart or STATE interrupt for bundles 9 to 32 of (63,45) and 17 to 32 of (255,191) | `make sim-test GROUP=top` (the `top_parity_*` tests) |
| Input framing: late passes of closed jobs before and after their tag is reused, stray beats with no job admitted and in the first cycle after reset, runs of lost passes of one to thirteen jobs, also behind four jobs in flight, aborts and a reset while a first beat is held, beats for an INVALID command, and a random run of about 320 jobs on every code and route with lost, short, late and repeated passes under backpressure | every command completes once with the model's status and data, and every stray beat is taken in the cycle it is presented, outside a zero fill | all seven new `top_framing_*` tests pass with the existing four, and the first six fail on the earlier RTL (a stray beat held, a job completing with another job's data, or no completion until the watchdog) | `make sim-test TESTS="top_framing_stale_idle top_framing_stale_open top_framing_lost_runs top_framing_lost_flight top_framing_stray_idle top_framing_random_loss top_framing_held_cases"` |
| Flip-flops, cells and area of the third context, whole block at the slow corner | | +25,439 flip-flops, +118,187 cells, +2.10 mm2 against state parity's release | `make synth` |
| Flip-flops, cells and area of the bit update's term-stage register, the launchers' changes and the tail record's late write, whole block at the slow corner | | +3,721 flip-flops, +13,128 cells, +0.29 mm2 (149,195 flip-flops, 923,094 cells, 15.39 mm2) | `make synth` |
| Flip-flops and cells of the tracker in acf_out alone (offsets with their code bits, the port register, accumulators, write bits and the completion event) | a few hundred flip-flops (the design's plan) | 305 flip-flops, 4,327 cells | `make synth-unit UNIT=acf_out_track` |
| Flip-flops, cells and area of read-threshold tracking, whole block at the slow corner (the tracker, the `UP` counters, the up counts of the decoders and the remainder engines, and the up count, limit and write bit of every job record) | | +1,193 flip-flops, +10,291 cells, +0.12 mm2 (150,388 flip-flops, 933,385 cells, 15.51 mm2) | `make synth` |
| Flip-flops, cells and area of table mode and the exact stale mark, whole block at the slow corner (the lookups of F and G in acf_line and acf_vnu, the own_phi field of the message rings, acf_bund's tap register, the algorithm bit of every group and the stale marks of the job records) | | +20,416 flip-flops, +215,661 cells, +2.83 mm2 (170,804 flip-flops, 1,149,046 cells, 18.34 mm2) | `make synth` |
| Flip-flops and cells of table mode's units alone, before and after | | acf_line 6,813 to 6,909 flip-flops and 46,735 to 74,223 cells, acf_vnu 14,790 to 14,806 and 163,521 to 245,469, acf_bund 21,553 to 23,793 and 133,398 to 148,384 | `make synth-unit UNIT=name` |
| Slack of the worst paths before repair, whole block, ideal clocks, and the estimate with wires and repair | no negative slack | met: +0.258 ns before repair (acf_line's minimum search, 34 cells), total negative slack 0. The estimate with wires, clock tree and repair is +0.100 ns, on acf_bund's tap group register into a super value | `make synth` |
| Idle input cycles caused by commits that flip at once, back-to-back (1023,813) jobs | none | 0 (a second commit before the drain: 103, as allowed) | `make sim-test TESTS=top_commit_traffic` |
| Long random run, seed 1 (mixed codes, shortening, policies and read counts, commits and second commits, parity flips on bound banks, aborts, framing errors, resets in mid-traffic, RESTART_LIMIT and `CONTEXTS` writes, state parity injections in every context, backpressure) | every result equal to the model | 10,000 jobs in six parts over 833,261 cycles, 1,222,837 checks, no error, on the final RTL and testbench: 4,479 table-mode and 4,285 min-sum decodes, 31 restarts, 5 STATE_ERROR completions, 17 `CONTEXTS` writes timed against an event of a job, all on time, and 91 refused `CONTEXTS` writes. The run in the test list (`top_random_long`, 508 jobs) passes | `make random-long JOBS=10000` |
| Line and branch coverage of the RTL | at least 90% each | 99.68% of lines (627 of 629) and 98.12% of branches (886 of 903) from the 59 top-level tests and 9 unit benches run on Verilator in CI, every part of acf_soft at 100%, every cover point reached by a test that demands it (100 of 103, among them the ingress's held beat with an empty queue, the close far behind a held beat and the stray beat with no job, by the framing tests), and three checker points demanded by unit benches alone (the clamp of t, see the known issues, and two job tracking points) | `make coverage` |
| Formal properties | proved | 426 assertions proved by k-induction over the job tracking tasks (the offered job in the pending jobs' waiting list and every owned tag named once, three contexts, the shared channel ring, bindings under `CONTEXTS`, release of parked contexts, progress of released contexts and waiting jobs within 18 cycles, and the algorithm of every phase start equal to its job's latched field), the bank-drain tasks and the tracker's task (95: the offsets within the bound, one step per completion in the direction of the sum, the accumulator after every update, the stale rule, the TRACK pulse, no change without a cause, the port equal to the store, the ranges, the single-bit correction of the code), the algorithm across restarts under the other restart assertions (2), covers reached at shallow depths, the restart properties checked from reset only (13 assertions to 15 cycles, 3 to 28 cycles), and two restart tasks listed as known issues. 14 tasks passed and the 2 known issues were reported in the CI run | `make formal` |
| Planted faults | every row killed or proved, at most two waived | 107 rows: 91 named tests, 15 proved equivalent, 1 waived (M17), all decided in the CI run. The framing change took M12 out (its line went with the upcoming job) and added M117 to M122, drawn on the lines that the framing change and the bundle injection gate added (three in control logic), all six killed by the ingress and job tracking benches. The draw picked no line of the gate, whose three faults tried by hand were caught by `top_parity_inject_past_q` and `_limit` but are not in the table | `make mutants` |
| Setup and hold slack of every unit at the slow and fast corners, 12.5 ns, after routing, with separate minimum and maximum delays on every port | no negative slack | all positive on the final RTL, lowest setup +1.096 ns (acf_mem) and lowest hold +0.155 ns (acf_mem, fast), see the layout table | `make pnr-unit UNIT=name` for each unit, then `make pnr-report` |
| Hold slack at the output ports, every unit and the whole block, outputs held 0.4 ns after the clock edge | no negative slack | all positive, lowest +0.178 ns (acf_syn, fast) over the units and +0.436 ns (`s_axis_tuser[10]` to `s_axis_tready`, fast) on the whole block through global route | `make pnr-report`, `make pnr-top` |
| Every net routed and no router DRC violation, each unit | yes | yes, all eleven units on the final RTL | `make pnr-unit UNIT=name` for each unit, then `make pnr-report` |
| Routed netlists equal to their RTL | every unit | all eleven proved directly against the final RTL, and acf_out's routed netlist keeps every stored code bit of the offsets as a flip-flop of its own | `make equiv-unit UNIT=name` for each unit |
| Synthesized `acf_top` in the simulator, `hard_decode_1023`, `awgn_short`, `parity_restart_short`, `context_short`, `track_short`, `table_short` and `framing_stray_idle` | pass | all pass (10,119, 685, 588, 284, 165, 540 and 516 cycles) | `make gate-test GATE_TESTS="hard_decode_1023 awgn_short parity_restart_short context_short track_short table_short framing_stray_idle"` |
| Synthesized `acf_top` started from X | every control output known after reset | known from the first cycle after reset in both runs, 2,000 idle cycles and then `hard_decode_63` (3,389 cycles checked) or `table_short` (2,540 cycles), `read_offset` known in every cycle and `cpl_up` watched with the completions | `make gate-x` |

CI (`bash .ci/run`) ran from a fresh clone with an empty HOME on the tree before the README's last commit and gave
630 passed and 0 failed in 1,430 s (24 minutes) of its own wall time on our 8-core machine, with nothing else
running. Its steps took:

| Step | Wall (s) | CPU (s) |
|---|---|---|
| lint-verilator, lint-slang | 206, 11 | 95, 3 |
| model-check, model-test | 131, 99 | 31, 26 |
| formal (14 tasks, 2 known issues) | 1,100 | 1,480 |
| sim-test (171 tests) | 1,426 | 4,873 |
| verilator-units, verilator-build | 602, 718 | 530, 1,187 |
| verilator-test (59 top-level tests, 9 unit benches) | 710 | 900 |
| mutants (107 rows) | 1,254 | 2,687 |
| the whole run | 1,430 | 11,285 |

The Verilator lane runs the 50 top-level tests of its list and the nine top-level tests that the list has not ranked
yet (the new framing and injection tests among them), and every test runs in the simulator. The package
installation before the run is not counted. A run on the tree before the last test and the README's figures gave
628 passed and 0 failed in 1,571 s, part of it beside the whole-block layout.

The fixed-point study ran 1,750 to 30,000 frames per Eb/N0 point and interpolates the frame error rate in the log
domain. Its working LLRs carry two fractional bits below the channel LLR's unit (`LLR_FRAC_BITS` in the package),
without which the loss exceeds 0.4 dB.

## Layout

Synthesis of the whole block gives 1,148,528 cells with the nine macros, 170,851 flip-flops and 18.32 mm2 at the slow
corner (`make synth`). Table mode and the exact stale mark made up most of the growth over the release before it
(933,385 cells, 150,388 flip-flops and 15.51 mm2): the lookups of F and G in acf_line and acf_vnu, which grow by about
27,500 and 82,000 cells alone, the six own_phi bits of every line message slot in the three contexts' message rings,
the index bits and own_phi values in acf_bund's tap register, and the stale marks of the job records. That is past
the size at which the block is laid out whole, so each unit is laid out on its own at full size from one
configuration (`syn/layout/config.mk`) and the constraints of synthesis (`syn/acf_top.sdc`).

The constraints give every port separate minimum and maximum delays. An input may change from 0.4 ns after the clock
edge at `clk` until a quarter of the period after it. An output must be stable a quarter of the period before the
next edge and must not change until 0.4 ns after the edge (a minimum output delay of -0.4 ns, so 0.45 ns with the
hold uncertainty), and every output's hold check is timed against that. For the integrator, the 0.4 ns covers the
largest D-pin hold time of the PDK's flip-flops, 0.315 ns at the slow corner and 0.161 ns at the fast one (at the
tables' largest slew, 2.5 ns), and leaves 0.085 ns of clock skew from the block's `clk` pin to a receiving
flip-flop. A receiver with more skew or a longer hold time needs delay of its own. Interface ports of a unit get the
same budgets as the pins of the chip. Between two units the hold budget is split, because the sending unit
guarantees the 0.4 ns that the receiving unit assumes, but the two quarter-period setup budgets overlap, so only the
whole-block run below times the setup of paths between units.

acf_mem carries all nine SRAM macros, the three contexts' rings and the channel ring on a 4,240 um die. The flow is
OpenROAD-flow-scripts on IHP SG13G2 with `CORNERS = slow fast` (1.08 V and 1.32 V) and a hold margin of 0.2 ns. The
table below comes from `make pnr-unit UNIT=name` for each unit and `make pnr-report`, which are the two steps of
`make pnr`. Every unit was laid out on the final RTL with the constraints above, and each met its timing and routing
on its first run on its die. acf_mem ran with four cores (`PNR_CORES=4`) and the others with two, on a machine shared
with other work, so the run times, which are the sums of the flow's step times, compare only roughly with each other.
The two output hold columns are the worst hold slack at an output port.

| Unit | Die (um) | Cells | Util. (%) | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) | Output hold slow (ns) | Output hold fast (ns) | Unrouted nets | Router DRC | Run time (min) |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| acf_regs | 747 x 747 | 17,685 | 50.5 | +4.191 | +0.253 | +5.247 | +0.191 | +0.686 | +0.228 | 0 | 0 | 0.4 |
| acf_jobq | 699 x 699 | 16,842 | 52.5 | +3.590 | +0.257 | +5.003 | +0.180 | +0.594 | +0.180 | 0 | 0 | 0.3 |
| acf_soft | 631 x 631 | 14,006 | 53.2 | +3.831 | +0.250 | +5.105 | +0.192 | +0.723 | +0.231 | 0 | 0 | 0.3 |
| acf_enc | 489 x 489 | 7,553 | 47.6 | +5.523 | +0.253 | +7.614 | +0.194 | +1.185 | +0.246 | 0 | 0 | 0.2 |
| acf_syn | 580 x 580 | 10,136 | 49.0 | +7.602 | +0.252 | +8.472 | +0.178 | +0.987 | +0.178 | 0 | 0 | 0.2 |
| acf_out | 992 x 992 | 29,795 | 48.4 | +3.359 | +0.292 | +4.902 | +0.189 | +0.735 | +0.189 | 0 | 0 | 0.8 |
| acf_mlgd | 1163 x 1163 | 43,010 | 50.0 | +5.228 | +0.258 | +5.685 | +0.173 | +0.607 | +0.213 | 0 | 0 | 0.8 |
| acf_line | 1518 x 1518 | 92,132 | 54.4 | +6.182 | +0.324 | +8.305 | +0.178 | +0.959 | +0.189 | 0 | 0 | 1.5 |
| acf_bund | 3349 x 3349 | 242,689 | 30.9 | +2.560 | +0.509 | +6.527 | +0.181 | +1.487 | +0.481 | 0 | 0 | 4.0 |
| acf_vnu | 2583 x 2583 | 289,443 | 51.2 | +5.661 | +0.220 | +7.736 | +0.158 | +1.059 | +0.244 | 0 | 0 | 5.5 |
| acf_mem | 4240 x 4240 | 765,852 | 69.2 | +1.096 | +0.228 | +5.574 | +0.155 | +0.714 | +0.271 | 0 | 0 | 14.7 |

In acf_regs hold repair put a delay cell on the input-to-output path from the admission count to `prdata`, the kind
of path whose output hold check could not fail under the earlier constraints.

acf_mem's clock tree has 2.05 ns of skew after routing and its hold repair inserts 100,429 buffers (92,346 after the
clock tree and 8,083 after global route). The skew lies between the macro clock pins, which
are reached first, and the ring flip-flops, and the hold buffers come from the 0.2 ns margin on ring shifts between
neighbouring flip-flops. Its worst setup paths run from the unit's inputs (`line_msg.valid`) into the message ring
slots, through hold delay cells that pad the 0.4 ns minimum input delay against the ring flip-flops' late clock.
acf_bund's worst path has the same form. The last release's attempt with the flow's clock-tree variables for
acf_mem alone gave no less skew, so the configuration keeps its settings.

The whole `acf_top` was taken at full size with its macros through placement, clock tree and global route
(`make pnr-top`), and timed on the global routes at both corners, on the final RTL. It ran on a 6,805 um square die at
44% utilisation with 1,386,973 cells, 87,152 hold buffers inserted after the clock tree and 9,402 after global route,
and the flow took 11 minutes after 2.4 minutes of synthesis, on four cores. The clock tree reaches 170,867 sinks with
3.01 to 3.09 ns of latency. Nothing fails, total negative slack is 0 at both checks, and 12 antenna violations were
repaired with diodes. Its global route leaves 6 gcell edges one track over their adjusted capacity, each with free
tracks. The worst hold slack at an output port is +1.086 ns at the slow corner and +0.436 ns at the fast one, both on
`s_axis_tuser[10]` to `s_axis_tready`. Outputs launched by flip-flops hold far longer, since they launch after the
3 ns clock tree. Its worst paths:

| Corner and check | Path | Slack |
|---|---|---|
| slow, setup | `rst_n` to `pslverr`, through five hold delay cells | +1.164 ns |
| slow, setup | `rst_n` to `pready` | +1.302 ns |
| slow, setup | `cmd_slot[0]` to `cmd_ready` | +1.337 ns |
| slow, hold | acf_soft's channel LLR to a channel ring macro's data input | +0.266 ns |
| fast, setup | `rst_n` to `pslverr` | +3.965 ns |
| fast, hold | a message ring slot of context 0 to acf_bund's tap register | +0.199 ns |

The setup paths from `rst_n` run through hold delay cells that pad its 0.4 ns minimum input delay against the
clock tree's latency.

## Netlist checks

The equivalence checker proves each routed netlist equal to its RTL with the macros compared at their pins
(`make equiv`). When the direct proof of a unit gives no answer, the unit is proved again in two steps: the RTL
against the synthesized netlist that layout started from, then that netlist against the routed one, gate by gate.
The synthesized netlist of `acf_top` runs the top-level testbench with the PDK's cell models and the
project's SRAM model, without the bound checkers, which reach inside the RTL (`make gate-test`, `make gate-x`).

| Unit | Cells | Result | Time (s) |
|---|---|---|---|
| acf_regs | 17,685 | equal | 8 |
| acf_jobq | 16,840 | equal | 4 |
| acf_soft | 14,006 | equal | 6 |
| acf_enc | 7,553 | equal | 7 |
| acf_syn | 10,136 | equal | 3 |
| acf_mlgd | 43,008 | equal | 40 |
| acf_out | 29,788 | equal, the 96 code bits of the offsets and the 64 port bits each a flip-flop of its own | 21 |
| acf_line | 91,608 | equal | 160 |
| acf_bund | 239,797 | equal | 104 |
| acf_vnu | 286,616 | equal, proved directly | 158 |
| acf_mem | 765,721 | equal | 75 |

The times were taken on a machine shared with other work, every unit against the final RTL, and none needed the
two-step proof. acf_out keeps the offsets' protection: each of the 96 stored code bits and each of the 64 port bits is a flip-flop of
its own, found by their names among the netlist's flip-flops, and a keep attribute stops synthesis from joining the
code's data bits with the port register that loads the same value (96 flip-flops named `u_track.offset_code_q` and
64 named `u_track.offset` in acf_out's routed netlist). The gate-level runs below used a netlist that `make synth`
made from the final RTL. The synthesized netlist of the whole block passes
`hard_decode_1023` (10,119 cycles), `awgn_short` (685 cycles), `parity_restart_short` (588 cycles, one (63,45) job
that restarts once and completes OK), `context_short` (284 cycles, three (63,45) jobs iterating in the three
contexts), `track_short` (165 cycles, eight (63,45) jobs on a tracked slot whose offset steps up to +2 and then
down to -2 through the closed loop) and `table_short` (540 cycles, three (63,45) jobs iterating at once with a
min-sum job between two table-mode ones, then a table-mode word that fails all eight iterations) and
`framing_stray_idle` (516 cycles, stray beats with no job admitted, beats in the first cycle after resets and three
OK jobs among them) with `make gate-test GATE_TESTS="hard_decode_1023 awgn_short parity_restart_short context_short
track_short table_short framing_stray_idle"`.
The testbench leaves out its force of a stored offset bit for a netlist, which has no such register name, so
`track_offset_upset` runs on the RTL only.

Started from X, every valid and ready, `pready`, `pslverr`, `irq` and `read_offset` are known from the first cycle
after reset. The payload fields without a reset are X until their first transfer, while their valid is low:
`m_axis_tdata`, `m_axis_tlast`, `m_axis_tuser`, and every `cpl_*` field other than `cpl_valid`, with `cpl_restarts`
and `cpl_up` among them. `prdata` is known in every cycle. This was checked with `make gate-x`, which starts two
runs from X: `hard_decode_63` after 2,000 idle cycles (3,389 cycles) and `table_short` after 2,000 idle cycles
(2,540 cycles), so that table mode also starts from X.

## Known issues

None of these is data corruption or a hang.

| Issue | Reason |
|---|---|
| The iterative figure at `CONTEXTS` = 2 (360.2 cycles per codeword against 400) rests on the present timing of the bit phase and the load. The bit update's sixth stage alone took it from 362.2 to 396.4, and it came back to 360.2 only when the context table took a phase's done into readiness in its own cycle. | With two contexts the two jobs end close together, and the second context waits for the shared channel ring, which turns round in its first line phase and a load, about 145 cycles. The non-speculative first line phase of the loaded job then keeps the two contexts in step. A second channel ring, or a second loaded job waiting, would remove the wait. Any change to the bit path or the loader must be checked with `make iterative-throughput`. |
| The whole `acf_top` is laid out through global route only, and timed on global-route wires rather than extracted ones. Its global route leaves 6 gcell edges one track over their adjusted capacity. | Detailed routing of 1.4 million cells was not attempted on our machines. Every unit is routed in full on its own, and a full route of the whole block may find DRC violations where the global route is over capacity. |
| No sign-off DRC or layout-versus-schematic check has been run on any unit. | Only the router's own checks (no open net, no DRC violation, no antenna violation) are clean. |
| Hold slack ends under the 0.2 ns hold margin in every unit at the fast corner, lowest +0.155 ns (acf_mem), and at +0.199 ns on the whole block through global route. | Repair stops near the margin before the final extraction. Every figure is positive. acf_mem's 2.05 ns of clock skew lies between the macros and the flip-flops. acf_bund's hold repair after the clock tree stopped at its buffer limit (38,335 buffers) at +0.148 ns and ends at +0.181 ns after routing. |
| The output hold guarantee of 0.4 ns after the clock edge leaves the integrator 0.085 ns of clock skew to a receiving flip-flop at the PDK's largest hold time (0.315 ns, slow corner, 2.5 ns slew). Between two units of the block it leaves none, since the sender guarantees exactly the 0.4 ns that the receiver assumes. | The figure matches the 0.4 ns minimum input delay that the block assumes of its own senders. At slews up to 0.52 ns the flip-flops' hold times are 0.10 ns (slow) and 0.06 ns (fast), which leaves about 0.3 ns. Paths between units are timed with the real clock tree only in the whole-block run, through global route, where every hold slack is positive. |
| The synthesis estimate with wires and repair meets the clock by only +0.100 ns, on acf_bund's tap group register into a super value. | The estimate's worst path moves between runs (acf_line's valid delay into a message ring slot had +0.009 ns in the release before). acf_bund laid out alone has +2.560 ns and the whole block through global route +1.164 ns, so the estimate is the tighter figure. No attempt at more margin was made. |
| The ingress tells a pass by its tag and pass index only. A late pass of a closed job that is presented after a later command with the same tag has been admitted is taken as that job's pass. | The interface specification makes it a rule for the host to send every beat of the earlier job before the new command's handshake. `top_framing_stale_idle` and `top_framing_stale_open` check that such a beat is dropped before the handshake. |
| `top_framing_random_loss` runs one seed, and about half of its jobs end as FRAMING_ERROR. The scoreboard lets a stray beat wait while a pass may still be filled with zero words, with no limit on the wait. | The rule that every beat waits during a fill is in the interface specification, but the test allows the wait rather than measuring it. |
| acf_bund is laid out alone at 31% utilisation. | Its 26,355 interface pins, 3,900 more than before table mode, need a die that large (3,351 um). This only concerns the layout of the unit alone, not the block. |
| At Kmax 8 a lone (1023,813) codeword takes 1,272 to 1,344 cycles from its last input beat. | The 1,000-cycle target is met at Kmax 5, where the requirements set the iterative figures. Eight iterations take sixteen phases. |
| Three branches added by the timing repairs read zero on Verilator in the CI run: the profile read register's two forwards of a parity injection in acf_regs, and the decrement arm of the restart's copy of the tail count (`tail_prior_next`) in acf_jobq. | The injection forwards can only be taken when a setup phase falls in the access phase of a write to `PARITY_INJECT`, which APB never does, so they keep the register exact for any input but no test reaches them. The copy of the tail count repeats the register's own decrement, whose arm a coverage exclusion already takes out as unreachable (a tail is made with its drain at zero). The copy has no such exclusion, and the register could take its next value from the copy rather than repeat it; that RTL change was not made. |
| The 32-bit counters' saturation in acf_out_regs is not reached by any test, so one line and one branch stay uncovered. Lines of acf_jobq's flag and restart logic stay unreached at the top level: two reports of one job in one cycle, the held speculative error, an abort timed at the restart station's read cycle and an error found by the bit phase of iteration Kmax. | The counter takes 2^32 counts, and no register can preload it. The job tracking bench reaches the held speculative error, the stale-attempt flag and the restart drop at the load stage. Two branches that cannot be reached are excluded with their reasons. |
| The drift study's figures for read-threshold tracking are marginal. At the recommended limits (12 and 40), seed 1 meets both plan figures for both codes, but (255,191) misses the 20% on its seed 2 (1.217 times) and (1023,813) the 2 steps on its seed 3 (2.14 steps). | The study is the reference model's (`make drift-study`), and the plan's figures are model figures: the block's offsets depend on completion timing and are never compared with a timing-free run. Half and twice the limits do worse. A smaller step of the sequencer's DAC, or a limit per code chosen with the customer's channel data, would give margin. |
| The tracker's proof (`make formal`, task `acf_out_track_prove`) has no upset in it. | The correction of a flipped stored bit is proved on the decoder alone and checked in simulation by the tracker's unit bench (`unit_track`, which holds each of the 12 stored bits of a slot wrong under traffic) and `top_track_offset_upset`. The proof now covers the step's direction, the accumulator's value after every update, the stale rule and the timing of the TRACK pulse. |
| Accumulators and stale marks of the tracker are not protected. | An upset accumulator costs at most one wrong step, and an upset mark either drops one job's counts or lets one stale job feed the tracker. The offsets, which steer every read, are corrected. |
| Three branch points of the tracker's clamp and bound-reach functions read zero in the coverage report, so the branch figure counts them as unreached. | Each is the arm of an `if` that ends in a `return`, and the coverage build does not count such an arm although it runs: in `clamp` the select inside the arm's `return` is counted 403,658 times against a count of 0 for the arm itself, and in `reaches_bound` the arm's 3,072 runs are the difference between the function's calls and its other arm. The RTL was left as it is, since the layout and the proofs are of this form. |
| The formal proofs run on the (63,45) code with host tags limited to 32 values. | The requirements ask for the (63,45) code. |
| The restart properties are not proved for every reachable state. The induction of the `parity` task does not close at depth 3 and that of `parity_progress` at depth 20. `parity_bmc` holds them for 15 cycles from reset and `parity_late` for 28, which end before the first counted error. The deeper soft and parity covers (two contexts bound, a restart, STATE_ERROR) did not finish at depth 36. | `parity` needs an upper bound on the ring models' done and an invariant that limits the dispatches of one job index while a phase of it runs. `parity_progress` starts from a corrupt job that has waited close to its bound, and no invariant ties that wait to its verdict and drain. `make formal` lists both as known issues. The neighbours now keep the design's verdict bound, so `parity_late` finds no counterexample. |
| acf_line's control logic (valid pipeline, group fields, lane masks) has no planted fault. | It is built of shifts, copies and selections that no operator of the fixed list applies to, so the draw finds no control line there. |
| The job tracking bench (`unit_jobq`) no longer kills planted fault M36 (the soft completion register's abort of a waiting record) since the launchers decide at the next-to-last group. | Its row now names `top_abort_waiting_record`, which kills it. Which case of the bench had caught it before was not traced. |
| One planted fault (M17) is waived rather than killed or proved. | It appears equivalent: bundle slot 17 takes an unused sum during (255,191) words and is never read before the next restart, but neither the equivalence check nor a miter proof finished. The reason is in `dv/mutants/README.rst`. |
| Review finding 25 asks for a restart when a working LLR slot is upset after its last line tap. The design completes such a job with no error and no restart. | The bit update reads no old working LLR, so the upset word is rewritten unread and the result is correct. `top_parity_llr_after_taps` checks exactly that. |
| The review's parked context after a held speculative error on (63,45) is not reproduced at the top level. | The bit phase's verdict comes two cycles after its done, before any report of the speculative line phase after it, so no error is held there. The release of a parked corrupt job is tested through at-once flips of bundle totals (`top_context_parked_parity`) and proved in the formal `soft` task. |
| The cost of a restart is measured on a lone (1023,813) codeword in min-sum mode only, for errors found by the first line phase, the line phase of iteration 3 and the bit phase of iteration 5. | Between these the cost grows by 72 cycles a phase, and the last bit phase costs 803 cycles, 30 under the 833 of the whole run without the error. The test's bound of 833 assumes that the restart's wait for the corrupt attempt's last results and its second bank read take no longer than the 26 output beats and the completion of the run without the error, which the interface specification gives no figure for. The two later injections are timed from the last input beat, 50 cycles or more inside their windows, so a change to the load or phase timing can move them into a neighbouring phase, which the test then reports as a failure. |
| `m_axis_tdata`, `m_axis_tlast`, `m_axis_tuser` and the `cpl_*` fields other than `cpl_valid` come from registers without reset. | They are X after reset until the first job, while their valid signals are low, as the start from X shows. |
| The (63,45) generator is compared with galois's BCH generator built over the same field as the code (`galois.BCH(63, 45, extension_field=GF)`). | `galois.BCH(63, 45)` on its own picks the primitive polynomial x^6 + x + 1, whose code differs from the one built on galois's default GF(2^6). |
| Table mode needs map entries on a nat scale of a few nats. A one-read map of +-3 on (1023,813), or +-2 on (255,191), gives every line a sum of F of 63 or more, and every line value and term is then 0, so nothing is corrected. The interface specification says so. | F has 4 fractional bits in 6, so F(12) = 2 where phi(3) is 1.6 steps. The floating-point Table I still corrects such words in part. The reset maps are clear of this, and no test uses such a map. |
| In table mode the largest line value and term is G(0) = 19, 4.75 nats. | The phi value 0 stands for every sum below half a step, and G(0) takes a quarter step. A line whose other points are all reliable would otherwise get G(0) = 63, 15.75 nats, far more than Table I gives it. |
| The clamp of t at 0 in the bit update is reached only in the bit update's unit bench (`unit_vnu_table`, 207 groups at the clamp), never at the top level, and the top-level checker of S >= own_phi never sees a violation there. | An upset between two line taps is found by the later tap's parity check, and a corrupt attempt starts no further phase, so no table-mode bit phase sees the mismatch. `top_table_parity_between_taps` ends in a restart with the model's data. An upset after the last line tap is never read in table mode either, since the bit phase takes the bit's own F from its line's message (`top_table_parity_after_taps`, no restart). |
| `top_table_max_shortening` allows one word in ten to differ from the floating-point Table I. | At higher error weights 10 to 15% of maximally shortened words decode differently in fixed point from rounding alone, so the test leaves out words where the fixed-point model and the floating-point Table I disagree, counts them and fails above one in ten. None disagreed at the weights it uses. |
| The proof that every phase start of a restarted job carries its latched algorithm (`make formal`, task `acf_jobq_parity_algorithm`) takes the other restart assertions as assumptions. | Those are the assertions of the `parity` task, whose induction does not close (see above). The `acf_jobq_soft` task proves the algorithm of every phase start without restarts by induction. |
| The 10,000-job random run (`make random-long JOBS=10000`) has passed on seed 1 only. The test list runs the first 500 jobs of the same seed, which is the same case in every CI run. | A run takes 10 to 35 minutes on our machine, depending on its load. The three faults of the testbench and the case writer that the first 10,000-job run on the tree with table mode found also showed at 600 jobs on seeds 6 and 10, so short runs on other seeds are a cheap way to look for more. |

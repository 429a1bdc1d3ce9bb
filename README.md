# Acanthus-FEC 1.0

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
| `make formal` | SymbiYosys proofs of job tracking (hard and soft paths) and bank drain |
| `make mutants` | Planted one-line faults, each run against its catching test |
| `make verilator-test` | The top-level tests on the Verilator build, without coverage |
| `make random-long` | The long random run, 4,000 commands by default (`SEED=7 JOBS=3500` to change) |
| `make pnr` | Layout of every unit in turn under OpenROAD-flow-scripts, then the results table (`make pnr-unit UNIT=acf_enc` for one unit, `make pnr-report` for the table alone) |
| `make pnr-top` | The whole block with its macros through placement, clock tree and global route, timed at both corners |
| `make equiv` | Equivalence of every routed unit with its RTL (`make equiv-unit UNIT=acf_enc` for one) |
| `make gate-test` | Two top-level tests on the synthesized netlist of `acf_top` |
| `make gate-x` | The synthesized netlist started from X, checking that every control output is known after reset |
| `bash .ci/run` | What CI runs: lint, the model checks and tests, simulation tests, coverage, formal proofs, elaboration and the planted faults. Layout, equivalence and the gate-level runs stay outside it. |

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
| Idle input cycles caused by commits that flip at once, back-to-back (1023,813) jobs | none | 0 (a second commit before the drain: 103, as allowed) | `make sim-test TESTS=top_commit_traffic` |
| Long random run, seed 1 (mixed codes, shortening, policies and read counts, commits and second commits, parity flips on bound banks, aborts, backpressure) | every result equal to the model | 4,001 jobs over 318,941 cycles, no error | `make random-long` |
| Line and branch coverage of the RTL | at least 90% each | 99.78% of lines and 99.85% of branches, every cover point reached, the new checker point `reset_iterate_load` included | `make coverage` |
| Formal properties | proved | 297 assertions proved by k-induction and 18 covers reached over eight tasks | `make formal` |
| Planted faults | every row killed or proved, at most two waived | 58 rows: 45 killed by their tests, 12 proved equivalent, 1 waived (M17) | `make mutants` |
| Setup and hold slack of every unit at the slow and fast corners, 12.5 ns, after routing | no negative slack | all positive, see the layout table | `make pnr` |
| Every net routed and no router DRC violation, each unit | yes | yes, all eleven units | `make pnr` |
| Routed netlists equal to their RTL | every unit | all eleven proved, acf_vnu in two steps through its synthesized netlist (see the known issues) | `make equiv` |
| Synthesized `acf_top` in the simulator, `hard_decode_1023` and `awgn_short` | pass | both pass (10,619 and 769 cycles) | `make gate-test` |
| Synthesized `acf_top` started from X | every control output known after reset | known from the first cycle after reset, 2,000 idle cycles and `hard_decode_63` (3,543 edges checked) | `make gate-x` |

The fixed-point study ran 8,000 to 30,000 frames per Eb/N0 point and interpolates the frame error rate in the log
domain. Its working LLRs carry two fractional bits below the channel LLR's unit (`LLR_FRAC_BITS` in the package),
without which the loss exceeds 0.4 dB.

## Layout

Synthesis of the whole block gives 723,898 cells with the nine macros, 112,043 flip-flops and 11.96 mm2 at the slow
corner (`make synth`). That is past the size at which the block is laid out whole, so each unit is laid out on its
own at full size from one configuration (`syn/layout/config.mk`) and the constraints of synthesis
(`syn/acf_top.sdc`, with separate minimum and maximum delays on every port, a quarter of the period at most and
0.4 ns at least). Interface ports of a unit get the same budgets as the pins of the chip. acf_mem carries all nine
SRAM macros and both contexts' rings. The flow is OpenROAD-flow-scripts on IHP SG13G2 with `CORNERS = slow fast`
(1.08 V and 1.32 V) and a hold margin of 0.2 ns. The table below comes from `make pnr-unit UNIT=name` for each unit
and `make pnr-report`, which are the two steps of `make pnr`. Every unit met its timing on its first complete run,
so no RTL change was needed. acf_bund and acf_vnu first had to get their pins spread over two layers on every side
before their routes completed.

| Unit | Die (um) | Cells | Util. (%) | Setup slow (ns) | Hold slow (ns) | Setup fast (ns) | Hold fast (ns) | Unrouted nets | Router DRC | Run time (min) |
|---|---|---|---|---|---|---|---|---|---|---|
| acf_regs | 815 x 815 | 20,735 | 51.1 | +3.025 | +0.257 | +5.173 | +0.189 | 0 | 0 | 1.7 |
| acf_jobq | 590 x 590 | 11,260 | 50.9 | +3.770 | +0.247 | +5.083 | +0.189 | 0 | 0 | 0.9 |
| acf_soft | 617 x 617 | 13,019 | 51.5 | +4.423 | +0.255 | +5.354 | +0.187 | 0 | 0 | 1.1 |
| acf_enc | 488 x 488 | 7,466 | 47.2 | +6.072 | +0.302 | +7.848 | +0.193 | 0 | 0 | 0.8 |
| acf_syn | 562 x 562 | 9,392 | 47.9 | +7.828 | +0.242 | +8.667 | +0.191 | 0 | 0 | 0.9 |
| acf_out | 848 x 848 | 20,305 | 47.8 | +3.502 | +0.276 | +4.962 | +0.194 | 0 | 0 | 1.6 |
| acf_mlgd | 1156 x 1156 | 42,298 | 49.7 | +5.559 | +0.276 | +5.815 | +0.181 | 0 | 0 | 2.3 |
| acf_line | 1227 x 1227 | 54,483 | 54.6 | +5.844 | +0.292 | +8.382 | +0.167 | 0 | 0 | 1.3 |
| acf_bund | 2938 x 2938 | 178,019 | 30.1 | +4.166 | +0.255 | +7.186 | +0.184 | 0 | 0 | 6.3 |
| acf_vnu | 2085 x 2085 | 190,445 | 52.0 | +3.665 | +0.164 | +6.892 | +0.185 | 0 | 0 | 5.4 |
| acf_mem | 3500 x 3500 | 445,501 | 61.1 | +0.547 | +0.181 | +3.851 | +0.157 | 0 | 0 | 23.4 |

The whole `acf_top` was run once at full size with its macros through placement, clock tree and global route
(`make pnr-top`), so the ring taps and move enables that cross the unit boundaries are timed where they are placed.
It has 890,604 cells after the clock tree and repair on a 5,505 um square die at 44.2% utilisation, and was timed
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
| acf_regs | 20,735 | equal | 29 |
| acf_jobq | 11,260 | equal | 8 |
| acf_soft | 13,018 | equal | 14 |
| acf_enc | 7,466 | equal | 11 |
| acf_syn | 9,392 | equal | 9 |
| acf_mlgd | 42,298 | equal | 93 |
| acf_out | 20,304 | equal | 23 |
| acf_line | 54,131 | equal | 17 |
| acf_bund | 176,201 | equal | 73 |
| acf_vnu | 188,628 | equal in two steps through the synthesized netlist (no answer from the direct proof) | 1,867 |
| acf_mem | 445,182 | equal | 71 |

Started from X, every valid and ready, `pready`, `pslverr` and `irq` is known from the first cycle after reset. The
payload fields without a reset are X until their first transfer, while their valid is low: `m_axis_tdata`,
`m_axis_tlast`, `m_axis_tuser`, and every `cpl_*` field other than `cpl_valid`. `prdata` is known in every cycle.

## Known issues

None of these is data corruption or a hang.

| Issue | Reason |
|---|---|
| The routed netlist of acf_vnu has no direct proof against its RTL. The equivalence checker left 584 compare points open in the bit-update lanes' partial-sum registers after 1,800 s on four threads (534 after 3,600 s on two). | It is proved in two steps instead, the RTL against the synthesized netlist (64 s) and that netlist against the routed one (7 s), both equal, which makes every power-up of the routed netlist act as one of the RTL. The synthesized netlist alone proves directly in about a minute, so the checker's guidance from the synthesis stages stalls only on the routed netlist's buffers and resized cells. |
| The whole `acf_top` is laid out through global route only, and timed on global-route wires rather than extracted ones. Its global route leaves 38 gcell edges one track over capacity at the corners of the macros (2.7% of the die over 100%). | Detailed routing of 890,000 cells was not attempted on our machines. Every unit is routed in full on its own, and a full route of the whole block may find DRC violations at those macro corners. |
| No sign-off DRC or layout-versus-schematic check has been run on any unit. | Only the router's own checks (no open net, no DRC violation, no antenna violation) are clean. |
| Hold slack ends under the 0.2 ns hold margin in every unit at the fast corner and in acf_vnu and acf_mem at the slow corner, lowest +0.157 ns (acf_mem, fast). | Repair stops near the margin before the final extraction. Every figure is positive. acf_mem's clock tree has 1.9 ns of skew, which costs about 52,000 hold buffers on the ring shift paths. |
| acf_mem's worst setup slack at the slow corner is +0.547 ns by the flow's report and +0.39 ns when timed again from the written SPEF. | Both are positive. The table quotes the flow's report. The worst path starts at `rst_n`, and the worst register-to-register path has +1.39 ns. |
| acf_bund is laid out alone at 30% utilisation. | Its 22,481 interface pins need a die that large. This only concerns the layout of the unit alone, not the block. |
| A (1023,813) phase slot takes 73 cycles from start to done, one more than the plan's 64 steps and 8 cycles of drain, and slots of the whole design start 74 cycles apart. | The first group is issued the cycle after the start pulse from a register, because the issue moves up to 19,000 ring flops, and the scheduler picks the next slot one cycle after done. The 400-cycle target is met with 367.5. |
| At Kmax 8 a lone (1023,813) codeword takes 1,270 to 1,342 cycles from its last input beat. | The 1,000-cycle target is met at Kmax 5, where the requirements set the iterative figures. Eight iterations take sixteen slots. |
| The 32-bit counters' saturation in acf_out_regs is not reached by any test, so one line and one branch stay uncovered. | It takes 2^32 counts, and no register can preload a counter. Verilator also places no coverage points in package functions (`plan_job`, `cfg_word_valid`, `soft_record`), so those are not measured. |
| The formal proofs run on the (63,45) code with host tags limited to 32 values, and their progress bounds assume neighbours that answer within a cycle. | The requirements ask for the (63,45) code. The line-phase side of the slot launch rules has no simulation form, because no port shows which job a line phase belongs to. |
| acf_line's control logic (valid pipeline, group and phase fields, lane masks) has no planted fault. | It is built of shifts, copies and selections that no operator of the fixed list applies to, so the draw finds no control line there. The eight rows of acf_line are in its minimum tree and tau arithmetic. |
| One planted fault (M17) is waived rather than killed or proved. | It appears equivalent: bundle slot 17 takes an unused sum during (255,191) words and is never read before the next restart, but neither the equivalence check nor a miter proof finished. The reason is in `dv/mutants/README.rst`. |
| The random run has no framing errors and no resets among its episodes. | Framing errors and resets have tests of their own (`framing_*`, `reset_traffic`, `soft_reset_traffic`) but are not mixed into the random traffic. One run holds at most about 4,090 jobs, the size of the testbench's job table, so a longer run takes more seeds. |
| The scenario builder's wait for one completion marks every earlier job as done, although completions of the hard and soft paths may come in another order. | A test that commits or reuses a tag right after such a wait could expect a flip at once where the design rightly makes the commit pending. No test has failed from it, and the random run waits for the block to go idle instead. |
| `m_axis_tdata`, `m_axis_tlast`, `m_axis_tuser` and the `cpl_*` fields other than `cpl_valid` come from registers without reset. | They are X after reset until the first job, while their valid signals are low, as the start from X shows. |
| The (63,45) generator is compared with galois's BCH generator built over the same field as the code (`galois.BCH(63, 45, extension_field=GF)`). | `galois.BCH(63, 45)` on its own picks the primitive polynomial x^6 + x + 1, whose code differs from the one built on galois's default GF(2^6). |

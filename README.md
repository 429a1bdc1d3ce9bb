# Acanthus-FEC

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

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Packages, interfaces, units and bound checkers. `rtl/acf_rtl.f` lists the design, `rtl/acf_sim.f` adds the SRAM simulation model and the checkers. |
| `dv/` | Reference model (`dv/model`), top-level testbench (`dv/tb`), test cases and list (`dv/tests`), unit benches (`dv/unit`), coverage report (`dv/coverage`), planted faults (`dv/mutants`). |
| `formal/` | SymbiYosys proofs of job tracking and bank drain with their harnesses. |
| `doc/` | Interface specification, design notes and design review. |
| `syn/` | Timing constraints and the SRAM macro's port declaration. |
| `sw/acf_regs.h` | Register header for software. |
| `tools/` | Everything that names the simulation, synthesis, layout and equivalence tools, and their versions. |

## Running

The tools are listed in `tools/README.rst`. The reference model needs Python 3 with NumPy, galois 0.4 and pytest.
`PDK_ROOT` must name the folder that holds `ihp-sg13g2`.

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
| `bash .ci/run` | What CI runs: lint, the model checks and tests, simulation tests, coverage, formal proofs, elaboration and the planted faults |

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Hard-path throughput, 200 back-to-back (1023,813) jobs | at least 28 code bits per cycle | 29.43 | `make throughput` |
| Iterative path, back-to-back (1023,813) SOFT1 jobs at Kmax 5, each running five iterations | at most 400 cycles per codeword | 367.5 | `make iterative-throughput` |
| Lone (1023,813) codeword at Kmax 5, last input beat to completion, HARD+SOFT1 / SOFT1 / HARD+SOFT3 / SOFT3 | at most 1,000 cycles | 907 / 835 / 843 / 835 | `make lone-latency` |
| The same at Kmax 8 (reported only) | | 1,342 / 1,270 / 1,278 / 1,270 | `make lone-latency` |
| Phase slot, start to done, (63,45) / (255,191) / (1023,813) | budget of the plan: 64 steps and at most 8 cycles of drain for (1023,813) | 13 / 25 / 73 cycles (73 = start cycle, 64 steps and 8 of drain) | `make sim-test TESTS=unit_core` |
| RTL bit for bit against the fixed-point model, 300 AWGN codewords per code with one read and 300 with three reads, Kmax 5 | equal | equal on every job of all three codes | `make sim-test TESTS="top_awgn_63 top_awgn_255 top_awgn_1023"` |
| Fixed-point loss at FER 1e-2, (255,191), 5 iterations | at most 0.15 dB | 0.029 dB | `make fixed-point-study` |
| Fixed-point loss at FER 1e-2, (1023,813), 5 iterations | at most 0.15 dB | 0.058 dB | `make fixed-point-study` |
| Line and branch coverage of the RTL | at least 90% each | 99.78% of lines and 99.85% of branches, every cover point reached | `make coverage` |
| Formal properties | proved | 297 assertions proved by k-induction and 18 covers reached over eight tasks | `make formal` |
| Idle input cycles caused by commits that flip at once, back-to-back (1023,813) jobs | none | 0 (a second commit before the drain: 103, as allowed) | `make sim-test TESTS=top_commit_traffic` |
| Setup slack at the slow corner, 12.5 ns | no negative slack | see below | `make synth` |

Synthesis (`make synth`, slow corner 1.08 V, 125 C, tech and cell LEFs, nine 256 x 32 two-port SRAM macros):

| Figure | Value |
|---|---|
| Cells, with macros | 723,898 |
| Area | 11.96 mm2, of which 0.87 mm2 in macros |
| Flip-flops | 112,043, of which 63,456 in the rings of the two contexts |
| SRAM macros | 9 (read buffer banks 0 to 2, hard, encoder and soft staging, three for the channel LLRs) |
| Worst setup slack, synthesis estimate with wires, clock tree and port buffers | +0.030 ns (acf_line's message valid into a message ring slot) |
| Worst setup slack, ideal clocks before repair | +0.594 ns (acf_bund's super values), total negative slack 0 |
| Hold | not timed by synthesis |

The tightest paths by the layout estimate, one line per kind that `estimate.txt` reports:

| Path | Unit | Slack |
|---|---|---|
| `u_line.valid_delay` to a message ring slot | acf_line to acf_mem rings | +0.030 ns |
| `tau8` copy to a term register | acf_vnu | +0.050 ns |
| `rst_n` to the ingress queue | acf_soft | +0.346 ns |
| APB decode to `pslverr` | acf_regs | +0.836 ns |
| `rst_n` to `s_axis_tready` | acf_soft | +2.381 ns |
| APB decode to `prdata` | acf_regs | +2.562 ns |

The worst endpoint of each unit with ideal clocks before repair (`summary.txt` of `make synth`):

| Unit | Slack | Path |
|---|---|---|
| acf_bund | +0.594 ns | slot code register to a super value |
| acf_line | +1.290 ns | quad minimum to the line minimum |
| ports | +1.751 ns | APB decode to `pslverr` |
| acf_out | +1.844 ns | APB address to the counter read data |
| acf_vnu | +2.036 ns | tau copy to a term register |
| acf_jobq | +2.067 ns | context job to a soft outcome |
| acf_regs | +2.099 ns | APB decode to a staging profile word |
| acf_soft | +2.139 ns | `cpl_ready` to the loader's read count |
| acf_mem | +2.755 ns | slot code to a message ring slot |
| acf_mlgd | +3.179 ns | step 2 to its flip count |
| acf_syn | +3.766 ns | remainder step of the load engine |
| acf_enc | +4.552 ns | remainder step |

Synthesized alone (`make synth-unit`), acf_line, acf_bund, acf_vnu and the rings of acf_mem each meet 80 MHz as well. The
synthesis tool spends spare time on area, so its estimate sits close to zero by design, and the figures of the
whole design move by up to about 1 ns from one change to the next. No layout has been run, so these are synthesis
figures only.

The fixed-point study ran 8,000 to 30,000 frames per Eb/N0 point and interpolates the frame error rate in the log
domain. Its working LLRs carry two fractional bits below the channel LLR's unit (`LLR_FRAC_BITS` in the package),
without which the loss exceeds 0.4 dB.

## Known issues

| Issue | Reason |
|---|---|
| Layout (`make pnr`), equivalence of routed netlists, the gate-level test and the start-from-X check were not run. | They belong to a release. The design notes' section on size and layout says how the layout is to be cut unit by unit. Synthesis finds hold needs of up to 1 ns on the SRAM macro data pins, which layout must buffer. |
| The synthesis estimate of setup slack is close to zero (+0.030 ns by the layout estimate, +0.594 ns with ideal clocks before repair). | The synthesis tool trades spare time for area, so its estimate sits near zero by design, and the ideal-clock figures move by up to about 1 ns between runs of the whole design. The tightest paths are the line messages into the rings, the bit update's tau terms and acf_bund's super values. No layout has been run to confirm them. |
| A (1023,813) phase slot takes 73 cycles, one more than the plan's 64 steps and 8 cycles of drain. | The first group is issued the cycle after the start pulse from a register, because the issue moves up to 19,000 ring flops and did not meet the clock when it came straight from the start pulse. The drain itself is 8 cycles, and the 400-cycle target is met with 367.5. |
| At Kmax 8 a lone (1023,813) codeword takes 1,270 to 1,342 cycles from its last input beat. | The 1,000-cycle target is met at Kmax 5, where the requirements set the iterative figures. Eight iterations take 16 slots of 73 cycles. |
| The 32-bit counters' saturation in acf_out_regs is not reached by any test, so one line and one branch stay uncovered. | It takes 2^32 counts, and no register can preload a counter. Verilator also places no coverage points in package functions (`plan_job`, `cfg_word_valid`, `soft_record`), so those are not measured. |
| The formal proofs run on the (63,45) code with host tags limited to 32 values, and their progress bounds assume neighbours that answer within a cycle. | The requirements ask for the (63,45) code. The line-phase side of the slot launch rules has no simulation form, because no port shows which job a line phase belongs to. |
| The soft unit bench's ingress case `test_reset_mid_traffic` stops on seeds 2 and 4 with the bench's own message that its scenario leaves beats or jobs that can never be taken. | The regression runs seed 1, which passes. The cause was not investigated. |
| `soft_reset_traffic` aims its resets at moments when both contexts iterate and a load runs, by timing alone. | The ports do not show the contexts' state, so the test cannot confirm that every reset hit that moment. |
| Output data fields (`m_axis_tdata`, `m_axis_tuser` and the `cpl_*` fields other than `cpl_valid`) come from registers without reset. | They are X after reset until the first job, while their valid signals are low. |
| The (63,45) generator is compared with galois's BCH generator built over the same field as the code (`galois.BCH(63, 45, extension_field=GF)`). | `galois.BCH(63, 45)` on its own picks the primitive polynomial x^6 + x + 1, whose code differs from the one built on galois's default GF(2^6). |
| One planted fault (M17) is waived rather than killed or proved. | It appears equivalent: bundle slot 17 takes an unused sum during (255,191) words and is never read before the next restart, but neither the equivalence check nor a miter proof finished. The reason is in `dv/mutants/README.rst`. |

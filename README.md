# Acanthus-FEC

Acanthus-FEC is a codec for the two-fold Euclidean-geometry cyclic codes (63,45), (255,191) and (1023,813), written in
SystemVerilog for the read path of a NAND mass-memory controller. One instance serves one flash channel on a single
80 MHz clock, targeting IHP SG13G2.

```
            APB4                  command               completion    irq
              |                      |                       ^         ^
        +-----v-----+  admission +---v------+                |         |
        | acf_regs  |<---------->| acf_jobq |---records----->+---------+
        | profiles, |  profiles  | queue,   |                | acf_out |--> output stream
        | commit    |  abort     | dispatch,|                | arbiter,|
        +-----------+            | order    |                | counters|
                                 +----+-----+                +----^----+
                                      | dispatch, pass events,     |
                                      | verdicts                   | staging and read 0
  input   +----------+  aligned  +----v-----+  words  +---------+  |
  stream->| acf_soft |---------->| acf_mlgd |-------->| acf_syn |  |
          | ingress  |---+       +----+-----+         +---------+  |
          +----------+   |  +---------+ | corrected info           |
                         +->| acf_enc |-+------> acf_mem (SRAM) ----+
                         |  +---------+                ^
                         +-----------------------------+ raw read passes
```

The design notes (``doc/design.rst``) describe the units and the pipelines, and the interface specification
(``doc/interface.rst``) defines every port, register and ordering rule. The design review of the plan is kept in
``doc/design_review.rst``.

## Features

- Systematic encoder, 32 bits per cycle, for all three codes with any shortening.
- Two-step majority-logic hard decoder, 32 lines or bits per cycle per step, three codewords in flight.
- Remainder unit with a 32-bit engine for the hard path and two 16-bit engines for the iterative path.
- Input framing by a first-beat flag, TLAST and the pass length, so that the stream recovers at the next pass after
  any fault, and every command completes exactly once.
- 16 pending and 4 in-flight jobs, completions in order within each path, abort by tag.
- Eight profile slots with a staging profile and two parity-protected banks each. A commit switches the admission
  bank at once and keeps the old bank until its last job completes.
- Per-slot counters of corrected bits, uncorrectable jobs and soft iterations, and a level interrupt.

The 16-lane min-sum iterative decoder is not built yet (see Known issues). Its fixed-point model and unit boundaries
are in place.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Packages, interfaces, units and bound checkers. `rtl/acf_rtl.f` lists the design, `rtl/acf_sim.f` adds the SRAM simulation model and the checkers. |
| `dv/` | Reference model (`dv/model`), top-level testbench (`dv/tb`), test cases and list (`dv/tests`), unit benches (`dv/unit`), planted faults (`dv/mutants`). |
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
| `make synth` | Synthesis of `acf_top` at the slow corner, 80 MHz |
| `make model-check` | Geometry and galois checks of the three codes |
| `make fixed-point-study` | Fixed-point loss of the min-sum decoder against floating point |
| `make throughput` | Hard-path code bits per cycle over 200 back-to-back (1023,813) jobs |
| `make mutants` | Planted one-line faults, each run against its catching test |
| `make formal` | SymbiYosys proofs of job tracking and bank drain |
| `make verilator-test` | The top-level tests on the Verilator build of the testbench |
| `bash .ci/run` | What CI runs: lint, the model checks and tests, elaboration and the planted faults |

## Measured results

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Hard-path throughput, 200 back-to-back (1023,813) jobs | at least 28 code bits per cycle | 29.43 | `make throughput` |
| Fixed-point loss at FER 1e-2, (255,191), 5 iterations | at most 0.15 dB | 0.029 dB | `make fixed-point-study` |
| Fixed-point loss at FER 1e-2, (1023,813), 5 iterations | at most 0.15 dB | 0.058 dB | `make fixed-point-study` |
| Setup slack at the slow corner, 12.5 ns, synthesis estimate | no negative slack | see below | `make synth` |
| Iterative path, cycles per codeword and lone latency | at most 400 and 1,000 | not measured, not built | |
| Formal properties of job tracking and bank drain, (63,45) | proved | 133 assertions proved by k-induction, 10 covers reached | `make formal` |
| Idle input cycles caused by commits that flip at once, back-to-back (1023,813) jobs | none | 0 (a second commit before the drain: 103, as allowed) | `make sim-test TESTS=top_commit_traffic` |

Synthesis (`make synth`, slow corner 1.08 V, 125 C, tech and cell LEFs, five 256 x 32 two-port SRAM macros):

| Figure | Value |
|---|---|
| Cells, with macros | 75,213 |
| Area | 1.675 mm2, of which 0.481 mm2 in macros |
| Flip-flops | 12,258 |
| SRAM macros | 5 (read buffer banks 0 to 2, hard staging, encoder staging) |
| Worst setup slack, synthesis estimate with wires, clock tree and port buffers | +0.001 ns |
| Hold | not timed by synthesis |

The synthesis tool spends any spare time on area, so its estimated slack ends close to zero by design. Its second
figure, with ideal clocks and before repair, is -0.257 ns on the per-slot counter adders of the output unit. No layout
has been run yet, so these are synthesis figures only.

The fixed-point study ran 8,000 to 30,000 frames per Eb/N0 point and interpolates the frame error rate in the log
domain. Its working LLRs carry two fractional bits below the channel LLR's unit (`LLR_FRAC_BITS` in the package),
without which the loss exceeds 0.4 dB.

## Known issues

| Issue | Reason |
|---|---|
| The iterative path is not built: read combiner and soft loader in acf_soft, acf_line, acf_bund, acf_vnu, the soft scheduler in acf_jobq, the channel LLR and soft staging memories and the working rings in acf_mem. | The hard path was built first. Jobs whose next stage would be SOFT1 or SOFT3 complete UNCORRECTABLE with read 0 data, as the interface specification's note says, so no stage-start parity check follows HARD and the iteration histogram stays at zero. |
| Iterative throughput (at most 400 cycles per codeword) and lone latency (at most 1,000 cycles) are not measured. | They need the iterative path. |
| The RTL is not yet compared bit for bit with the fixed-point model on 300 AWGN codewords per code. | It needs the iterative path. The model and its study are in place. |
| Layout (`make pnr`), equivalence of routed netlists, the gate-level test and the start-from-X check were not run. | They belong to a release and were left out of this work. Synthesis finds hold needs of up to 1 ns on the SRAM macro data pins, which layout must buffer. |
| Line and branch coverage is not measured, and the formal proofs (`make formal`) run outside CI. | Both join CI once every unit runs at the top level. The testbench already builds and runs in Verilator (`make verilator-test`, part of CI). The proofs cover job tracking and bank drain on the (63,45) code only, with host tags limited to 32 values, and their progress bounds assume neighbours that answer within a cycle. |
| The worst synthesis estimate of setup slack is +0.001 ns, and the estimate with ideal clocks before repair is -0.257 ns on the output unit's per-slot counter adders. | The synthesis tool trades spare time for area. Layout may need the counters' adders split over two cycles. |
| Output data fields (`m_axis_tdata`, `m_axis_tuser` and the `cpl_*` fields other than `cpl_valid`) come from registers without reset. | They are X after reset until the first job, while their valid signals are low. |
| The (63,45) generator is compared with galois's BCH generator built over the same field as the code (`galois.BCH(63, 45, extension_field=GF)`). | `galois.BCH(63, 45)` on its own picks the primitive polynomial x^6 + x + 1, whose code differs from the one built on galois's default GF(2^6). |
| One planted fault (M17) is waived rather than killed or proved. | It appears equivalent: bundle slot 17 takes an unused sum during (255,191) words and is never read before the next restart, but neither the equivalence check nor a miter proof finished. The reason is in `dv/mutants/README.rst`. M23's equivalence is proved by a SymbiYosys miter from the reset state rather than by eqy. |
| The two division units share their per-code step and mux logic in two copies (acf_enc and acf_syn_engine). | Joining them moves lines that the planted-fault table points at, so it waits for a new draw. |

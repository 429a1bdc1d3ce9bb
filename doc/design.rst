===================
Acanthus-FEC design
===================

Acanthus-FEC sits in the read path of a NAND mass-memory controller, one instance per flash channel, and runs on a
single 80 MHz clock. The host sends a command, streams one or three read passes of a codeword, and gets back the
corrected information bits and a completion record. The same block also encodes. This note walks through the units and
the hard-path pipeline for a new colleague. What the ports and registers do is defined in the interface specification,
which this note does not repeat.

Units
=====

.. code-block:: text

                 APB4                                         irq
                  |                                            ^
             +----v-----+  admission, profiles, abort     +----+-----+
   command ->| acf_jobq |<------------------------------->| acf_regs |
             +----+-----+                                 +----+-----+
                  | dispatch, pass events, verdicts            | register views, events
                  v                                            v
   input  +----------+ aligned words +----------+  words +---------+  verdict     +---------+
   stream | acf_soft |-------------->| acf_mlgd |------->| acf_syn |---> jobq      | acf_out |--> output
   ------>| ingress  |--+            +----+-----+        +---------+              |         |    stream
          +----------+  |                 | corrected info                       |         |--> completion
                        |   +---------+   v                                      |         |
                        +-->| acf_enc |-> +------------------------------------+ |         |
                        |   +---------+   | acf_mem: read buffer, hard staging, |<+         |
                        +---------------->| encoder staging (SRAM macros)       | |         |
                          raw passes      +------------------------------------+ +---------+

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - What it does
   * - acf_regs
     - APB4 register file. Eight profile slots, each with a staging profile and two banks of four parity-protected
       words, commit and drain control, live counters per bank, parity injection, abort by tag and the drop count.
   * - acf_jobq
     - Admission and its checks, tag liveness, the 16-entry pending queue, dispatch to four job indices with the
       profile latch and parity check, the stage decision, and the hard-path completion order.
   * - acf_soft
     - The ingress: framing by the first-beat flag, TLAST and the pass length, alignment, routing to the
       decoder or the encoder, and the read buffer writes. The read combiner and the soft loader join it later.
   * - acf_enc
     - Systematic encoder, 32 bits per cycle, writing the raw codeword to its staging bank.
   * - acf_syn
     - Remainder engines: 32 bits per cycle for the hard path, and two 16-bit engines for the iterative path.
   * - acf_mlgd
     - Two-step majority-logic decoder, a three-stage pipeline of one codeword per stage.
   * - acf_mem
     - SRAM wrappers over IHP SG13G2 two-port macros, with registered outputs.
   * - acf_out
     - Output arbiter, completion port, per-slot counters and the interrupt.

Units talk through SystemVerilog interfaces with modports, defined in ``rtl/if``. The iterative path's boundaries
(phase control, ring taps, line messages, super-variable values and LLR groups) are defined there already, so that
the units that join later plug into fixed boundaries.

Geometry without tables
=======================

Every code is built on EG*(2, q) with q = 2^s. Points and lines are both numbered 0 to n - 1, and a single constant per
code, the base line's point set B, gives the whole incidence structure: line u holds the points u + b_k (mod n), a bit
j lies on the q lines j - b_k, and lines u and u' are parallel exactly when u = u' (mod q + 1). The reference model
checks both facts for all three codes before anything depends on them. B and g(X) are the only generated constants in
the RTL (``acf_code_tables_pkg``), and there is no incidence table anywhere. Every access to a neighbour is a fixed
offset, so the decoders use rotating rings with fixed taps instead of addressed reads.

Data path formats
=================

On the wire, a pass is LSB-first, highest degree first. The ingress keeps two forms of every beat. The raw form is the
beat as received with the unused top bits of the last beat cleared, and it is what the read buffer and the staging
banks hold, so the output unit sends stored words unchanged. The aligned form puts (-L mod 32) zero bits in front of a
pass of L bits, so that the pass ends on a word boundary with X^0 in bit 31 of the last word. Division by g(X) and the
majority-logic fill consume aligned words, since leading zeros do not change a remainder and shortened positions then
cost nothing.

Hard path
=========

A (1023,813) pass is 32 beats. The ingress forwards each aligned word to acf_mlgd as it arrives and writes the raw beat
to the read buffer region of the job. acf_mlgd runs three stages on three codewords at once.

Fill
  The ring is cleared when a job's first word arrives, and the aligned words shift in so that X^0 lands at the home
  position. Positions that a shortened pass does not reach stay zero. Clearing matters: after an unshortened job full
  of ones, a maximally shortened job would otherwise inherit 800 stale ones.
Step 1
  The ring rotates 32 positions a cycle. Each of 32 lanes XORs q fixed taps to form a line sum S(u), and the q + 1
  bundle counts W accumulate. The J1 check sums on line u are S(u) xor S(u') over the other lines of its bundle, so
  their count of ones is W when S(u) = 0 and q - 1 - W otherwise, and the line's estimated error sum E(u) is 1 when that
  count exceeds J1 / 2.
Step 2
  32 bits a cycle, in descending degree. Bit j reads E at its q lines j - b_k through fixed taps, and flips when more
  than q / 2 of them are set. Shortened positions are pinned to zero. A register follows the count. The corrected words
  stream to acf_syn, and the information words are realigned to raw form and written to hard staging.

acf_syn divides the corrected word by g(X) and returns a verdict with the flip count. acf_jobq then decides the
status, and acf_out streams either the hard staging region (OK) or read 0 from the read buffer (UNCORRECTABLE).

Iterative path
==============

The iterative decoder runs the min-sum two-step algorithm of the paper's Table II on 16 lanes, with two codewords in
flight. Its units (the read combiner and soft loader in acf_soft, acf_line, acf_bund, acf_vnu and the soft scheduler
in acf_jobq) are not in the RTL yet and are listed among the README's known issues. The boundaries they plug into are
already defined in ``rtl/if``, and the fixed-point widths are in the package.

Rings and contexts
  Working state lives in flop rings in acf_mem, one position per point or line. While a phase runs a ring rotates 16
  positions a cycle, so the 16 lanes always see 16 consecutive lines (or bits) at its head, and every operand sits at
  a fixed offset from the head: t + b_k for the points of a line and t - b_k for the lines of a bit. Taps are fixed
  wires through a code mux and a context mux, and no read port searches or addresses a ring. Each of the two contexts
  owns a working LLR ring (7 bits a position), a line message ring (sign product, tau times min1, tau times min2 and
  the min index) and its own channel ring (5 bits a position). Bundle totals per context sit in acf_bund.
Phases
  A phase is ceil(n / 16) steps plus the pipeline drain. Groups are visited in descending index order, the partial
  group first with its spare lanes masked, so hard decisions reach the 16-bit remainder engine highest degree first
  and soft staging is written in transfer order. In the line phase acf_line forms, for 16 lines a cycle, the sign
  product, the two smallest magnitudes and the index of the smallest over the q points, scaled by tau. In the bit
  phase acf_bund forms each super-variable value as the bundle total minus the line's own message, saturated, and
  acf_vnu adds the q contributions and the channel LLR, applies lambda, saturates, forces shortened positions to full
  confidence and sends the hard decisions to the remainder unit and to soft staging.
Two codewords in flight
  The line unit and the bit unit work on different contexts and swap at every phase boundary, so context A's line
  phase runs beside context B's bit phase and then the other way round. The syndrome of a bit phase is known a few
  cycles after it ends, so the next line phase starts speculatively and is dropped when the word is done. A lone job
  alternates the two units with the other idle.
Loading
  A soft job waits for a context whose channel ring is free. The loader maps one or three reads from the read buffer
  to 5-bit channel LLRs through the profile's map, writes them to the channel SRAM and the context's channel ring 16
  a cycle, writes their hard decisions to the job's soft staging region, and checks them in the loader's 16-bit
  remainder engine. A zero syndrome ends the job at iteration 0 with the staged data. A channel ring is free again
  when its job's first line phase ends, so the next job loads while the current one iterates.
Fixed point
  Channel LLRs are 5 bits, clip(round(8y), 15) on the BI-AWGN channel. The working LLR is 7 bits with two fractional
  bits below the channel LLR's unit (``LLR_FRAC_BITS``), because without them the loss against floating point is over
  0.4 dB. Products by tau and lambda are taken on magnitudes as (m f + 4) >> 3 with the sign restored. The model's
  study (``make fixed-point-study``) measures a loss of 0.029 dB on (255,191) and 0.058 dB on (1023,813) at a frame
  error rate of 1e-2 with 5 iterations.

.. list-table::
   :header-rows: 1

   * - Memory of the iterative path
     - Writer
     - Reader
   * - Channel LLRs, 80-bit words over two macros
     - Soft loader, 16 LLRs a cycle
     - acf_vnu, 16 LLRs a cycle
   * - Soft staging
     - Soft loader and acf_vnu, alternating 32-bit writes on one port
     - acf_out
   * - Read buffer banks 1 and 2
     - Ingress
     - Soft loader


Memories
========

Each SRAM is a 256 x 32 two-port macro with port A writing and port B reading, behind ``acf_sram_2p``, which registers
the macro output so that the 5.2 ns clock-to-data time at the slow corner stays inside its own cycle. Each in-flight
job owns one 32-word region of every memory from dispatch to its completion handshake, so no job ever waits for space
that a younger job holds, and in-order completion cannot deadlock against staging.

.. list-table::
   :header-rows: 1

   * - Memory
     - Writer
     - Reader
   * - Read buffer, one bank per pass index
     - Ingress, 32 bits a cycle
     - acf_out (read 0 for UNCORRECTABLE); the soft loader later
   * - Hard staging
     - acf_mlgd step 2
     - acf_out
   * - Encoder staging
     - acf_enc
     - acf_out

Profiles and drain
==================

Software writes a slot's staging profile and commits it. The commit copies the staging profile into the bank that is
not taking admissions, provided no job bound to that bank is still live, and flips the admission bank in the same
cycle. Otherwise the commit waits, commands naming the slot are held at the command port, and the copy and flip happen
as soon as the last job of that bank completes. A job reads its bound bank at dispatch and checks its parity, and the
bank cannot change while the job is live, so every job decodes under the bank it was admitted with.

Budgets
=======

.. list-table::
   :header-rows: 1

   * - Target
     - How the design meets it
   * - At least 28 code bits per cycle over 200 back-to-back (1023,813) hard jobs
     - Stages of about 32 cycles each. With four jobs in flight a job may hold its index for 146 cycles, and the
       path needs about 140 (fill 33, step 1 34, step 2 35, verdict 3, output 26 beats, completion 2). Dispatch reads
       the next profile before an index frees.
   * - At most 400 cycles per (1023,813) codeword with two interleaved, Kmax 5
     - 64 steps and at most 8 of drain make a phase of 72 cycles. The two contexts overlap, so five iterations cost
       five phase times, about 360 cycles, and loading is hidden behind the per-context channel rings.
   * - At most 1,000 cycles from the last input beat of a lone codeword to completion
     - One soft stage takes about 64 cycles of loading, ten phases of 72 cycles, 26 output beats and the completion,
       about 815 cycles. HARD then SOFT1 adds the HARD verdict, about 890 in all. No job runs two soft stages.
   * - 80 MHz at the slow corner
     - SRAM outputs registered, the step-2 count registered, tap wires and division networks kept to one XOR tree per
       cycle.

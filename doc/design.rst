===================
Acanthus-FEC design
===================

Acanthus-FEC sits in the read path of a NAND mass-memory controller, one instance per flash channel, and runs on a
single 80 MHz clock. The host sends a command, streams one or three read passes of a codeword, and gets back the
corrected information bits and a completion record. The same block also encodes. This note walks through the units and
the two decoding paths for a new colleague. What the ports and registers do is defined in the interface specification,
which this note does not repeat.

Units
=====

.. code-block:: text

                                                              APB4
                                                               |
             +----------+  admission, profiles, abort     +----v-----+
   command ->| acf_jobq |<------------------------------->| acf_regs |
             | soft     |                                 +----+-----+
             | scheduler|-- line, bit phases ----+             | register views, events
             +----+-----+                        |             v
                  | dispatch, pass events,       |        +---------+
                  | verdicts, load requests      |        | acf_out |--> output stream
                  v                              v        |         |--> completion, irq, offsets
   input  +----------+ aligned words +----------+  words +---------+  verdicts
   stream | acf_soft |------------+->| acf_mlgd |------->| acf_syn |---> jobq
   ------>| ingress, |            |  +----------+        +---------+
          | loader   |            |  +----------+             ^ hard decisions
          |          |            +->| acf_enc  |---> jobq    |
          +----------+               +----------+             |
            |     |                                           |
            |     +-- channel LLRs --+                        |
            |                        v                        |
            |         +-----------------------------------------+     +----------+
            |         | acf_mem: rings of three contexts, ring  |<--->| acf_line |
            +-------->| controller, read buffer, channel LLRs,  |     +----------+
         raw passes   | hard, encoder and soft staging (SRAM)   |<--->| acf_bund |
                      +-----------------------------------------+     | acf_vnu  |
                                                                      +----------+

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - What it does
   * - acf_regs
     - APB4 register file. Eight profile slots, each with a staging profile and two banks of four parity-protected
       words, commit and drain control, live counters per bank, parity injection, abort by tag, the drop count,
       ``RESTART_LIMIT`` and the state parity injection.
   * - acf_jobq
     - Admission and its checks, tag liveness, the 16-entry pending queue, dispatch to four job indices with the
       profile latch and parity check, the stage decision, the hard-path completion order, and the soft scheduler:
       stage start, load requests, context binding and release, the launchers of the two units, verdicts,
       attempts and restarts after a state parity error, and the soft-path completion order.
   * - acf_soft
     - The ingress (framing by the first-beat flag, TLAST and the pass length, alignment, routing to the decoder
       or the encoder, and the read buffer writes) and the soft loader, which maps one or three reads to channel
       LLRs.
   * - acf_enc
     - Systematic encoder, 32 bits per cycle, writing the raw codeword to encoder staging and reporting the end of
       each job to acf_jobq.
   * - acf_syn
     - Remainder engines: 32 bits per cycle for the hard path, and two 16-bit engines for the iterative path, one
       for the loader and one for acf_vnu.
   * - acf_mlgd
     - Two-step majority-logic decoder, a three-stage pipeline of one codeword per stage.
   * - acf_line
     - 16 line updates a cycle: sign product, the two smallest magnitudes and the index of the smallest, scaled by
       tau.
   * - acf_bund
     - Bundle totals per context, and the super-variable values of the bit phase.
   * - acf_vnu
     - 16 bit updates a cycle, lambda, saturation and shortened positions, with the hard decisions to acf_syn and
       soft staging.
   * - acf_mem
     - SRAM wrappers over IHP SG13G2 two-port macros with registered outputs, the flop rings of the three contexts
       and the shared channel ring with their fixed taps, the ring controller with one issuer per unit, and the two
       packers that turn the
       loader's and acf_vnu's hard decisions into soft staging words.
   * - acf_out
     - Output arbiter, completion port, per-slot counters (state parity errors and up errors included),
       ``STATE_ERROR_LAST``, the interrupt and the read-threshold tracker.

Units talk through SystemVerilog interfaces with modports, defined in ``rtl/if``.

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
memories hold, so the output unit sends stored words as they are. It only clears the bits past the job's data in the
last beat, because read 0 of an UNCORRECTABLE job holds parity bits there. The aligned form puts (-L mod 32) zero bits
in front of a pass of L bits, so that the pass ends on a word boundary with X^0 in bit 31 of the last word. Division by
g(X) and the majority-logic fill consume aligned words, since leading zeros do not change a remainder and shortened
positions then cost nothing.

Input framing
=============

The ingress in acf_soft keeps the dispatched jobs whose passes are not all closed in a four-entry queue, in dispatch
order. The next pass of the head job is the expected pass. Job tracking also shows the ingress every bound job still
in its pending queue, one entry per queue slot, driven straight from the slot's flops (the waiting list of
``acf_dispatch_if``).

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Signal
     - Width
     - Meaning
   * - ``waiting_valid``
     - 16
     - The slot holds a job that is not INVALID
   * - ``waiting_tag``
     - 16 x 8
     - Tag of that job
   * - ``waiting_last_pass``
     - 16 x 2
     - Index of its last pass, 2 for a three-read DECODE and 0 otherwise

A job enters the list in the cycle after its command handshake and leaves it at the edge that ends its dispatch
handshake, the same edge at which it enters the ingress queue. The queue and the list together therefore hold every
job that still expects passes, each once and with no gap. Their tags are unique, because a job owns its tag until its
completion and completes only after its last pass has closed. Since dispatch keeps admission order, every job in the
queue is ahead of every job in the list.

A first beat, with no pass open, is compared with all of them at once. It is data when it names the expected pass. It
names a pass ahead when it names a later pass of the head job, any pass of a queue entry behind the head, or any pass
of a waiting job, up to that job's last pass. Anything else, and every beat without the first-beat flag, is stray and
is taken and dropped in the cycle it is presented, whether or not a job waits. ``s_axis_tready`` is high for a stray
beat, and for data while the hard or encoder stream has room.

A beat that names a pass ahead is held. While the queue is not empty, the head's expected pass closes as missing
(a pass of the hard or encoder stream after it has been filled with zero words), one pass after another, and each job
leaves the queue after its last pass. Jobs that are dispatched meanwhile join the queue and are closed in the same way
when they reach the head, until the named pass is expected. With the queue empty and the beat naming a waiting job,
nothing is closed and the beat waits for that job's dispatch. For example, with A (one read), B (three reads) and C
(one read) in the queue, the first beat of C's pass closes A's pass and B's three passes, and then opens C's pass. When
the four jobs in flight all lost their passes and the beat names the fifth, which is still pending, the four close, they
complete as FRAMING_ERROR, their job indices free, and the fifth is dispatched and takes the beat.

A first beat while a pass is open closes that pass short and is then judged again as above. Every beat waits while a
pass is filled with zero words (one word a cycle while the stream takes them, up to 31 words), whether the fill
follows an early TLAST, a first beat in an open pass or a close ahead, so a stray beat presented then is taken when
the fill has ended. In the first cycle after reset the queue and the list are empty, so every beat is stray.

The path from ``s_axis_tuser`` to ``s_axis_tready`` runs through 20 tag compares (the head, three queue entries and
16 waiting jobs), each with its pass bound, and one OR tree. The same classification also drives the close, the queue
pop and the queue writes, where the pop is picked last.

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

The iterative decoder runs the two-step algorithm, in min-sum or table mode, on 16 lanes with up to three codewords in flight, one
per context. The soft loader in acf_soft fills the shared channel ring, the soft scheduler in acf_jobq binds jobs
to contexts and starts their phases, and each iteration is a line phase (acf_line, with acf_bund accumulating)
followed by a bit phase (acf_bund and acf_vnu) over working state that acf_mem keeps in flop rings. The
arithmetic is the one the interface specification defines, with the widths of the package.

Groups and steps
  A phase visits the n positions (or lines) in S = (n + 1) / 16 groups of 16, which is 4, 16 and 64 for the
  three codes. Step i covers positions g_i to g_i + 15 with g_i = n - 15 - 16 i, so the first step is the
  partial group n - 15 to n - 1 with lane 15 masked, and the last step is 0 to 15. Lane l of a group is
  position g_i + l. Within a phase the groups come in descending order, so the hard decisions leave highest
  degree first, which is what the remainder engine and the transfer order need.
Rings
  A ring has one slot per position, slots 0 to n - 1 of a 1023-slot array. While it serves step i, logical
  position x sits in slot (x - g_i) mod n, so the group being served is always in slots 0 to 15 (the head).
  Moving to the next step moves every entry up by 16 slots, and the move after step S - 1 moves them by 15,
  so after S moves (15 + 16 (S - 1) = n) the ring is home again. The wrap point depends on the code, so the
  slots next to it have a code mux.
Who moves a ring
  A ring moves once for every group it serves and for nothing else. A ring that is read moves with the groups
  that the ring controller issues, and takes its wrap point from the code of the issuing phase. A ring that is
  written moves with the groups that come back from the unit that writes it, takes the returning group's own
  code, and the returning group is written into the head in the cycle it moves. A result that leaves a pipeline
  several cycles after its taps were read therefore lands at the head of a ring that has moved exactly as many
  times as groups have come back, whatever the latency, and each ring is home at the end of every phase. This
  only works because no ring is read and written in the same phase. The channel ring moves with the loader's
  groups when it is written and with the line groups marked ``from_channel`` when it is read.

.. list-table::
   :header-rows: 1

   * - Ring
     - Entry
     - Written by
     - Read by
   * - Channel ring, one for all contexts
     - 5-bit channel LLR
     - Soft loader, 16 a cycle
     - First line phase of the job, taps at l + b_k, widened to the working LLR format
   * - Working LLR ring, per context
     - 7-bit working LLR
     - acf_vnu in every bit phase
     - Every later line phase, taps at l + b_k
   * - Line message ring, per context
     - ``line_msg_t``: own sign, sign product, tau M1, tau M2, index of the minimum (19 bits)
     - acf_line in every line phase
     - The bit phase, taps at l - b_k
   * - Bundle ring (in acf_bund), per context
     - q + 1 bundle totals of 12 bits
     - Accumulated from the line messages in the line phase
     - The bit phase, taps at (l - b_k) mod (q + 1)

Taps
  Lane l of a line group reads its q points at slots (l + b_k) mod n, and lane l of a bit group reads its q
  lines at slots (l - b_k) mod n. These are fixed wires per code, selected by a code mux and then a source
  mux: the line taps choose among the three working LLR rings and the channel ring (the channel ring when the
  group has ``from_channel``), and the message taps among the three contexts. Taps k >= q of the smaller codes
  carry zero and are masked by the units. Since b_0 = 0, tap 0 of a bit is the line with the bit's own index,
  and acf_line stores the sign of point u's working LLR in line u's message (``own_sign``). The bit phase then
  needs no working LLR read at all, which is what lets the working LLR ring be written in the bit phase while
  nothing reads it.
Bundle ring
  Since n is a multiple of q + 1, slot p of the bundle ring holds bundle (p - 15 - 16 i) mod (q + 1) at step
  i, and it moves by 16 (15 after the last step) modulo q + 1 exactly like the position rings. Lane l of a
  returning line group adds its value into slot l mod (q + 1) (for (63,45) two lanes can meet in one slot),
  and lane l of a bit group reads its q totals at slots (l - b_k) mod (q + 1). The totals of 31 lines never
  exceed 31 x 63 = 1953, so the saturation of the specification never acts.
Phases in the ring controller
  Each unit has its own phase interface (``line_phase`` and ``bit_phase``) and its own issuer in the ring
  controller. An issuer takes a start pulse and issues the S groups of the phase in S consecutive cycles, the
  first in the cycle after the start and straight from a register, because the issue moves every slot of a ring
  (up to 19,000 flops). It raises ``issuing`` while groups go out, ``issue_next_last`` with the next-to-last one
  and ``issue_last`` with the last one, all three from registers, and it takes the next start while ``issuing``
  is low or in the ``issue_last`` cycle, so a start pulse in that cycle puts the next phase's first group right
  behind the last one. The controller counts the outstanding groups of each context, issued and not yet back
  (line groups come back as line messages, bit groups as new LLRs). A phase is done when its issue has ended and
  its context's count is zero, and ``done`` with ``done_context`` pulses one cycle after the last group is back.
  A unit therefore has one phase issuing and may have others draining, each on a context of its own. A (1023,813)
  or (255,191) phase issues for longer than the previous one drains, so there are at most two, but four (63,45)
  groups go out in less time than a drain takes, and a unit can then have a phase in flight on every context. The
  bit issuer also reads the channel LLR memory at {``group.job``, step}, and the word reaches acf_vnu in the
  cycle its super values do, because acf_bund's latency (``BUND_LATENCY``) equals the memory's.
Groups carry their phase
  Phases of different contexts, jobs and codes follow each other through one pipeline with no gap, so every
  group carries the fields of its phase: context, job, attempt, code, ``from_channel``, shortening, ``tau8`` and
  ``lambda8``. acf_line, acf_bund and acf_vnu take them from each group and have no phase port. acf_bund keeps
  the totals of three contexts, accumulates a line group into its own context's totals, and applies its
  read-after-write bypass between consecutive groups only when their contexts match. acf_vnu restarts its
  hard-decision words and its difference count at each first group, the iterative remainder engine of acf_syn
  takes a bit phase's first group in the cycle after the previous phase's last one, and the soft staging
  packer takes each group's job from the group, so back-to-back bit phases of different jobs keep apart.
Launchers
  acf_jobq has one launcher per unit. A launcher decides from registered state only, and its start pulse is a
  register, so a start lands one cycle after the decision. To get a start into the ``issue_last`` cycle, the
  launcher decides in the ``issue_next_last`` cycle, and if no context is ready then, again in the ``issue_last``
  cycle and in every cycle in which its unit issues nothing and no start was just sent. A context that is ready
  at the next-to-last group thus issues its first group right behind the last one, and one that gets ready only
  at the last group leaves one idle cycle between the two phases. A context is line-ready when its last bit phase
  is done and its job goes on (below Kmax, not aborted, attempt not corrupt), speculatively while that bit
  phase's verdict is pending, or when it is free and a job with a nonzero load verdict waits in the channel ring
  and fewer than ``CONTEXTS`` contexts are bound. It is bit-ready when its line phase is done and is not a
  speculative phase whose verdict is still pending. A phase counts as done already in the cycle of its ``done``
  pulse, which comes from a register of the ring controller, so the context table takes the pulse into that
  cycle's readiness and the next phase of the context can start in the cycle after the done. The table's own
  registers (busy, the binding count, the release) see the done a cycle later. The launcher takes a
  non-speculative candidate before a speculative one and then the oldest job in soft order, which is the job's
  position in the soft order queue (a restarting job keeps its place). A context's next phase waits until its
  previous one is done, so no two phases ever touch one context and the two units never work on one context at
  once. While work exists, each unit spends S cycles per phase, 64 for (1023,813), and it is never idle for more
  than two cycles while a context is ready for it.
Binding
  A job waiting in the channel ring binds a context when the line launcher picks its first line phase. It takes
  the lowest-numbered free context, and only while fewer than ``CONTEXTS`` contexts are bound. The context stays
  bound until its release, and the channel ring is free again once that first line phase is done.
Iterations and verdicts
  The scheduler counts an iteration and expects its verdict from the bit phase's start. A line phase that starts
  before the verdict of the bit phase before it is speculative, and a bit phase never follows it until that
  verdict is in. A zero verdict completes the job, and its speculative line phase (if one started) runs out
  unused. After the bit phase of iteration Kmax the job gets no line phase. acf_jobq registers the soft verdict
  and the load verdict before the scheduler's state update, which takes them off what was the tightest path of
  the block. The completion itself waits for the job's last verdict, so a job index and its staging region are
  never handed on while a phase still writes them.
Release
  A context is released when its job goes no further and none of its phases is in flight, which the scheduler
  sees as the context's count of outstanding groups at zero and no phase of it issuing. That is at the done of
  the bit phase of iteration Kmax, at the done of a speculative line phase that a zero verdict left running, and
  at once when a zero verdict, an abort or a parity error finds the job parked between phases. The two-context
  design released an aborted or corrupt job at its next phase boundary. With independent launchers a parked job
  that will get no further phase never reaches one, and the restart and the soft order behind it would hang.
Steady state
  Take three (1023,813) jobs A, B and C that all iterate. The line unit runs A's line phase while the bit unit
  runs B's, and C waits with its bit phase done. When the line unit issues A's last group it goes on to C, and
  the bit unit goes on to A once A's line phase is done, a few cycles later. B then waits, and the next round is
  B line with C bit while A waits. The bit unit trails the line unit by the line unit's drain, so each context's
  line phase is done by the time the bit unit comes to it. Each launcher finds its next context ready at the
  next-to-last group, so both units issue a group in every cycle. Each job gets one iteration every three phase
  times, and the block finishes a codeword every five, about 320 cycles. A lone job alternates the two units with
  the other idle.
Loading
  The scheduler hands the loader the next soft job (a restart first, then soft order) once the job's last pass
  has closed, its bank has passed the stage-start parity check, and the channel ring is free. The loader reads
  one or three passes from the read buffer in wire order, turns them into groups of 16 channel LLRs (+15 at
  shortened positions) and writes them into the channel ring and the channel LLR memory, S + 6 cycles from
  request to last group (70 for (1023,813)). It treats a pass as if s + 1 shortened positions came before wire
  bit 0, so every 32-bit word of that stream is a funnel shift of two read buffer words by an amount fixed per
  job, and gives two groups. It sends their hard decisions, with the count of positions that differ from read 0,
  to the load engine of acf_syn, and to soft staging. A zero syndrome ends the job after 0 iterations with the
  staged data. Otherwise the job waits in the channel ring until its first line phase binds a context. The
  channel ring is free again when that line phase is done, or when the job ends or is aborted before it, and a
  job already waiting there keeps its place ahead of a restart. An aborted load still runs all its groups, so
  the ring comes home. The channel ring turns round in about 150 cycles (load and first line phase), well
  inside the 320 cycles from one context freeing up to the next in back-to-back traffic, so a job is always
  loaded ahead.
Hard decisions
  acf_vnu sends each group's decisions to the iterative remainder engine with lane 15 in bit 0 (highest degree
  first, the masked lane as a leading zero), and puts the count of positions that differ from read 0 on the
  phase's last word, where the verdict picks it up as the corrected count. In transfer order, lane l of step i
  is wire bit 16 i + 14 - l - s, so a packer with a fixed shift per job turns the groups into 32-bit staging
  words. acf_mem has one for the loader's groups and one for acf_vnu's, and the two share the staging write port
  on alternate cycles, each taking the other's cycle when that one has no word. When (s + 1) mod 32 exceeds 16 the
  packer leaves out the tail word, which then holds at most 15 parity bits that acf_out never reads.

.. list-table::
   :header-rows: 1

   * - Memory of the iterative path
     - Writer
     - Reader
   * - Channel LLRs, 96-bit words (16 LLRs and 16 read 0 bits) over three macros, 64 words per job
     - Soft loader, one word a cycle
     - Ring controller for acf_vnu, one word a cycle
   * - Soft staging, 32 words per job
     - Soft loader and acf_vnu, alternating 32-bit writes on one port
     - acf_out
   * - Read buffer banks 0 to 2
     - Ingress
     - Soft loader; bank 0 is shared with acf_out's read 0 reads

Fixed point
  Channel LLRs are 5 bits, clip(round(8y), 15) on the BI-AWGN channel. The working LLR is 7 bits with two
  fractional bits below the channel LLR's unit (``LLR_FRAC_BITS``), because without them the loss against
  floating point is over 0.4 dB. Products by tau and lambda are taken on magnitudes as (m f + 4) >> 3 with
  the sign restored. The model's study (``make fixed-point-study``) measures a loss of 0.030 dB on (255,191)
  and 0.058 dB on (1023,813) at a frame error rate of 1e-2 with 5 iterations. For table mode the study takes
  the channel LLR in nats, rounded and clipped to 15, with lambda 5/8 on (255,191) and 6/8 on (1023,813), and
  measures 0.033 dB and 0.054 dB against the floating-point Table I with the same lambda, which itself is 0.06 and
  0.13 dB ahead of floating-point min-sum at these points.

Table mode
----------

A profile can select the reference paper's Table I instead of min-sum (``ALGORITHM``, bit 31 of its configuration
word). Both algorithms run on the same rings, launchers and pipelines with the same latencies, so nothing outside
the three datapath units knows which one a phase uses. The bit is latched at dispatch with tau and lambda, goes
out with every phase start and travels in every group (``group_t.algorithm``), and each pipeline stage takes it
from its own group. Phases of the two algorithms therefore follow each other with no gap, and a commit that
changes the field behaves like a commit of any other field.

Tables
  phi comes from two constant tables of 64 entries, generated from the model by ``dv/model/gen_phi_tables.py``
  into ``rtl/pkg/acf_phi_tables_pkg.sv``. F maps a working LLR magnitude to a 6-bit phi value with 4 fractional
  bits, and G maps such a value back. Each lookup is a case table that synthesis turns into a few levels of logic,
  one copy per use, 528 in acf_line and about 1,040 in acf_vnu, with no memory and no shared port. The generator
  checks the two properties that the interface specification states, that F is 0 from 60 up and that G(63) is 0,
  because the bit-exact tests share the tables and cannot see a wrong entry.
Line unit
  F is looked up on every tap after the tap register. The quad stage, which holds the two minima and the index of
  each quad of four taps in min-sum, holds the quad's sum of F (8 bits) and tap 0's F in the same 14 bits, and the
  line stage adds the code's quads into S (11 bits, exact) where min-sum picks its subtree. The message stage looks
  up G(min(S, 63)) for the line value and writes the table-mode message: the line value's magnitude in min1, S in
  min2 and the index, and F of tap 0 in the new ``own_phi`` field beside ``own_sign``, with the parity bit formed
  after G. The latency stays 4 cycles, and the only new flops are the 96 own_phi bits of the message register,
  while the unit grows from about 46,700 to 74,200 cells in synthesis.
Messages and bundles
  The line message ring is 6 bits wider for ``own_phi`` (25 bits and parity a slot), which took acf_mem from
  8.9 to 10.5 mm2 in synthesis. The bit phase needs
  F(``|w_j|``) of its own bit exactly as the line phase added it into each S, and the released bit update reads
  no working LLR, since it takes the bit's sign from its own line's message. F of the own LLR travels the same way,
  which costs about 18,400 flops over three contexts but no read port on the working LLR rings. acf_bund keeps the
  two index bits that min-sum folds into at_minimum in its tap register and forms at_minimum after it, so that a
  table-mode bit group can hand S on to acf_vnu in the min1 and min2 fields of ``svar_t``. Each tap's own_sign and
  own_phi are folded into its stored parity bit on the way in, and tap 0's own_phi is kept per lane for the bit
  update, 2,240 flops more. The bundle totals and the super values are formed from min1 in both algorithms.
Bit update
  The term stage forms S - own_phi from the low seven bits of S, a 9-bit signed value held in the register field
  that holds min-sum's ``|sigma|``, and min(``|sigma|``, 63) in the field of min-sum's bound. An S of 128 or more,
  and a line at k >= q, which acf_bund leaves at zero, get 127 instead, because t is then above 63 and G(63) = 0.
  Without that, the all-zero inputs of the lines past q would add G(63 - own_phi) to U in the smaller codes. The
  product stage adds F of the capped magnitude, clamps t to 0 to 63 and looks up G beside the tau multiplier, and
  the algorithm only enters the last select of the term. We first had F and the three-operand sum in the term
  stage, as planned, but the unit's inputs arrive a quarter period late and that path missed 80 MHz by 3.3 ns
  before repair in synthesis of the unit alone. Terms are registered as sign and magnitude and the partial sums
  apply the sign, which also took the negation off min-sum's path from ``tau8_q`` to ``terms_q``. The partial
  sums, the channel term, lambda and the output stages are shared, and the latency stays 6 cycles. The only new
  flops are one copy of the algorithm bit per lane, and the unit grows from about 163,500 to 245,500 cells in
  synthesis, almost all of them the 512 copies of F and of G.
Checks
  The checkers hold the algorithm bit constant over a phase's groups, equal to the job's latched field at every
  phase start and equal to the phase's field in every issued group. The top-level checker holds S >= own_phi for
  every valid lane of a table-mode bit group, except in attempts for which state parity has reported an error,
  since an upset within a line phase can break it.

State parity
============

The rings and bundle totals of the three contexts and the channel ring hold about 86,000 flops of working state for
hundreds of cycles, and the block flies where single-event upsets happen. We keep one even parity bit with every
ring slot and every bundle total, check it wherever a value is read to compute something, and decode the job again
from its reads when a check fails. The interface specification defines what is seen at the ports and registers. This
section describes where the parity lives and how the scheduler handles an error.

Generation and checks
  A parity bit is made at the output register of the unit that produces the word, so the wires into a ring are
  covered as well as its flops: the soft loader for the channel ring, acf_vnu for the working LLRs, acf_line for
  the line messages and the accumulator in acf_bund for the totals. acf_mem stores the bit with its slot, moves it
  with the ring and hands it out with every tap. The checks sit on the consumer's side after its tap register, beside
  the datapath: acf_line checks its q channel or LLR taps per lane, and acf_bund checks the message taps and the
  totals of each bit group, and the totals that its accumulator reads before adding a line group. The bit update
  reads no old working LLR (the line message carries the sign it needs), so no read feeds a write unchecked.

.. list-table::
   :header-rows: 1

   * - Store
     - Parity made by
     - Checked by
     - Reports on
   * - Channel ring, shared
     - Soft loader
     - acf_line, first line phase
     - ``line_parity``
   * - Working LLR ring
     - acf_vnu
     - acf_line, later line phases
     - ``line_parity``
   * - Line message ring
     - acf_line
     - acf_bund, bit phase
     - ``bit_parity``
   * - Bundle totals
     - acf_bund accumulator
     - acf_bund, line phase (accumulator) and bit phase
     - ``acc_parity``, ``bit_parity``

Attempts
  Every phase, load request, group, flag and verdict carries the job index and a two-bit attempt number. The
  scheduler keeps the current attempt of every job index and drops whatever arrives for another one, so a late flag
  or verdict of an abandoned attempt can never act on its successor.

Flag latency
  acf_line ORs the checks of a lane into a registered lane flag and the 16 lane flags into its report register, so
  a group is reported three cycles after its taps, a cycle before its messages leave. acf_bund's accumulator check
  reports two cycles after the line group returns, at most one cycle after the phase's done, and its bit-side check
  three cycles after the taps, long before the bit phase's verdict, which still has acf_vnu and the remainder engine
  ahead of it. Job tracking counts on every line-phase report by ``PARITY_DRAIN`` (four) cycles after done, and on
  every bit-phase report by the verdict of its phase, so a phase's verdict and its parity result are decided
  together. An OK completion does not wait for the last line phase's reports to drain. It relies on those reports
  arriving before the verdict of the bit phase that follows, which starts one cycle after done at the earliest and
  needs its groups, acf_bund's two cycles, acf_vnu's six and the remainder engine before its verdict. The formal
  harness gives its neighbours free timing and finds the case where that order is broken (see the formal notes).
  The bound checkers of acf_line and acf_bund work out the expected reports from the units' inputs and hold them to
  these latencies.

Ring parity in acf_mem
  Each of the seven rings (two per context and the channel ring) has 1,023 parity flops, which go through the same
  head merge and move muxes as their words, and the taps read the word and its parity through the tap muxes, one bit
  wider. Nothing is computed on the tap path. acf_bund keeps one parity flop per bundle slot and moves it with its
  total. To save about 2,500 flops, acf_bund folds the message fields that its tap register does not keep
  (``own_sign`` and ``min_index``) into each tap's parity bit on the way in.

Injection
  An injection at once goes through one 10-bit slot decoder, shared by every ring and gated per ring by the store
  and, except for the channel ring, the context. The decoded bit is XORed into both arms of the parity flop's move
  mux, so a slot that moves in the pulse cycle flips the word moving in. An injection on the next write waits per
  ring (and per context for the bundle totals) as a valid bit and a position. Every group base is n - 15 - 16 i, a
  multiple of 16, so a returning group writes the position when the top six bits of its base match, and the lane is
  the low four bits. The bundle totals find the slot of bundle b with an offset counter that starts at
  15 mod (q + 1) and steps by 16 mod (q + 1) per group, with one conditional subtract. A write in the pulse cycle
  itself does not take the injection.

Restarts in the scheduler
  The attempt number of a job index advances at every dispatch into the index and at every restart, and only reset
  clears it, so a late flag of the job that used the index before can never match its successor. The three report
  streams are registered on arrival and matched against the attempt of their job in the next cycle, the lowest store
  winning. The attempt and tail compares are made on arrival against the values that those registers take next and are
  registered beside the reports, as is the job that a bit phase verdict names, because the matched flags and verdicts
  feed the launchers' pick and the compares after the registers took that path past the clock in synthesis of the
  whole block. A matching flag makes the attempt corrupt, which from then on is handled like an abort: no phase starts
  for it, its context is released as soon as none of its phases is in flight, and its verdicts only clear the wait for
  them.
  Once it has left, its last verdict is in and ``PARITY_DRAIN`` cycles have passed since its last line phase ended,
  the job either completes as STATE_ERROR (restarts at least the limit latched at dispatch) or goes to the restart
  station. The station reads the bound bank again through the stage-start port, completes the job as
  PROFILE_ERROR when its parity fails, and otherwise offers the job to the loader ahead of the load station, so the
  restart goes before every soft job not loaded yet, though a job already waiting in the channel ring keeps its
  place. The station claims the channel ring from its pick to its load, and no soft-order job is offered to the
  loader meanwhile, because the bank read takes two cycles in which the ring could otherwise go to a younger job. The
  pick itself waits until no soft-order offer is out, since an offer cannot be taken back. The soft order's head does
  not move while the job restarts, so younger jobs that finish keep their results in staging.

  A line phase that starts while the verdict of its job's previous bit phase is still due is speculative, and its
  flags are held. A nonzero verdict turns a held error into a corrupt attempt, and a zero verdict completes the job
  as OK and only counts the error. Flags that a speculative phase finds after its job has completed go to a tail
  record of the context, which keeps the job's tag, slot and attempt until ``PARITY_DRAIN`` cycles after the phase
  ends, so those errors are counted too. The tail is written in the cycle in which the zero verdict is taken. When
  the line launcher picks the speculative phase in that same cycle, we write the tail a cycle later from a register
  of the pick, to keep the launcher's choice off the tail record's inputs, which would otherwise end the longest
  path of the unit. Such a phase starts a cycle after its pick and its first flag comes several cycles later, so
  none of its flags finds the tail missing. Every counted error waits in a pending bit of its job (or tail) until it
  leaves as a state error event to acf_out, one per cycle, and a job's completion waits for its own pending event,
  so the counter already holds the error when the completion is presented. An aborted job's completion also waits until
  ``PARITY_DRAIN`` cycles after its last line phase is done, as a corrupt attempt's does, because its context is
  released the cycle after that done and a late accumulator report would otherwise come after the record.

Cost
  Without errors nothing changes in throughput or latency, cycle for cycle. A restart costs its job a stage start,
  a load and all its phases again. The figures are in the README.

Read-threshold tracking
=======================

Every OK decode tells us on which side of read 0's threshold its errors fell. The tracker in acf_out turns those
counts into one offset per slot, which the flash sequencer applies to its next reads of that slot, and the interface
specification gives its rules. This section covers where the counts are made, how the tracker updates an offset and
how the offsets are protected.

Up counts
  Each unit that counts the positions where a decoded word differs from read 0 counts the up errors beside that
  count, in the same cycle and with the same lane masks, so shortened positions and masked lanes stay out of both
  and the down count is the difference. acf_mlgd counts in step 2, where a flip of a received 0 is an up error. The
  soft loader counts a soft job's initial hard decisions, the signs of its channel LLRs, which decide the job when
  they already form a codeword. acf_vnu counts each bit phase's new hard decisions against the read 0 bit that the
  channel LLR memory keeps beside every LLR (``vnu_chan.read0``). We compare with that bit rather than with the
  channel LLR's sign, because a three-read map can put its sign boundary at read 1 or read 2, and the counts would
  then balance around that read and park read 0 a read spacing away from the best threshold.
Carrying the counts
  The word streams (``acf_word_if``) carry ``up`` beside ``count`` with the same timing, and acf_syn hands it on
  with the verdict (``acf_verdict_if``), where the encoder drives 0. Job tracking takes the up count of the verdict
  that gives the job's corrected count and writes it into the completion record (``done_t.up``) in the same way, so
  it is zero for anything but an OK DECODE. The record also carries the limit that dispatch latched from the bound
  bank with the job's other profile fields (``profile_t.limit``) and the job's stale mark (``done_t.stale``).
  acf_out presents the up count as ``cpl_up`` and adds it to ``UP[s]`` beside ``CORRECTED[s]``.
The tracker
  ``acf_out_track`` (instance ``u_track`` of acf_out) keeps, per slot, the coded offset and a 12-bit accumulator. It registers every completion handshake with the fields it needs. Before that register it forms
  delta = up - down = 2 up - corrected, and also delta - L and delta + L - 1, so that in the update cycle the two
  limit compares are the signs of the accumulator plus each of these (sum >= L when A + delta - L is not negative,
  and sum <= -L when A + delta + L - 1 is negative). The update cycle therefore has the slot's accumulator mux and
  three 13-bit adds side by side. Each slot's next offset is chosen from candidates that are ready before that
  decision: the offset as it stands, one step up and one step down, each clamped to the bound of the cycle, and the
  written value. The bound of the cycle is the ``TRACK_BOUND`` value from acf_regs (``acf_track_if``), or the value
  being written while ``bound_write`` is high. ``bound_write`` comes late, from the APB pins through the register
  decode, so every candidate is compared with both bounds and ``bound_write`` only picks the outcome. A lowered
  bound therefore clamps every offset at the edge at which the register takes it, and a step in that cycle lands
  inside the new bound.
Writes and stale completions
  An offset write reaches the tracker from the register decode of acf_out, which has already checked it against the
  bound. It replaces the slot's next offset and clears the accumulator, and it masks the update of its own slot, so
  that update's accumulator change and ``at_bound`` pulse are lost. The accepted write also raises its slot's bit of
  a one-cycle mark (``acf_stale_if``) from acf_out to acf_jobq in its first access cycle. Every place that holds a
  live job's record ORs its slot's mark into the record's stale bit: the 16 pending entries, the four job table
  entries (busy until the completion handshake), the eight entries of the hard completion order, which also hold
  INVALID records, both completion registers and the record that acf_out holds for the completion port. Each
  hand-over takes along the mark of its own cycle, admission takes the mark of the command's slot in the handshake
  cycle, and the tracker ORs a write of the completion's slot in the handshake cycle into its registered flag, so a
  job is marked over exactly its live span, 31 marked bits in all. The bit never clears while the job is live, so
  any number of writes leaves it stale, and software need not drain a slot between two writes. The first release
  kept one write bit per slot instead, which two writes made match again. ``at_bound`` pulses for a step whose
  clamped result sits at either bound, and sets ``IRQ_STATUS.TRACK``.
Protection
  A wrong offset would steer every later read of its slot, and with the slot's jobs turning uncorrectable nothing
  would bring it back, so the offsets are corrected rather than only checked. Each offset is stored as 12 bits in
  ``u_out.u_track.offset_code_q[s]``, the eight data bits in the low bits and four check bits above them. The code
  corrects one error, and every data bit's column has at least two ones, so a flipped check bit is never taken for
  a data bit. Every cycle the tracker decodes the stored words, computes the next offsets from the corrected values
  and writes them back encoded, also when nothing changes. An upset is therefore corrected on its way out and
  scrubbed at the next edge. The port register of ``read_offset`` loads the same next values, so the port always
  shows corrected offsets.

  A test flips bit b (0 to 11) of ``u_dut.u_out.u_track.offset_code_q[s]`` with a force held for one or more
  cycles. While the bit is held wrong the decoded offset, the port and every step stay right, and the edge after
  the release repairs the word. The port register and the data bits of the stored words load the same values, so
  synthesis would join them, and an upset of a joined flop would reach the port for a cycle. ``offset_code_q``
  therefore carries a keep attribute, and the routed acf_out is checked for all 96 stored bits beside the 64 port
  flops, as well as being proved equal to its RTL.

  Accumulators and stale marks are not protected. An upset accumulator can cause at most one wrong step before it
  restarts from zero, and an upset mark either drops one job's counts or lets one stale job feed the tracker. Later completions make good either loss, whereas an upset of bit 6 of an offset would move the threshold 64
  steps, where every job is uncorrectable and feeds nothing back.
Cost and timing
  The tracker holds 305 flops in synthesis of the unit alone: the coded offsets, their port copy, the
  accumulators and the completion register. ``UP[s]`` adds eight 32-bit counters, and every job record gains its
  up count, limit and stale mark. The decoders only gain an up count beside each difference count.
  In the first version of the tracker the update ran from the completion register through the slot mux, the add,
  the compares, the step, the clamp and the encoder into the stored offsets, 52 cells and -3.36 ns before repair in
  synthesis of the whole block, the worst path of the block. With the limit folded in before the register and the
  candidates clamped ahead of the decision, the worst tracker path in the block is the bound write from ``psel``
  and ``penable`` through the register decode into the clamp, -0.341 ns before repair with ideal clocks, which
  upsizing closes (the README gives the figures).
Checker and proofs
  ``acf_out_track_chk``, bound to acf_out_track, holds every offset within the bound in every cycle, allows at most
  one step per update and no change of an offset without an update, a write or a bound clamp, holds the port equal
  to the decoded stored offsets, keeps the accumulators within -1022 to +1022 between completions and every sum
  within -2045 to +2045, and allows ``at_bound`` only with a step. Its cover points are ``c_step_up``,
  ``c_step_down``, ``c_clamp_high``, ``c_clamp_low``, ``c_bound_lowered_clamp``, ``c_stale_dropped``,
  ``c_write_meets_update`` and ``c_limit_zero``. ``formal/acf_out_track.sby``, with the harness
  ``formal/acf_out_track_formal.sv``, proves the bound, the one-step property, the port equal to the stored offsets
  and no change without a cause by induction.

Memories
========

Each SRAM is a 256 x 32 two-port macro with port A writing and port B reading, behind ``acf_sram_2p``, which registers
the macro output so that the 5.2 ns clock-to-data time at the slow corner stays inside its own cycle. Each in-flight
job owns one region of every memory (32 words, 64 for the channel LLRs) from dispatch to its completion handshake, so no job ever waits for space
that a younger job holds, and in-order completion cannot deadlock against staging.

.. list-table::
   :header-rows: 1

   * - Memory
     - Writer
     - Reader
   * - Read buffer, one bank per pass index
     - Ingress, 32 bits a cycle
     - Soft loader, and acf_out on bank 0 (read 0 for UNCORRECTABLE), arbitrated
   * - Hard staging
     - acf_mlgd step 2
     - acf_out
   * - Encoder staging
     - acf_enc
     - acf_out
   * - Soft staging
     - Soft loader and acf_vnu on alternate cycles
     - acf_out
   * - Channel LLRs, 64 words of 96 bits per job over three macros
     - Soft loader
     - Ring controller for acf_vnu

Profiles and drain
==================

Software writes a slot's staging profile and commits it. The commit copies the staging profile into the bank that is
not taking admissions, provided no job bound to that bank is still live, and flips the admission bank in the same
cycle. Otherwise the commit waits, commands naming the slot are held at the command port, and the copy and flip happen
as soon as the last job of that bank completes. A job reads its bound bank at dispatch and checks its parity, and the
bank cannot change while the job is live, so every job decodes under the bank it was admitted with.

An APB access to a profile word reads that word in its setup phase, by the slot, store and word bits of the address
on the pins. The register that holds it follows the word through a staging write, a commit copy, a parity injection
or a reset in that cycle, so the access phase checks and merges it without the wide read mux. The live counters take
both admissions and releases a cycle late, because both are decided late in their cycle, and the live count adds
the one and takes off the other. The write enables leave the reset out, since the reset net arrives late and every
register they update has its own reset, so a register without reset or an output to another unit that takes a write
must add ``rst_n`` itself.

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
   * - At most 340 cycles per (1023,813) codeword over back-to-back jobs that all run 5 iterations, ``CONTEXTS`` 3
     - While work exists each unit spends S = 64 cycles per phase, because its launcher decides at the
       next-to-last group, and a codeword needs five phases of each unit, so the block finishes one about every
       320 cycles. The channel ring turns round in about 150 cycles, so the next job is always loaded when a
       context frees.
   * - At most 400 cycles per (1023,813) codeword in the same run, ``CONTEXTS`` 2
     - With two contexts a unit that ends a phase waits for the other context's drain: the 8 cycles from the last
       issue to the last new LLR of a bit phase (acf_bund 2, acf_vnu 6) or the 4 of a line phase, the done cycle,
       in which the launcher already decides, and the start. Deciding at the next-to-last group gains nothing
       here. A context's iteration takes about 144 cycles, so a phase time is about 72 cycles and five
       iterations cost about 360 cycles. The channel ring keeps the next job loaded while
       both contexts iterate, unless their jobs end within an iteration of each other. The second context then
       waits for its next job's load, which starts only once the first context's new job has finished its first
       line phase.
   * - At most 1,000 cycles from the last input beat of a lone codeword to completion
     - One soft stage takes the stage start, 70 cycles of loading, ten phases that each wait for the drain of the
       one before (about 70 cycles for a line phase and 74 for a bit phase), the verdict, 26 output beats and the
       completion, about 830 cycles. HARD then SOFT1 adds the HARD verdict, about 905 in all. No job runs two soft
       stages.
   * - 80 MHz at the slow corner
     - SRAM outputs registered, the step-2 count registered, tap wires and division networks kept to one XOR tree per
       cycle, ring taps registered in the units before any logic, the 32-input minimum tree over two stages, the bit
       update's tau products in a stage of their own, its sum over two stages and its lambda product in a stage of
       its own, the dispatch offer and the waiting list driven from registers, the launchers' start pulses
       registered and deciding from registered state only (the ring controller's ``issue_next_last`` and
       ``done`` included, both registers), and the soft and load verdicts registered before the scheduler's
       state update.

Size and layout
===============

The third context adds about 23,000 flops to the two-context design: 1,023 slots of 28 bits for its working LLR and
message rings (a 7-bit LLR and a 19-bit message, each with its parity bit) and 429 for its bundle totals, less the
6,138 flops of the second channel ring, which the contexts no longer need now that they share one. The line tap mux
keeps its four sources (three LLR rings and the channel ring), and the message tap mux grows from two contexts to
three. The rest of this section gives the figures of the two-context design, and the README gives the measured ones
of the current design.

Synthesis of the whole block gives about 725,000 cells, 112,000 flip-flops and 12.0 mm2 at the slow corner, with
nine SRAM macros taking 0.87 mm2. The rings of the two contexts hold 63,456 of the flip-flops and their tap
multiplexers most of the cells, as the architecture keeps the working state in flops.

A block this size is laid out unit by unit, each unit at full size, from one configuration and the constraints of
synthesis. Every port of a unit gets the budgets of the chip's pins. An input may change from 0.4 ns after the clock
edge until a quarter of the period after it, and an output must be stable a quarter of the period before the next edge
and must not change until 0.4 ns after the edge. The hold budget of a path between two units is therefore split,
because the sending unit guarantees the 0.4 ns that the receiving unit assumes. The setup budgets overlap instead.
Each unit may spend up to three quarters of the period on its share of such a path, so only the whole-block run below
times the setup of paths between units. acf_mem is the largest layout, with its nine macros in a grid of three columns
and both contexts' rings, about 445,000 cells after repair on a 3.5 mm die. Its pins take all four die edges, which is
why the macros stay clear of them. The macros' supply straps on Metal4 are joined to the core grid by Metal5 stripes.
acf_bund and acf_vnu have some 22,500 and 12,800 interface pins, so their pins use two layers on every side and
acf_bund gets a larger die than its cells need.

Unit layouts cannot see the wires between units, the ring taps and the ring move enables above all. The whole
block is therefore also placed with its macros, given a clock tree and globally routed, then timed at both corners
on the global routes. On that run (``make pnr-top``) the worst setup paths run from input ports to output ports
(+1.16 ns at the slow corner), so every register path between units, the move enables and taps included, has more
and needs neither copies nor an extra register. Detailed routing and sign-off design-rule and layout-versus-schematic checks of the whole block are
not practical on our machines. The figures of each run are in the README.

======================
Acanthus-FEC interface
======================

Acanthus-FEC encodes and decodes the two-fold Euclidean-geometry cyclic codes (63,45), (255,191) and
(1023,813). A host issues commands on a valid/ready port, streams one or three read passes per command
into a 32-bit AXI4-Stream input, and collects the corrected data on a 32-bit AXI4-Stream output and one
completion record per command on a second valid/ready port. Code profiles live in eight slots of an APB4
register file, each slot with two banks, so that a profile can change while traffic runs.

This page defines everything visible at the ports and registers. The design behind it is described in
the design notes.

Clock and reset
===============

The block has one clock, ``clk``, and one synchronous active-low reset, ``rst_n``, for the whole
instance. The block is reset in every cycle in which ``rst_n`` is sampled low at the rising edge of
``clk``. The first cycle after reset is the first cycle in which ``rst_n`` is high.

While ``rst_n`` is low, ``pready``, ``pslverr``, ``cmd_ready``, ``s_axis_tready``, ``m_axis_tvalid``,
``cpl_valid`` and ``irq`` are low, so no port accepts or offers a transfer, and ``read_offset`` is zero. Reset
empties the pending queue and every in-flight job without completing them, clears all counters, the drop count and
the interrupt status and enable, ``STATE_ERROR_LAST`` and waiting state injections, frees every context and the
channel ring, sets ``RESTART_LIMIT`` to 1, ``CONTEXTS`` to 3 and ``TRACK_BOUND`` to 127, cancels pending commits,
selects bank 0 as the admission bank of every slot, and loads every staging profile and bank with the reset profile
and correct parity. It also sets the tracking offset and accumulator of each slot to zero, so
``read_offset`` stays zero after reset until software writes an offset or the tracker takes a step.
Jobs that were in the block when reset was asserted produce no further beats or completions, so the host resets
its own view of them at the same time.

The APB port, the command port and the input stream accept a transfer in the first cycle after reset. A beat
accepted in that cycle is stray, because no job expects a pass yet (see Input passes).

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock, 80 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``paddr``
     - in
     - 12
     - APB byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB write data
   * - ``pstrb``
     - in
     - 4
     - APB write strobes
   * - ``pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``pready``
     - out
     - 1
     - APB ready
   * - ``prdata``
     - out
     - 32
     - APB read data
   * - ``pslverr``
     - out
     - 1
     - APB error, valid with ``pready``
   * - ``cmd_valid``, ``cmd_ready``
     - in, out
     - 1
     - Command handshake
   * - ``cmd_tag``
     - in
     - 8
     - Host tag
   * - ``cmd_slot``
     - in
     - 3
     - Profile slot
   * - ``cmd_reads``
     - in
     - 2
     - Number of read passes, 1 or 3
   * - ``cmd_op``
     - in
     - 2
     - 0 DECODE, 1 ENCODE, 2 and 3 reserved
   * - ``s_axis_tdata``
     - in
     - 32
     - Input data, LSB first
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - Input handshake
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a pass
   * - ``s_axis_tuser``
     - in
     - 11
     - {first[10], pass[9:8], tag[7:0]}
   * - ``m_axis_tdata``
     - out
     - 32
     - Output data, LSB first
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Output handshake
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a job
   * - ``m_axis_tuser``
     - out
     - 8
     - Tag of the job
   * - ``cpl_valid``, ``cpl_ready``
     - out, in
     - 1
     - Completion handshake
   * - ``cpl_tag``
     - out
     - 8
     - Host tag
   * - ``cpl_status``
     - out
     - 3
     - Status code
   * - ``cpl_retry``
     - out
     - 1
     - Three-read retry requested
   * - ``cpl_stage``
     - out
     - 2
     - Stage that produced the status
   * - ``cpl_iterations``
     - out
     - 4
     - Iterations run by the soft stage
   * - ``cpl_corrected``
     - out
     - 11
     - Bits changed by the decoder
   * - ``cpl_up``
     - out
     - 11
     - Bits of ``cpl_corrected`` decoded 1 where read 0 gave 0
   * - ``cpl_slot``
     - out
     - 3
     - Profile slot of the command
   * - ``cpl_bank``
     - out
     - 1
     - Bank the job was bound to
   * - ``cpl_restarts``
     - out
     - 2
     - Restarts of the soft stage after a state parity error (see State parity)
   * - ``read_offset``
     - out
     - 64
     - Read-threshold offsets, slot s's signed offset in [8s+7:8s] (see Read-threshold tracking)
   * - ``irq``
     - out
     - 1
     - Level interrupt

Every valid/ready port follows the AXI rules: a source holds its payload stable from the cycle it raises
valid until the handshake, and never lowers valid before it. ``cmd_ready`` may depend on ``cmd_slot``, and
``s_axis_tready`` on ``s_axis_tuser``, because a beat is taken, held or dropped by what its first-beat flag, pass
and tag name (see Input passes).

Codes and data format
=====================

.. list-table::
   :header-rows: 1

   * - ``code`` field
     - Code
     - q
     - n - k
     - J1
     - J2
     - Shortening s
     - Field polynomial
   * - 0
     - (63,45)
     - 8
     - 18
     - 6
     - 8
     - 0 to 44
     - x^6 + x^4 + x^3 + x + 1
   * - 1
     - (255,191)
     - 16
     - 64
     - 14
     - 16
     - 0 to 190
     - x^8 + x^4 + x^3 + x^2 + 1
   * - 2
     - (1023,813)
     - 32
     - 210
     - 30
     - 32
     - 0 to 812
     - x^10 + x^6 + x^5 + x^3 + x^2 + x + 1

Each code is defined over GF(q^2), built on the field polynomial of the table, and alpha is its root x. The
generator polynomial g(X) has the roots alpha^h for every h from 1 to n - 1 whose largest q-weight, taken over
h 2^l mod n for l = 0 to 2 log2(q) - 1, lies between 1 and q - 2. The q-weight of a number is the sum of its two
digits in base q (the reference paper's 2^s-weight condition for m = 2). This gives g(X) of degree n - k.

A word of a code with shortening s has n - s positions. Transfer order is highest degree first: bit 0 of
a pass is the coefficient of X^(n-1-s) and the last bit is X^0, so information bits come first and
parity last. Bits are packed LSB first into 32-bit beats, so bit t of a pass is bit t mod 32 of beat
t / 32. The unused top bits of a last beat are ignored on input and zero on output. The s shortened
positions (degrees n - s to n - 1) are zeros that never appear on the wire.

A pass carries k - s bits for ENCODE and n - s bits for DECODE. An ENCODE job returns its n - s codeword
bits, information then parity, where the parity is the remainder of the information polynomial times
X^(n-k) divided by the generator polynomial g(X). A DECODE job returns its k - s information bits.

For soft decoding, read r of position j gives the bit r_j. One read maps bit r0 through the one-read
map, three reads map the index r0 + 2 r1 + 4 r2 through the three-read map, to a 5-bit signed channel
LLR where a positive value means 0. Shortened positions take +15.

Commands
========

A command is admitted on its handshake. Admission checks the command and, when it is valid, binds the
job to the current admission bank of its slot and makes the job the owner of its tag.

A command is INVALID at admission when its op is reserved, its read count is not 1 or 3, it is an
ENCODE with a read count other than 1, or its tag is live. An INVALID command is not bound to a bank,
does not own its tag, and expects no passes. A beat sent for it is judged like any other (see Input passes), so it
is stray unless its tag is live and the owner still expects the pass it names, in which case the owner takes it. It
still
takes a place in the pending queue and completes in the hard path like any other job, with no data,
``cpl_bank`` 0 and its own ``cpl_slot``. An INVALID command leaves the pending queue in its turn without taking a
job index, so ``STATUS[10:8]`` does not count it.

A tag is live from the cycle after its command handshake up to and including the cycle of its
completion handshake. A command naming the tag in that completion handshake cycle is INVALID, and one
in the next cycle is accepted.

``cmd_ready`` is low while the pending queue holds 16 jobs that have not been dispatched, and while the
presented command names a slot whose commit is pending. Commands naming other slots are accepted as
usual, so a held slot stalls the port only while its own command is presented.

Jobs are dispatched in admission order, at most four in flight. Dispatch reads the bound bank, checks
its parity, and decides the stages. A job whose bound bank fails its parity check completes as
PROFILE_ERROR and is never decoded. A DECODE job whose profile has no applicable stage completes as
INVALID. Both still consume their passes, framed with the code and shortening read from the bank.

Input passes
============

Each valid command expects its passes in order: one pass for ENCODE and ``cmd_reads`` passes, numbered
0, 1, 2, for DECODE. Passes follow the order of the commands. A pass starts with a first beat, which has
``tuser[10]`` set and names the pass in ``tuser[9:0]`` = {pass index, tag}. The other beats of a pass
have ``tuser[10]`` clear, and their pass and tag fields are ignored. A pass of L bits has ceil(L / 32)
beats and ends with ``s_axis_tlast`` on its last beat. The ingress takes a pass only after its job has
been dispatched, at least four cycles after its command handshake.

The ingress is always at one expected pass, the next pass of the oldest dispatched job whose passes are
not all closed. The jobs that still expect passes are that job and every valid job admitted after it, dispatched
or still in the pending queue. A job counts among them from the cycle after its command handshake until its
last pass closes. The ingress applies these rules to every beat presented.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Beat
     - Outcome
   * - First beat naming the expected pass
     - The pass opens with this beat.
   * - Next beat of an open pass
     - Data. On the pass's last beat the pass closes. If that beat lacks TLAST the pass is late: it
       closes with a framing error and the beats that follow it are stray.
   * - Beat with TLAST before the pass's last beat
     - The pass closes short with a framing error. Missing bits read as zero.
   * - First beat while a pass is open
     - The open pass closes short with a framing error, then the beat is judged again as a first beat.
   * - First beat naming a later pass of a job that still expects passes
     - Every pass ahead of the named one closes as missing, with a framing error, in order: the rest of
       the current job's passes, every pass of the jobs between, and the named job's earlier passes. Then
       the named pass opens. If the named job has not been dispatched yet, the beat is held
       (``s_axis_tready`` low) until it is. The passes that the beat closes are closed while it is held,
       each job's as soon as that job is dispatched, so the jobs ahead can complete and free the job
       indices that the named job waits for.
   * - Any other beat
     - Stray. It is accepted and dropped in the cycle it is presented, whether or not a job is waiting, unless a
       pass is being filled with zeros (see below). ``DROP_COUNT`` counts it and ``IRQ_STATUS.DROP`` is set.

A first beat that names a job in its command handshake cycle is stray, because the job counts only from the
next cycle. While passes are closed ahead of a first beat, ``s_axis_tready`` is low. A pass that feeds the
hard decoder or the encoder and closes short or missing is filled with zero words, one a cycle as that stream
takes them, and ``s_axis_tready`` is low for every beat during the fill. Any other pass closes in one cycle.

A held beat is taken only once the jobs ahead of the named job have completed and freed their job indices, so a
host that holds a beat on the input must keep accepting output beats and completions meanwhile.

A job with a framing error in any pass completes as FRAMING_ERROR with no data, even when a stage
has already succeeded. Because every pass opens only on a first beat that names it, the input is back
in step at the next first beat of a job that still expects passes, after any framing fault and any run of
lost passes.

The ingress tells a pass by its tag and pass index only, so a late pass of a closed job is stray while no job
that still expects passes has its tag, and is taken as the later job's pass once a command with the same tag has
been admitted. A host that reuses a tag must therefore present every beat it still has for the earlier job
before the new command's handshake.

Escalation policy
=================

A profile enables up to three decoding stages, tried in this order.

.. list-table::
   :header-rows: 1

   * - Stage
     - Decodes
     - Applies when
   * - HARD
     - Read 0 with the two-step majority-logic decoder
     - ``policy.HARD`` is set
   * - SOFT1
     - Read 0 through the one-read map, iteratively
     - ``policy.SOFT1`` is set, unless the job has three reads and ``policy.SOFT3`` is set
   * - SOFT3
     - Three reads through the three-read map, iteratively
     - ``policy.SOFT3`` is set and the job has three reads

The first stage whose result has a zero syndrome ends the job as OK, with ``cpl_stage`` naming it. When
every applicable stage has failed the job ends as UNCORRECTABLE with ``cpl_stage`` naming the last stage
tried, and returns the k - s information bits of read 0 as received. ``cpl_retry`` is set on an
UNCORRECTABLE completion when ``policy.SOFT3`` is set and the job had one read, asking the host for a
three-read command. A DECODE job with no applicable stage is INVALID. No job runs two soft stages.

The majority-logic decoder corrects every error pattern of weight up to floor(J1 / 2). For any pattern, a line's
error sum is 1 when more than J1 / 2 of its check sums are 1, and a bit flips when more than J2 / 2 of its lines'
error sums are 1, both from read 0 in one pass. The iterative stages stop at the first zero syndrome, checked
before every iteration, or after Kmax iterations.

A soft stage starts no earlier than the cycle after the job's last pass has closed. It reads the bound
bank again and checks its parity, so a parity flip that lands after dispatch and before the last beat of
the job's last pass is always seen there, and the job completes as PROFILE_ERROR without decoding. A flip that
lands later may or may not be seen, because the stage start also waits for the soft-path jobs ahead of it. The
stage then maps the reads to channel LLRs, and the hard decisions of those LLRs are checked first: a zero
syndrome ends the job as OK after 0 iterations. Otherwise the stage runs iterations of the arithmetic
below and checks the hard decisions after each one. The first zero syndrome ends the job as OK after that
many iterations, and a nonzero syndrome after ``kmax`` iterations ends the stage as failed.

Soft decoding arithmetic
========================

The iterative stages follow the min-sum form of the two-step algorithm (the reference paper's Table II)
in the fixed point below, and their results are exact to it. Positions j and lines u run over 0 to n - 1
by degree. Line u holds the q points u + b_k (mod n), k = 0 to q - 1, where b_0 < b_1 < ... are the base
line's points (b_0 = 0), and lines belong to bundle u mod (q + 1). Bit j lies on the lines j - b_k, and
is point k of line j - b_k. sat(x, m) clips x to -m..m, and scale(x, f) = (x f + 4) >> 3 for x >= 0 and
f in eighths.

1. Channel LLR c_j from the map, +15 at shortened positions. The working LLR w_j starts at 4 c_j and
   holds 7 bits, -63 to +63.
2. Line phase, for every line u: the sign s_u is the parity of the points with w < 0, m1 and m2 are the
   smallest and second smallest ``|w|`` over its points (m2 = m1 when the smallest occurs twice), and i_u is
   the smallest k with ``|w|`` = m1. M1 = min(63, scale(m1, tau)), M2 = min(63, scale(m2, tau)), and the
   line value is v_u = -M1 when s_u is set and M1 otherwise. The bundle total T of each bundle is the sum
   of its lines' values, sat(., 2047).
3. Bit phase, for every bit j and each of its lines u = j - b_k: the super value
   sigma = sat(T(u mod (q + 1)) - v_u, 511), the magnitude a = M2 of line u when i_u = k and M1 otherwise,
   and the term min(a, scale(``|sigma|``, tau)), negative when s_u, (w_j < 0) and (sigma < 0) have odd parity.
   U = sat(4 c_j + the sum of the q terms, 4095), and the new w_j is min(63, scale(``|U|``, lambda)) with the
   sign of U. Shortened positions take w = +63.
4. The hard decision of position j is 1 when w_j < 0 (0 for w_j = 0), and the word is checked with
   the positions in transfer order.

The initial hard decisions are those of the channel LLRs. ``tau`` and ``lambda`` are the profile's.

Table mode
----------

A profile whose ``algorithm`` field is 1 decodes its soft stages with the reference paper's Table I instead, which
works with phi(x) = ln((e^x + 1)/(e^x - 1)) on every line and every bit. phi is taken from two constant tables of
64 entries. The forward table F maps a working LLR magnitude m (0 to 63) to a phi-domain value F(m) of 6 bits with
4 fractional bits, and the inverse table G maps a phi-domain value v (0 to 63) back to a working LLR magnitude.
One working LLR unit stands for a quarter of a nat, so a channel LLR unit is one nat, and the maps should be
programmed on that scale for table mode. Small entries leave table mode with nothing to work on. A one-read map of
+-3 gives every point of a (1023,813) word F(12) = 2, so every line sums to 64, and G then gives every line value
and every term 0. The same holds for +-2 on (255,191). The reset maps (+-6 and the three-read map's +-4 and +-12) are
clear of this.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Table
     - Entries
   * - F(m)
     - F(0) = 63, and for m >= 1, F(m) = min(63, floor(16 phi(m / 4) + 1/2))
   * - G(v)
     - G(0) = min(63, floor(4 phi(1/64) + 1/2)) = 19, for 1 <= v <= 62, G(v) = min(63, floor(4 phi(v / 16) + 1/2)),
       and G(63) = 0

The value 0 of the phi domain stands for everything below half a step, so G(0) takes a quarter step as its
argument. The tables have two properties on which the arithmetic relies. F(m) is 0 for every m from 60 up, which
is 4 x 15, the largest channel LLR in the working format and the value that a shortened position holds, so
shortened positions add nothing to a line and keep their full confidence. G is 0 from F(0) = 63 up, so a line that
holds an LLR of 0 has the value 0, as phi of infinity is 0. Every argument of G is clipped to 63 first.

Table mode changes steps 2 and 3 above and keeps the rest, lambda included. ``tau`` is not used, although its
range is still checked on every write.

2. Line phase, for every line u: the sign s_u as above, and S(u), the sum of F(``|w|``) over the line's q points,
   which is exact (at most 32 x 63 = 2016). The line value is v_u = -G(min(S(u), 63)) when s_u is set and
   G(min(S(u), 63)) otherwise. The bundle totals are formed from these values as above.
3. Bit phase, for every bit j and each of its lines u = j - b_k: sigma as above,
   t = max(0, S(u) - F(``|w_j|``) + F(min(``|sigma|``, 63))), and the term G(min(t, 63)), negative when s_u,
   (w_j < 0) and (sigma < 0) have odd parity. U, the new w_j and the shortened positions follow step 3 above.

F(``|w_j|``) in step 3 is the value that the line phase added for bit j into S of each of its lines, so t is the
sum of F over the other points of line u and F of sigma. This is the argument of the outer phi of the paper's
equation 5, where the paper takes phi of the line value and subtracts phi of w_j, which in exact arithmetic gives
the same value and saves a table pass. t is never below 0 unless the working state is upset within a line phase,
and the clamp keeps such a case from wrapping while state parity restarts the attempt. The line phase's message
keeps F(``|w_j|``) of the line's own point beside the point's sign, so the bit phase uses exactly the value that
the line phase added and reads no working LLR.

Phases of the two algorithms follow each other through the units with no gap, and each job decodes every soft
stage, restarts included, in the algorithm of the bank it was admitted with. The iterative figures (see
Performance) hold in both algorithms.

Codeword contexts
=================

The iterative stages decode up to three codewords at once, each in a context of its own (0, 1 or 2) that holds
its working LLRs, line messages and bundle totals. A job's channel LLRs enter the iterative decoder through the
channel ring, which the contexts share and which holds one job at a time. With four jobs in flight, three can
iterate while a fourth waits loaded in the channel ring. Every job decodes with its own code, shortening,
``kmax``, ``tau`` and ``lambda``, so jobs of different profiles decode side by side. ``CONTEXTS`` (2 or 3, reset
value 3) sets how many contexts may be bound at once.

Job flow
--------

A soft stage goes through these steps after its stage start.

1. The job waits for the loader, which takes one job at a time once the channel ring is free. A restarting job
   goes first (see Attempts and restarts), and otherwise the oldest job in soft order, which is the order in
   which jobs entered the soft path (see Completion).
2. The load writes the channel LLRs into the channel ring and checks their hard decisions. A zero syndrome ends
   the job as OK after 0 iterations and frees the channel ring.
3. Otherwise the job waits in the channel ring for its first line phase, which reads the channel ring and binds
   a context in the cycle in which that line phase is chosen. A binding takes the lowest-numbered free context,
   and it can take place only while fewer than ``CONTEXTS`` contexts are bound. The channel ring is free again
   once that line phase is done.
4. The job runs its iterations in that context, each a line phase followed by a bit phase, until it ends and its
   context is released (see Release). A context is bound from its binding up to its release, and free
   otherwise.

The binding rule makes a job's context predictable whenever the bound contexts are known at its binding, which is
what directed tests of ``STATE_INJECT`` rely on. For example:

- A soft job that arrives while no context is bound decodes in context 0.
- Jobs A, B and C arrive one after another and each needs several iterations. A decodes in context 0, B is
  loaded while A iterates and binds context 1, and C binds context 2 while A and B iterate. A fourth job D is
  loaded and waits in the channel ring. When A ends first, D binds context 0.
- With ``CONTEXTS`` = 2 the same traffic puts A in context 0 and B in context 1, and C waits in the channel ring
  until A or B releases its context, then binds that one. No job binds context 2 while ``CONTEXTS`` is 2, since
  context 2 is the lowest free one only while contexts 0 and 1 are both bound. A job that was bound to context 2
  before ``CONTEXTS`` was lowered runs on there.

Phases
------

The line unit runs the line phases and the bit unit the bit phases. The two units work on different contexts
at once, and each starts a phase on a ready context as soon as it can take one, independently of the other. A
context is ready

- for a line phase when its last bit phase is done and its job goes on, that is, it has run fewer than
  ``kmax`` iterations, is not aborted and its attempt is not corrupt. The line phase is speculative while the
  syndrome of that bit phase is pending, and it is dropped when the syndrome turns out zero.
- for a line phase when it is free, a job waits in the channel ring with a nonzero load syndrome, and fewer
  than ``CONTEXTS`` contexts are bound. Such a first line phase is never speculative.
- for a bit phase when its line phase is done, unless that line phase is speculative and its syndrome is still
  pending.

When several contexts are ready for one unit, it takes a non-speculative phase before a speculative one, and then
the job that is oldest in soft order. A context's next phase starts only after its previous phase is done, at the
earliest in the following cycle, so no context ever has two phases at once. A unit issues one group of 16 positions
(or lines) a cycle, S groups a phase, where S = (n + 1) / 16 is 4, 16 and 64 for the three codes. It chooses its
next phase in the cycle in which the current phase issues its next-to-last group. When a context is ready in that
cycle, its phase issues its first group in the cycle right after the last group of the current one, so a phase that
follows another one back to back takes S cycles. Otherwise the unit chooses in the cycle of the last group, or in
the first later cycle in which a context is ready, and the phase chosen issues its first group two cycles after the
choice. A context that becomes ready only in the cycle of the last group therefore costs the unit one idle cycle.
While a context is ready for it, a unit is idle for at most two cycles in a row.

Release
-------

A context is released when its job goes no further and none of the job's phases is in flight.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - The job
     - Its context is released
   * - Ran the bit phase of iteration ``kmax``
     - When that bit phase is done, whatever its syndrome
   * - Got a zero syndrome after an earlier bit phase
     - When its speculative line phase is done, or at once if no line phase of the job has started
   * - Was aborted, or its attempt became corrupt (see State parity)
     - As soon as none of its phases is in flight, which is at once when it is parked between phases

A job is parked between phases when its last phase is done and its next one has not started, for example when
its bit phase is done while the line unit serves other contexts. An aborted or corrupt job is never held until
a next phase that will not come, so the soft path cannot stall behind it.

A job that is aborted while it waits in the channel ring, before its first line phase starts, frees the channel
ring once its load has finished, and completes as ABORTED once its load syndrome is known.

A release is not seen at the ports. It decides which context a later job binds and when a restart can start.

Completion
==========

Every command completes exactly once. Statuses are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Status
     - Meaning and data
   * - 0
     - OK
     - Decoded with a zero syndrome, or encoded. Returns the data.
   * - 1
     - UNCORRECTABLE
     - Every applicable stage failed. Returns read 0 as received.
   * - 2
     - PROFILE_ERROR
     - The bound bank failed its parity check at dispatch or at a stage start. No data.
   * - 3
     - FRAMING_ERROR
     - A pass of the job was short, late or missing. No data.
   * - 4
     - INVALID
     - Rejected command or no applicable stage. No data.
   * - 5
     - ABORTED
     - Aborted by tag. No data.
   * - 6
     - STATE_ERROR
     - A state parity error was found in the last attempt the job was allowed (see State parity). No data.

When more than one status applies, the first of ABORTED, FRAMING_ERROR, PROFILE_ERROR, INVALID and
STATE_ERROR in that order wins over the others and over the decoding result. STATE_ERROR can only arise in a
soft stage, which never starts for a job with a framing error or an INVALID command, so in practice it meets only
ABORTED (an abort wins) and PROFILE_ERROR (a failed parity check at a restart ends the job as PROFILE_ERROR).

A completion without data (PROFILE_ERROR, FRAMING_ERROR, INVALID, ABORTED and STATE_ERROR) reports ``cpl_stage``
NONE and zero ``cpl_retry``, ``cpl_iterations``, ``cpl_corrected`` and ``cpl_up``.

``cpl_restarts`` is the number of times the job's soft stage was restarted after a state parity error, 0 to 3,
whatever the status. It is zero for every job that never reached a soft stage. It has nothing to do with
``cpl_retry``, which asks the host for a new three-read command.

``cpl_stage`` is 0 for NONE, 1 for HARD, 2 for SOFT1 and 3 for SOFT3.

``cpl_corrected`` is the number of wire positions in which the decoded word differs from the hard
decisions of read 0, for OK DECODE completions, and zero otherwise. ``cpl_iterations`` is the number of
iterations of the soft stage's final attempt (0 when its initial hard decisions were a codeword, and
``kmax`` when it failed), and zero when no soft stage ran. An OK soft completion returns the information
bits of its final hard decisions. ``cpl_bank`` is the bank the
job was bound to at admission. Success is reported only with a zero syndrome.

``cpl_up`` counts the positions among those of ``cpl_corrected`` that were decoded 1 while read 0 gave 0, so
``cpl_corrected`` - ``cpl_up`` positions were decoded 0 where read 0 gave 1. The comparison is with the bit of read 0
at each wire position, also for a SOFT3 job, and not with the sign of a channel LLR. ``cpl_up`` is zero for any
completion other than an OK DECODE (ENCODE, UNCORRECTABLE and the statuses without data), and it is at most
``cpl_corrected``.

A job's output beats are contiguous, carry its tag in ``m_axis_tuser`` and end with ``m_axis_tlast``.
A job's output and completion start only after the ingress has closed its last pass. Its completion is
presented after its last output beat has been accepted, and the next job's first beat follows that
completion's handshake.

A job completes in the soft path if it entered it and in the hard path otherwise: hard decodes,
encodes, and jobs that ended before any decoder ran. A job enters the hard path at admission and moves to
the soft path when its first stage is soft or when its HARD stage fails with a soft stage to follow.
Completions stay in the order jobs entered each path. Jobs whose first stage is soft enter at dispatch and jobs
with a failed HARD stage at its verdict, so within each of these two kinds soft completions follow admission order,
and a job whose first stage is soft also completes before every younger job with a failed HARD stage. Between a job
with a failed HARD stage and a younger job whose first stage is soft, the order depends on when the HARD stage ends
and is free. The order between the two paths is free. The block alternates between them at job boundaries when both
have a job ready.

Abort
=====

Let t be the cycle in which the access phase of a write to ``ABORT`` completes. The write aborts the job
that owns the written tag in cycle t + 1, which includes a job admitted in cycle t. If the job's first output beat, or its completion for a job without data, has
not been presented in cycle t + 1 or earlier, the job completes as ABORTED with no data. Otherwise the
abort has no effect. An abort naming a tag that is not live has no effect. An aborted job still consumes
its passes and completes in its path's order after its last pass has closed. An aborted soft job releases its
context as soon as none of its phases is in flight, and the other contexts carry on (see Release).

Read-threshold tracking
=======================

A NAND cell's threshold voltage drifts with retention, wear and temperature, so a fixed read reference sends more and
more cells to the wrong side. The block keeps a read-threshold offset for each profile slot and moves it by the errors
that OK decodes of that slot have corrected. The flash sequencer applies the offset to its reads of the slot's pages,
so the raw error rate of read 0 stays near its minimum and fewer jobs escalate to the soft stages. An offset counts
steps of the sequencer's threshold DAC, positive towards higher voltage.

Up and down errors
------------------

Read 0 of a command is taken at the slot's tracked threshold, and reads 1 and 2 of a three-read command sit below and
above it, as the sequencer places them. A cell reads as 1 when its voltage is below the threshold. An up error is a
wire position decoded 1 that read 0 gave as 0. Its cell's voltage was above the threshold, so the threshold is too
low. A down error is a position decoded 0 that read 0 gave as 1, and there the threshold is too high. A completion
reports its up count in ``cpl_up``, and its down count is ``cpl_corrected`` - ``cpl_up`` (see Completion).

Tracker
-------

Every slot has an offset (8 bits, signed, always within -bound to +bound, where bound is the value of
``TRACK_BOUND``) and an accumulator (12 bits, signed). A completion feeds the tracker when all of these hold:

- its status is OK and it is a DECODE, so ``cpl_stage`` is HARD, SOFT1 or SOFT3,
- the limit L that the job latched at dispatch (see Profiles) is not 0,
- the job is not stale, that is, no offset write of its slot was accepted while it was live (see Stale reads).

Such a completion forms sum = A + up - down = A + 2 ``cpl_up`` - ``cpl_corrected``, where A is the accumulator of
its slot, and updates the slot as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Sum
     - Offset
     - Accumulator
   * - sum >= L
     - Offset + 1, clamped to +bound
     - 0
   * - sum <= -L
     - Offset - 1, clamped to -bound
     - 0
   * - Otherwise
     - Unchanged
     - sum

The first two cases are steps. A step is taken even when the offset already sits at the bound it moves towards. The
offset then stays where it is, and the accumulator still restarts from zero. A completion takes at most one step,
however far its sum passes the limit, so a single page with a burst of errors cannot move the threshold far.

No other completion changes tracker state. UNCORRECTABLE, PROFILE_ERROR, FRAMING_ERROR, INVALID, ABORTED and
STATE_ERROR completions, encodes, jobs whose limit is 0 and stale jobs leave the accumulators and offsets as they
were and raise no interrupt. ``UP[s]`` still counts the OK ones among them (see Register map).

The tracker takes completions in the order in which they leave the completion port, at most one per cycle. A
completion whose handshake is in cycle t updates its slot in cycle t + 1, and the new offset and accumulator are seen
on ``read_offset``, ``TRACK_OFFSET[s]`` and ``TRACK_ACCUMULATOR[s]`` from cycle t + 2. A step whose offset ends at
+bound or -bound sets ``IRQ_STATUS.TRACK`` in its update cycle, whether it moved onto the bound or was clamped
there, so with a bound of 0 each step sets it. Offset writes and bound writes do not set TRACK.

Example
-------

A slot runs (255,191) jobs with L = 12 and ``TRACK_BOUND`` = 4, and its offset is +3 with an accumulator of 0.
Four OK completions of the slot then leave the block.

.. list-table::
   :header-rows: 1

   * - ``cpl_corrected``
     - ``cpl_up``
     - Sum
     - Offset
     - Accumulator
     - TRACK
   * - 9
     - 7
     - 0 + 7 - 2 = +5
     - +3
     - +5
     -
   * - 4
     - 0
     - 5 + 0 - 4 = +1
     - +3
     - +1
     -
   * - 16
     - 14
     - 1 + 14 - 2 = +13
     - +4
     - 0
     - set
   * - 60
     - 0
     - 0 + 0 - 60 = -60
     - +3
     - 0
     -

The third completion steps onto the bound and sets TRACK. The fourth passes -L five times over and still takes a
single step.

Offset port
-----------

``read_offset`` carries slot s's offset in two's complement in bits [8s+7:8s]. It is driven from registers that
always hold the current offsets, the values that ``TRACK_OFFSET[s]`` reads. A change made at the end of cycle t shows on the port from
cycle t + 1. The flash sequencer samples the slot's offset when it starts a command's reads and takes every read of
that command at it. Which offset a job is read at therefore depends on completion timing, because its reads can
start while earlier jobs of its slot are still pending or in flight, and their steps reach only later jobs.

Offset writes and the bound
---------------------------

Software writes ``TRACK_OFFSET[s]`` to seed a slot, at boot, after a reset or after a block refresh. The write data
is a 32-bit two's complement value (0xFFFF_FFFE is -2), and a value outside -bound to +bound, with the bound that
``TRACK_BOUND`` holds when the write is made, gets PSLVERR and changes nothing, like a write with ``pstrb`` other
than 0xF. An accepted write sets the offset to the value, clears the slot's accumulator and marks the slot's live
jobs stale, all in the first cycle of the write's access phase, so the port shows the new value from the next cycle. When the
tracker updates the same slot in that cycle, the write wins and the update is lost, its accumulator change and its
interrupt included. Updates of other slots are made as usual.

A read of ``TRACK_OFFSET[s]`` or ``TRACK_ACCUMULATOR[s]`` samples the register in the first cycle of its access
phase and answers in the second. A read whose first access cycle is an update cycle of the slot returns the value
before the update.

A write to ``TRACK_BOUND`` takes effect at the end of its access cycle, since it has no wait state. The tracker
already uses the new bound in that cycle. Every offset outside it is clamped to it at the same edge at which
``TRACK_BOUND`` changes, and a step made in that cycle is clamped to the new bound and sets TRACK when it ends at
the new bound. The clamp of a bound write changes no accumulator, marks no job and raises no interrupt. Raising
the bound moves no offset.

Stale reads
-----------

A job that is live when its slot's offset is written may have been read at an older offset, so its counts say
nothing about the new one. A job is live from its command handshake up to and including its completion handshake.
An accepted write of ``TRACK_OFFSET[s]`` marks every live job of slot s stale in the first cycle of its access
phase, and a command of slot s accepted in that same cycle is marked too, because its reads may already have been
taken at the old offset. A stale completion changes no tracker state. A mark is never removed, so a job that was
live across any number of writes is stale, and software may write an offset at any time. A write refused with
PSLVERR marks nothing. INVALID commands are marked too, although their completions do not feed the tracker.

For example, slot 2 has jobs A and B in flight and C pending when software writes +3 to ``TRACK_OFFSET[2]``, and
writes +5 while B and C are still live. A, B and C are stale and leave the offset at +5 and the accumulator at 0.
Job D, whose command is accepted after the second write's first access cycle, feeds the tracker as usual.

Protection
----------

The offsets steer all later reads of their slots, so the block corrects a single upset of a stored offset bit
rather than only detecting it. Each offset is stored under a single-error-correcting code and rewritten in every
cycle from its corrected value. An upset of any one stored bit, data or check bit, does not reach ``read_offset``,
``TRACK_OFFSET[s]`` or a step, and the stored word is repaired at the next clock edge. Accumulators and the stale
marks are not protected. An upset accumulator costs at most one wrong step, and an upset mark either drops one
job's counts or lets one stale job feed the tracker.

Choosing the limit
------------------

L sets how many more errors of one sign than of the other move the offset by a step. A small limit follows a fast
drift but lets the offset swing through the delay of the jobs that are still pending or in flight, and a large one
lags the drift. We recommend these limits.

.. list-table::
   :header-rows: 1

   * - Code
     - Recommended L
   * - (63,45)
     - 3
   * - (255,191)
     - 12
   * - (1023,813)
     - 40

The limits of (255,191) and (1023,813) come from the reference model's drift study (``make drift-study``), and the
limit of (63,45) only follows the same proportion of the code length. The study reads 3,000 jobs of each code from
two Gaussian states of equal spread, one step being a tenth of the spread. The programmed state drifts 24 steps
towards the erased one, so the threshold of fewest errors moves 12 steps and its raw error rate rises from about
2e-4 to 1e-2. Every job is read at the offset left by all but the last 20 completions before it, as the 16 pending
and 4 in-flight jobs allow, and decoded with HARD then SOFT1. The design aims to keep the offset within 2 steps of the
best threshold after the first 300 jobs, and read 0's raw errors within 20 % of those at the best threshold in
every window of 250 jobs. The study gives the following figures on its three seeds.

.. list-table::
   :header-rows: 1

   * - Code, L
     - Largest distance from the best threshold, seeds 1, 2, 3
     - Worst window's raw error ratio, seeds 1, 2, 3
     - Untracked, seed 1
   * - (255,191), 12
     - 1.97, 1.68, 1.71 steps
     - 1.091, 1.217, 1.150
     - 12.00 steps, 5.797
   * - (1023,813), 40
     - 1.74, 2.00, 2.14 steps
     - 1.044, 1.038, 1.106
     - 12.00 steps, 5.763

Seed 1 meets both aims for both codes. (255,191) misses the error ratio on seed 2 and (1023,813) the distance on
seed 3, so the recommended limits leave little margin on this channel.

State parity
============

The iterative decoder keeps its working state in flops for hundreds of cycles. Each context has a working LLR ring
and a line message ring with one word per position (or line), and the q + 1 bundle totals, and the contexts share
the channel ring with one word per position. Each of these words is stored with an even parity bit that is written
with the word by the unit that produces it. The parity is checked at every read of the word that feeds a result:

- every tap of the channel ring or working LLR ring read by a line phase,
- every tap of the line message ring read by a bit phase,
- every bundle total read by a bit phase, and every total that a line phase reads before adding to it (all
  totals of the context on every line group after the first, since the first group starts them from zero).

Taps of the masked lane of the partial group, and taps k >= q of the smaller codes, are not checked. A state
parity error found by any of these reads marks the job's current attempt of its soft stage as corrupt. The job
is then decoded again from its reads, so a single upset in this state never changes a result: a job either
completes with data equal to an error-free decode, or completes with status STATE_ERROR and no data.

The channel ring belongs to the job loaded into it until that job's first line phase is done, and the stores of a
context belong to the job bound to it (see Codeword contexts).

Attempts and restarts
---------------------

A soft stage runs as one or more attempts. The first attempt starts at the stage start. An attempt counts at most
one state parity error, however many reads find it. When an attempt becomes corrupt, no further phase is started
for it and its verdicts are ignored, even a zero syndrome, so a corrupt attempt never completes OK. Its context
is released as for an abort, as soon as none of its phases is in flight, and the other contexts carry on.

Once the context is released and every verdict and parity result of the corrupt attempt has arrived, the job
restarts if it has a restart left. A restart reads the bound bank again and checks its parity, as every stage start
does, and a failed check completes the job as PROFILE_ERROR. It then loads the job's reads again from the read
buffer (the job's memory regions stay reserved until its completion), rewrites its channel LLRs, the channel ring
and its soft staging region, and counts iterations from zero. A restarting job is loaded ahead of every soft job that
has not been loaded yet, but a job that already waits in the channel ring keeps its place, and the restart is loaded
once the channel ring is free. The restarted job then binds a context like any other job, which need not be the
one it left. It keeps its place in the soft path's completion order, so younger soft jobs that finish meanwhile
hold their results until it completes.

``RESTART_LIMIT`` sets the number of restarts a job may make, 0 to 3. Its value is latched into the job at
dispatch, so a later write changes only jobs dispatched after it. A job whose attempt becomes corrupt when it has
already made at least the latched number of restarts completes as STATE_ERROR with no output beats. Every
completion reports the restarts made in ``cpl_restarts``. ``cpl_iterations``, ``cpl_corrected``, the
``CORRECTED`` counter and the histogram describe the final attempt only.

Two cases do not restart:

- After a bit phase, the next line phase of the same job starts before the syndrome of that bit phase is known.
  An error found in such a speculative line phase is held until the verdict. A zero syndrome ends the job as OK,
  because that line phase feeds nothing of the result, and the error is counted without a restart. A nonzero
  syndrome makes the attempt corrupt as usual.
- An error in an attempt of an aborted job is counted, and the job completes as ABORTED.

Counting and reporting
----------------------

Each counted error adds one to ``STATE_ERRORS[s]`` of the job's slot (saturating at 2^32 - 1), overwrites
``STATE_ERROR_LAST`` with the job's tag, the context of the phase whose read found it, the store and the phase
kind, and sets ``IRQ_STATUS.STATE``. An error in the channel ring is found by the job's first line phase and
reports the context that phase binds. When reads of several stores find errors in the same attempt, the one that
reaches the scheduler first is reported, and stores found together are reported in the order channel ring, working
LLR ring, line message ring, bundle totals. The counter and ``STATE_ERROR_LAST`` are updated before the completion
of a job whose attempt was made corrupt is presented. An error found by a speculative line phase after a zero
syndrome has ended its job is counted when it is found, which can be after that job's completion, but always within
16 cycles after that line phase is done. A clear of ``STATE_ERRORS[s]`` in the cycle of an update wins, as for the
other counters.

Injection
---------

``STATE_INJECT`` lets a test corrupt each protected store through the register port alone. A write inverts the
stored parity bit of one word of one store without changing its data. The context field (0 to 2) names the context
of the working LLR ring, the line message ring and the bundle totals, and is ignored for the channel ring, of which
there is one. Let t be the cycle in which the access phase of the write completes.

At once (mode 0)
  The index names a physical slot: 0 to n - 1 of a ring, where n is the code length of the job that last moved
  it, or 0 to q of the bundle totals. The parity bit of that slot is inverted at the end of cycle t + 1. If the
  ring moves in that cycle, the inversion applies to the word that moves into the slot. Between phases every ring
  is at rest, and slot p then holds position (p - 15) mod n of a ring, or bundle (p - 15) mod (q + 1) of the
  totals. A ring moves by 16 slots for each group it serves, so a flip during a phase lands on whichever word sits
  in the slot at that moment.
On the next write (mode 1)
  The index names a position of a ring (0 to n - 1, a point for the channel and working LLR rings, a line for the
  message ring) or a bundle (0 to q) of the totals. The next time its producer writes that position or bundle in
  that context, the word is stored with an inverted parity bit: the loader for the channel ring, the bit update for
  the working LLR ring, the line update for the message ring, and the accumulation of a line group for the bundle
  totals (every line group writes every total 0 to q of its context's code). For the channel ring this is the next
  load that writes the position, whichever job it carries. A ring position of n or more waits for a job whose code
  has it. A bundle past the q of the job whose line group takes the injection is spent without a flip. One such
  injection can wait per store and context, and one for the channel ring. A second write replaces a waiting one of
  the same store and context (of the channel ring, whatever its context field). The injection waits from cycle
  t + 2, so a write in cycle t + 1 does not take it. Reset discards waiting injections.

A flipped word that is written again before it is read is healed: its producer writes fresh parity, and no error
is found. This is the case for a working LLR slot flipped after its last tap of a line phase, since the bit phase
that follows rewrites every working LLR without reading it, for a message slot flipped after its bit phase, and
for bundle totals flipped after a bit phase, since the next line phase starts them from zero. A flip into a free
context is healed in the same way by the next job that binds it: its first line phase writes the messages and the
totals, and its first bit phase the working LLRs, before any read. A flip into the channel ring while no job waits
in it is healed by the next load. A flip into the channel ring while a loaded job waits there, before its first
line phase starts, is found by that line phase.

A write with an index past the range of its store (1023 or more for a ring, 33 or more for the bundle totals),
with context 3 (for any store, the channel ring included), with a reserved bit set, or with ``pstrb`` other than
0xF gets PSLVERR and has no effect.

Profiles
========

Each slot holds a staging profile and two banks of four words. Each stored word carries its own even
parity bit, written with the word and checked on every read.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - Word
     - Bits
     - Field
   * - 0 CFG
     - [1:0]
     - ``code``, 0 to 2
   * -
     - [13:4]
     - ``shortening``, 0 to k - 1
   * -
     - [19:16]
     - ``kmax``, 1 to 8
   * -
     - [23:20]
     - ``tau``, 1 to 8 eighths
   * -
     - [27:24]
     - ``lambda``, 1 to 8 eighths
   * -
     - [30:28]
     - ``policy``: bit 28 HARD, bit 29 SOFT1, bit 30 SOFT3
   * -
     - [31]
     - ``algorithm`` of the soft stages: 0 min-sum (Table II), 1 table (Table I, see Soft decoding arithmetic)
   * - 1 MAP1
     - [4:0], [12:8]
     - One-read map entries 0 and 1
   * -
     - [31:16]
     - ``limit``, tracking limit L, 0 to 1023 (see Read-threshold tracking)
   * - 2 MAP3_LO
     - [8i+4:8i]
     - Three-read map entries 0 to 3
   * - 3 MAP3_HI
     - [8i+4:8i]
     - Three-read map entries 4 to 7

Map entries are 5-bit two's complement values from -15 to +15. Every other bit is reserved and must be
written as zero. A write that would leave a field out of range, a reserved bit set or a map entry at
-16 is refused with PSLVERR and changes nothing. The check applies to the word after merging ``pstrb``.
A MAP1 word with a ``limit`` of 1024 or more is refused in the same way. The limit stops there because of the
tracker's 12-bit signed accumulator. Between completions an accumulator is smaller in magnitude than the limit that
wrote it, at most 1022, and one job adds at most 1023 in magnitude, so every sum stays within -2045 to +2045.

The reset profile is CFG 0x7445_0002 ((1023,813), no shortening, Kmax 5, tau and lambda 4/8, all
three stages, min-sum), MAP1 0x0000_1A06 (+6 and -6), MAP3_LO 0x1C04_040C and MAP3_HI 0x141C_1C04 (+12, +4,
+4, -4, +4, -4, -4, -12). The reset profile's limit is 0, so tracking is off after reset.

Dispatch latches ``limit`` and ``algorithm`` from the bound bank with the job's other profile fields, and the job
keeps them up to its completion. A commit therefore changes the limit only for jobs admitted under the new bank, while the slot's offset
and accumulator carry on across the commit.

Software writes only the staging profile, and a bank changes only by a commit, which copies the staging
profile into the slot's other bank and makes it the admission bank. Writes to a bank word always get
PSLVERR. A write to the staging profile while the slot's commit is pending gets PSLVERR.

Profile words have no wait state. A read returns the word as it stands in the cycle of its access phase, after
every staging write, copy, parity injection or reset of the cycle before. A staging write is judged in that same
cycle: it gets PSLVERR if the slot's commit is still pending then, and otherwise changes the staging profile only,
never the bank that a copy in that cycle fills. For example, when a pending commit copies and flips in cycle t, a
read of the new bank whose access phase is in cycle t returns the old bank word, a read in cycle t + 1 returns the
copied one, and a staging write in cycle t gets PSLVERR while one in cycle t + 1 changes staging alone.

Writing a slot number to ``COMMIT`` works as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State of the slot
     - Outcome
   * - No commit pending, the other bank has no live job
     - The staging profile is copied into the other bank and the admission bank flips at once. A command
       accepted in the same cycle as the write's access phase binds the old bank, and commands accepted
       from the next cycle bind the new one. ``IRQ_STATUS.COMMIT`` is set.
   * - No commit pending, the other bank still has live jobs
     - The commit is pending. Commands naming the slot are held until the last job bound to the other
       bank has completed. Within two cycles of that completion handshake the copy and the flip happen,
       the hold ends and ``IRQ_STATUS.COMMIT`` is set.
   * - A commit is pending
     - PSLVERR, no effect.

Only a second commit that arrives while jobs from the bank before last are still live costs input cycles.
A job bound to a bank decodes with that bank's contents, which cannot change while the job is live.

``PARITY_INJECT`` flips the stored parity bit of one word of a staging profile or bank at once, without
changing the data, for test. The copy at a commit carries the stored parity bits, so a corrupted staging
word stays detectable in the bank.

Register map
============

Registers are 32 bits wide at word-aligned byte addresses. Addresses from 0x400 to 0x7FF answer with one
wait state, and all others with none. An address that is not word aligned is unmapped. A read of a write-only register returns zero.
An access to an unmapped address gets PSLVERR, and so does a write to a read-only register. Writes to
``ABORT``, ``COMMIT``, ``PARITY_INJECT`` and ``TRACK_OFFSET[s]`` with ``pstrb`` other than 0xF get PSLVERR and
have no effect. Reserved bits of ``ABORT``, ``COMMIT``, ``PARITY_INJECT``, ``IRQ_STATUS`` and ``IRQ_ENABLE`` are
ignored on write. Reading a profile word whose parity fails returns the stored data with PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 16 22 8 54

   * - Address
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4143_4631
   * - 0x004
     - ``STATUS``
     - RO
     - [4:0] jobs in the pending queue, [10:8] jobs holding one of the four job indices
   * - 0x008
     - ``ABORT``
     - WO
     - [7:0] tag to abort
   * - 0x00C
     - ``COMMIT``
     - WO
     - [2:0] slot to commit
   * - 0x010
     - ``COMMIT_STATUS``
     - RO
     - [7:0] commit pending per slot, [15:8] admission bank per slot
   * - 0x014
     - ``PARITY_INJECT``
     - WO
     - [2:0] slot, [5:4] store (0 bank 0, 1 bank 1, 2 staging, 3 refused), [9:8] word
   * - 0x018
     - ``DROP_COUNT``
     - RW
     - [15:0] stray beats dropped, saturating; any write clears it, whatever its ``pstrb``
   * - 0x01C
     - ``RESTART_LIMIT``
     - RW
     - [1:0] restarts allowed per job after a state parity error, reset value 1
   * - 0x020
     - ``STATE_INJECT``
     - WO
     - [9:0] index, [13:12] store (0 channel ring, 1 working LLR ring, 2 line message ring, 3 bundle totals),
       [17:16] context (0 to 2, 3 refused, ignored for store 0), [20] mode (0 at once, 1 on the next write)
   * - 0x024
     - ``CONTEXTS``
     - RW
     - [1:0] contexts that may be bound at once, 2 or 3, reset value 3
   * - 0x028
     - ``TRACK_BOUND``
     - RW
     - [6:0] bound of the tracking offsets, 0 to 127, reset value 127
   * - 0x040 + 4 s
     - ``LIVE[s]``
     - RO
     - [4:0] live jobs bound to bank 0, [12:8] live jobs bound to bank 1
   * - 0x100 + 0x40 s + 4 w
     - ``STAGING[s][w]``
     - RW
     - Staging profile word w of slot s
   * - 0x110 + 0x40 s + 4 w
     - ``BANK0[s][w]``
     - RO
     - Bank 0 word w of slot s
   * - 0x120 + 0x40 s + 4 w
     - ``BANK1[s][w]``
     - RO
     - Bank 1 word w of slot s
   * - 0x400
     - ``IRQ_STATUS``
     - RW1C
     - [0] DONE, [1] UNCORRECTABLE, [2] ERROR, [3] DROP, [4] COMMIT, [5] STATE, [6] TRACK
   * - 0x404
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``
   * - 0x408
     - ``STATE_ERROR_LAST``
     - RO
     - [7:0] tag, [13:12] store, [17:16] context, [20] found in a bit phase (0 line phase), [31] an error was
       recorded since reset
   * - 0x440 + 4 s
     - ``TRACK_OFFSET[s]``
     - RW
     - Tracking offset of slot s, two's complement, sign-extended to 32 bits (see Read-threshold tracking)
   * - 0x460 + 4 s
     - ``TRACK_ACCUMULATOR[s]``
     - RO
     - Tracking accumulator of slot s, two's complement, sign-extended to 32 bits
   * - 0x500 + 0x40 s
     - ``CORRECTED[s]``
     - RW
     - Sum of ``cpl_corrected`` over OK completions of slot s; any write clears it, whatever its ``pstrb``
   * - 0x504 + 0x40 s
     - ``UNCORRECTABLE[s]``
     - RW
     - UNCORRECTABLE completions of slot s; any write clears it, whatever its ``pstrb``
   * - 0x508 + 0x40 s + 4 i
     - ``HISTOGRAM[s][i]``
     - RW
     - OK and UNCORRECTABLE completions of slot s with ``cpl_stage`` SOFT1 or SOFT3 and ``cpl_iterations`` i,
       i = 0 to 8; any write clears it, whatever its ``pstrb``
   * - 0x52C + 0x40 s
     - ``STATE_ERRORS[s]``
     - RW
     - State parity errors counted for jobs bound to slot s (see State parity); any write clears it, whatever its ``pstrb``
   * - 0x530 + 0x40 s
     - ``UP[s]``
     - RW
     - Sum of ``cpl_up`` over OK completions of slot s; any write clears it, whatever its ``pstrb``

``RESTART_LIMIT``, ``CONTEXTS`` and ``TRACK_BOUND`` hold their fields in byte 0. A write to either with ``pstrb[0]`` clear changes
nothing and gets no PSLVERR. With ``pstrb[0]`` set, a write gets PSLVERR and has no effect when it sets a reserved
bit in a byte whose ``pstrb`` bit is set, and for ``CONTEXTS`` also when its value is 0 or 1. Bits of bytes whose
``pstrb`` bit is clear are ignored.

A write to ``CONTEXTS`` whose access phase completes in cycle t governs the bindings from cycle t + 1, and a
binding in cycle t itself uses the old value. Lowering the value never unbinds a context. Jobs already bound run
on, and no job binds while the number of bound contexts is at or above the new value.

A stray beat is counted in ``DROP_COUNT``, and raises ``IRQ_STATUS.DROP``, in the cycle after the beat is
accepted. A write to ``DROP_COUNT`` clears it in its access cycle, and a clear wins over a count in the same cycle.

A live count counts the jobs bound to a bank, pending and in flight alike. Like a live tag, a job counts from
the cycle after its command handshake up to and including the cycle of its completion handshake. The counters are
32 bits and saturate. ``UP[s]`` counts all OK completions of the slot, including those that the tracker ignores
because their limit is 0 or they are stale. A counter is updated in the cycle after the completion handshake, and
a write clears it in the first cycle of the write's access phase. When the two fall in one cycle the clear wins
and that update is lost. A read of a counter samples it in the first cycle of the read's access phase and answers
in the second, so a read whose first access cycle is a counter's update cycle returns the value before the update.

Interrupt
=========

``IRQ_STATUS`` bits are set by events: DONE at every completion handshake, UNCORRECTABLE at an UNCORRECTABLE
completion, ERROR at a PROFILE_ERROR, FRAMING_ERROR, INVALID or STATE_ERROR completion, DROP at every stray beat,
COMMIT at every flip of an admission bank, STATE at every counted state parity error, and TRACK at every tracker
step whose offset ends at the bound (see Read-threshold tracking). UNCORRECTABLE and ERROR are set in the cycle of
the completion handshake, as DONE is. Writing 1 clears a bit, and an event in the same cycle as its clear leaves it
set. A write to ``IRQ_STATUS`` clears its bits in the first cycle of the write's access phase, and a write to
``IRQ_ENABLE`` takes effect in the first cycle of its access phase. A read of ``IRQ_STATUS`` or ``IRQ_ENABLE``
samples the register in the first cycle of its access phase and answers in the second, so a bit set by an event in
that cycle is seen by the next read only. Both interrupt registers hold their bits in byte 0, so a write to either
with ``pstrb[0]`` clear changes nothing and gets no PSLVERR. ``irq`` is high while any bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. It is a registered output and follows a change of either register by one cycle.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Requests in one cycle or one place
     - Outcome
   * - Commit and an admission naming the same slot
     - The job binds the old admission bank and counts against it.
   * - Second commit to a slot before its other bank has drained
     - Pending. Commands naming the slot wait, other slots are unaffected.
   * - Commit while a commit is pending on the slot
     - PSLVERR, no effect.
   * - Staging write while the slot's commit is pending, any bank write
     - PSLVERR, no effect.
   * - Command naming a tag in the cycle of that tag's completion handshake
     - INVALID. The command does not own the tag, and the earlier job's completion is unchanged.
   * - Command naming a tag in the cycle after that handshake
     - Admitted as usual.
   * - Command naming a live tag
     - INVALID. An abort of that tag still reaches only the live owner.
   * - Abort against a pending, dispatched, decoding or finished job
     - ABORTED, if nothing of the job has been presented by cycle t + 1 (see Abort).
   * - Abort in the cycle of the first output beat, or later
     - No effect.
   * - Abort of a job whose HARD stage fails in the same cycle
     - The job completes once, as ABORTED, in the path it is in.
   * - Framing error in a late pass after an earlier stage succeeded
     - FRAMING_ERROR, no data.
   * - Late first beat of a closed job and a command with the same tag
     - Stray if presented up to the command's handshake cycle. From the next cycle it names the new job and
       is taken as that job's pass (see Input passes).
   * - First beat naming a job that waits in the pending queue behind four dispatched jobs
     - Held. The four jobs' passes close as missing, they complete as FRAMING_ERROR (ABORTED if aborted), and
       the named job is dispatched and takes the beat.
   * - Abort of the job that a held beat names
     - The beat is still taken as that job's pass, and the job completes as ABORTED after its last pass.
   * - Reset while a beat is held
     - The beat is judged again after reset, where it is stray because no job expects a pass.
   * - First beat naming a pass of a live tag whose owner expects it, sent for an INVALID command with that tag
     - Taken by the owner, since the INVALID command expects no passes.
   * - Parity flip on a bound bank at least two cycles before dispatch
     - PROFILE_ERROR. A flip that lands later is seen at the next stage start or not at all.
   * - Soft stage start and a dispatch on the same cycle
     - The stage start reads its bank first. The dispatch reads its bank again and is offered up to two cycles
       later, and a flip at least two cycles before that dispatch still gives PROFILE_ERROR.
   * - Parity flip on a bound bank between HARD and a soft stage
     - PROFILE_ERROR at the soft stage start.
   * - Parity flip on a bound bank after the last stage start
     - No effect on the job. The flip stays until reset and is seen by later reads.
   * - ``PARITY_INJECT`` in the cycle in which a pending commit copies the slot's staging profile
     - An injection into the bank being written flips the parity of the copied word. An injection into the
       staging profile flips the staging word only, and the bank gets the word as it stood before.
   * - Counter clear and counter update
     - The clear wins.
   * - ``IRQ_STATUS`` clear and a new event on that bit
     - The bit stays set.
   * - Reset in mid-traffic
     - Everything in flight is dropped without completion (see Clock and reset).
   * - APB access or command in the first cycle after reset
     - Accepted.
   * - State parity error in an attempt of an aborted job
     - Counted. The job completes as ABORTED and does not restart.
   * - State parity error in a speculative line phase whose job then gets a zero syndrome
     - Counted. The job completes as OK with no restart.
   * - State parity error in a bit phase whose syndrome is zero
     - The attempt is corrupt. The job restarts, or completes as STATE_ERROR with no restart left.
   * - Several reads find errors in one attempt
     - One error is counted and at most one restart is made.
   * - ``RESTART_LIMIT`` written while a job restarts
     - No effect on that job, whose limit was latched at dispatch.
   * - Abort of a job that waits to restart, or whose restart waits for its load
     - ABORTED, with the restarts made so far in ``cpl_restarts``.
   * - Parity flip on the bound bank before a restart
     - PROFILE_ERROR at the restart's stage start.
   * - Commit to the slot of a restarting job
     - As for any live job: the job keeps its bank, and a second commit waits for the job's completion.
   * - ``STATE_INJECT`` at once on a slot that is written before it is read
     - Healed. No error.
   * - ``STATE_INJECT`` and reset in the same cycle, or a waiting injection at reset
     - Discarded.
   * - ``CONTEXTS`` write in the cycle of a binding
     - The binding uses the old value, and bindings from the next cycle use the new one.
   * - ``CONTEXTS`` lowered below the number of bound contexts
     - No context is unbound. Bound jobs run on, and no job binds until fewer contexts than the new value are bound.
   * - ``CONTEXTS`` raised while a loaded job waits for a context
     - The job can bind a free context from the cycle after the write.
   * - Abort of the job waiting in the channel ring, before its first line phase
     - The channel ring is freed once the load has finished, and the next job is loaded. The aborted job completes as
       ABORTED once its load syndrome is known.
   * - Abort of the job waiting in the channel ring in the cycle it binds
     - The binding stands and the first line phase runs. Its context and the channel ring are released when that
       phase is done, and the job completes as ABORTED.
   * - Abort of a soft job, or its attempt made corrupt, while one of its phases is in flight
     - Its context is released when that phase is done. The other contexts carry on.
   * - Abort of a soft job, or its attempt made corrupt, while it is parked between phases
     - Its context is released at once. The other contexts carry on.
   * - Restart while the channel ring holds a waiting job
     - The waiting job keeps its place and binds first. The restart is loaded next, ahead of every job not yet
       loaded, once the channel ring is free.
   * - Two contexts released in one cycle
     - Both are free from the next cycle, and the next binding takes the lower-numbered one.
   * - Several contexts ready for one unit
     - A non-speculative phase goes first, then the job that is oldest in soft order.
   * - Zero syndrome while the job's speculative line phase runs
     - The job completes as OK, and its context is released when that line phase is done.
   * - ``STATE_INJECT`` with context 3
     - PSLVERR, no effect, for every store.
   * - Second ``STATE_INJECT`` on the next write into the channel ring, with another context field
     - It replaces the waiting one, because there is one channel ring.
   * - Offset write and a tracker update of the same slot in one cycle
     - The write wins. The update, its accumulator change and its interrupt are lost. Updates of other slots are
       made.
   * - Offset write in the cycle of a completion handshake of that slot
     - The job is live in that cycle and is marked stale, so its completion changes no tracker state.
   * - Offset write in the cycle of an admission naming that slot
     - The job is marked stale, so its completion changes no tracker state.
   * - Two or more offset writes of one slot while a job of that slot is live
     - The job is stale. Its completion changes no tracker state, and the offset keeps the last written value.
   * - Offset write beyond the bound, or with ``pstrb`` other than 0xF
     - PSLVERR, no effect. No job is marked.
   * - ``TRACK_BOUND`` write and a step in one cycle
     - The step is clamped to the new bound and sets TRACK when it ends there. Every other offset is clamped to the
       new bound at the same edge.
   * - ``TRACK_BOUND`` write with a reserved bit set in a strobed byte
     - PSLVERR, no effect.
   * - ``TRACK_OFFSET[s]`` or ``TRACK_ACCUMULATOR[s]`` read in the update cycle of that slot
     - The read returns the value before the update.
   * - Commit changing the limit while jobs of the old bank are live
     - Every job uses the limit of the bank it was admitted to. The slot's offset and accumulator carry on.
   * - Commit changing ``algorithm`` while jobs of the old bank are pending
     - Each pending job decodes in the algorithm of the bank it was admitted with, and jobs admitted after the flip
       in the new one. The commit flips at once when the other bank has no live job, as for any field.
   * - Commit changing ``algorithm`` while a job of the old bank is in flight, or in the middle of a phase
     - The job keeps its latched algorithm to its completion, through every phase, speculative phase and restart.
       The phase in progress is not affected.
   * - Phases of different algorithms on one unit back to back
     - They follow each other with no idle cycle, as phases of one algorithm do, and each group is computed in
       its own job's algorithm.
   * - A context whose next job uses the other algorithm
     - The job binds and decodes in its own algorithm. Nothing of the previous job's algorithm is kept.
   * - Restart of a table-mode job after a state parity error
     - The attempt is decoded again from the job's reads in table mode, with the same result as a job without the
       error.
   * - ``tau`` out of range in a profile that selects table mode
     - PSLVERR, no effect, as in min-sum mode, although table mode does not use ``tau``.
   * - Reset with offsets away from zero
     - Every offset and accumulator is zero and no job is left from the first cycle after reset, and ``read_offset`` is zero
       during and after reset.

Performance
===========

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Hard path, 200 back-to-back (1023,813) DECODE jobs with HARD only
     - at least 28 code bits per cycle
   * - Iterative path, 200 back-to-back (1023,813) SOFT1 codewords that all run 5 iterations (Kmax 5), ``CONTEXTS`` 2
     - at most 400 cycles per codeword on average
   * - The same run with ``CONTEXTS`` 3
     - at most 340 cycles per codeword on average
   * - Lone (1023,813) codeword, any policy
     - at most 1,000 cycles from the last input beat to completion
   * - Commit under full traffic
     - no idle input cycle, except for a second commit before the drain

The requirements ask for 400 cycles per codeword with two codewords interleaved. That figure is measured with
``CONTEXTS`` = 2, where two codewords iterate while the next one is loaded in the channel ring. The figure of
340 cycles with three contexts is the design's own target. The iterative and lone figures hold for min-sum and
for table mode alike, since both algorithms take the same phases at the same rate.

Every figure is for jobs without a state parity error. A restart repeats the job's soft stage from its load (see
Attempts and restarts), so a restarted job takes longer than a lone codeword's figure, by up to one soft stage.

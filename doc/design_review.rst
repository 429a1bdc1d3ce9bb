=============
Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had taken no part in it and worked from
the requirements and the plan alone. They worked concrete cases through the plan and reported only faults they could
show. A second review of the plan later added three cases, entered below from row 18 on, and the design of the
iterative path (its rings, phase slots and scheduler) had a review of its own, entered from row 21 on. State parity
with restart was reviewed the same way before its RTL, by a reviewer who worked cases through its plan where it meets
the released design, and its findings start at row 25. The third codeword context, read-threshold tracking, the
table-based Table I decoder and the framing of the input against every waiting job were reviewed in the same way, and
their findings are in the last four sections. Each row gives the failing case, its severity, the fix now in the
design, and the test or run that covers it. Tests named ``top_*`` are top-level tests and ``unit_*`` are unit benches, all in
the simulation test list (``make test``).

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Job 1's pass loses its TLAST. Job 2's pass then closes job 1, job 2 takes job 3's data and reports OK with it,
       every later job is one pass behind, and the last one hangs. TLAST alone cannot tell a late pass from a
       missing one.
     - serious
     - Input TUSER names the pass (tag and pass index) on its first beat. Passes close on TLAST, on their length or on
       a new first beat, and beats that name no expected pass are dropped.
     - ``top_framing_tlast``, ``top_framing_passes``, ``top_framing_stray``, ``unit_soft``
   * - 2
     - A three-read job succeeds in HARD on read 0 and completes, then pass 2 ends early. Either a second completion
       follows or the framing error is lost, after the tag and the bank count were released.
     - serious
     - Nothing of a job is presented before its last pass has closed, and a framing error in any pass decides the
       status.
     - ``top_framing_passes``, ``unit_jobq``
   * - 3
     - A soft-only job whose initial hard decisions already form a codeword ends OK at iteration 0, but nothing wrote
       its soft staging, so stale data goes out as OK.
     - serious
     - The soft loader writes its hard decisions into the job's soft staging region.
     - ``top_soft_already_codeword``, ``unit_soft``, ``unit_mem``
   * - 4
     - An unshortened (1023,813) job full of ones, then s = 812 with one parity error. Only seven words shift into the
       majority-logic ring and 799 stale ones corrupt every line parity.
     - serious
     - The fill ring is cleared when each job's fill starts.
     - ``top_max_shortening_parity``, ``unit_mlgd``
   * - 5
     - A lone three-read job with HARD, SOFT1 and SOFT3 enabled runs both soft stages, about 1,570 cycles against
       1,000.
     - serious
     - A job with three reads and SOFT3 enabled skips SOFT1, so no job runs two soft stages. A one-read job that fails
       with SOFT3 enabled completes with a three-read retry request.
     - Stage decision in ``unit_jobq``, ``top_soft_policies``, ``top_lone_latency`` (``make lone-latency``)
   * - 6
     - Hard staging sized for throughput only: an encoder job and a decoder job take the regions, the older decoder
       job reaches step 2 with none free, and in-order completion hangs.
     - serious
     - A region of every SRAM is reserved per job index at dispatch.
     - ``top_mixed_traffic`` with random output and completion stalls and the cycle watchdog
   * - 7
     - Step 2, the encoder and the bit update all write staging in one cycle, the channel LLR word is wider than a
       macro, and read buffer bank 0 has two readers in one cycle.
     - serious
     - One writer per SRAM port, except that soft staging takes the loader's and acf_vnu's words on alternate
       cycles, staging banked by writer, channel LLRs with their read 0 bits in 96-bit words over three macros, read
       buffer banked by pass, and bank 0 shared by the loader and acf_out in turn.
     - Port assertions in the memory checker, on in every test; ``top_mixed_traffic``, ``top_soft_mixed_traffic``,
       ``unit_mem``
   * - 8
     - One shared channel ring: when both contexts finish in consecutive phases the second load waits a whole phase,
       385 to 395 cycles per codeword against 400.
     - minor
     - One channel ring per context. The third context brought back one shared channel ring, whose turnaround now
       fits in the time between two contexts freeing up (see row 30).
     - ``top_iterative_throughput`` (``make iterative-throughput``), ``top_soft_two_contexts_bursts``,
       ``top_soft_two_contexts_mixed``
   * - 9
     - The encoder padded to n - s, so an ENCODE pass of k - s bits did not end on a word boundary and the parity was
       wrong for (63,45) and (1023,813).
     - minor
     - Every pass is aligned by its own length.
     - ``top_encode_roundtrip``, ``unit_enc``
   * - 10
     - An INVALID duplicate tag held the tag, made a later legal reuse INVALID and made abort by tag ambiguous.
     - minor
     - Jobs are kept by an internal index and the tag is data. An INVALID command never owns its tag, and a tag is
       live up to its completion handshake.
     - ``top_invalid_commands``, ``top_tag_reuse_cycle``, ``unit_jobq``
   * - 11
     - Parity injection only on the next write, and bound banks cannot be written, so a bound bank could never be
       corrupted and the stage-start check was untestable.
     - minor
     - ``PARITY_INJECT`` flips a stored parity bit at once on any bank.
     - ``top_profile_parity``, ``unit_regs``
   * - 12
     - Every port accepting in the first cycle after reset, although no pass can be open then.
     - minor
     - Input TREADY is high only while a dispatched job waits for or has open a pass. APB and commands accept in that
       cycle.
     - ``top_reset_traffic``
   * - 13
     - An abort in the cycle of a failed HARD verdict left a job in the soft order but completing in the hard path,
       or completing twice.
     - minor
     - A job's path is set by one registered event, and an abort has no effect once anything of the job has been
       presented.
     - The ``top_abort_sweep_*`` tests, ``unit_jobq``, ``unit_out``
   * - 14
     - Rings visited in ascending order feed the remainder unit lowest degree first, so a correct word leaves a
       nonzero remainder.
     - minor
     - Groups are visited in descending order, partial group first.
     - ``top_awgn_63``, the ``top_awgn_255_*`` and ``top_awgn_1023_*`` halves, the ``top_soft_transfer_order_*``
       tests, ``unit_vnu``, ``unit_syn``
   * - 15
     - The hard path holds a job index about 140 cycles against 146 allowed with four in flight.
     - minor
     - A per-stage budget and a profile read done before an index frees.
     - ``top_throughput`` (``make throughput``)
   * - 16
     - Step 2 of the majority logic is about 13 ns in one cycle.
     - minor
     - A register after the count.
     - ``make synth``
   * - 17
     - The flop count was understated by about 70 %.
     - minor
     - Estimate raised to about 100,000 flops with the iterative path, and layout planned unit by unit.
     - ``make synth`` cell and flop report
   * - 18
     - After an early TLAST, job A's tail beats wait in the source. A completes as FRAMING_ERROR and its tag is reused
       by job C, whose pass takes A's tail and closes short. Job D reusing the tag then receives C's data and
       reports OK.
     - serious
     - A first-beat flag in input TUSER. A pass opens only on a first beat that names it, and other beats outside an
       open pass are dropped.
     - ``top_framing_tag_reuse``, ``unit_soft``
   * - 19
     - A second commit that waits for the drain always activates the old profile, because a bank can only be written
       while it has no live job and a freshly written bank never has to wait.
     - serious
     - Software writes a staging profile, and the commit copies it into the other bank once that bank has drained,
       then flips.
     - ``top_profile_second_commit``, ``unit_regs``
   * - 20
     - A three-read job skips SOFT1 even when SOFT3 is disabled, so with HARD and SOFT1 the enabled SOFT1 never runs,
       and with SOFT1 alone the command is INVALID.
     - minor
     - SOFT1 is skipped only when the job has three reads and SOFT3 is enabled.
     - Stage decision in ``unit_jobq``, ``top_invalid_commands`` and ``top_soft_policies``
   * - 21
     - A clean job is loaded into a context's channel ring behind a job that iterates there and ends after 0
       iterations, so it never runs the first line phase that would free the ring. Two such jobs hold both rings,
       the next noisy job waits for a ring forever and the four job indices fill up.
     - serious
     - A channel ring is also freed when its job ends or is aborted before its first line phase, and an aborted load
       still runs all its groups, so the ring comes home.
     - ``top_awgn_63`` (jobs that end after 0 iterations among noisy ones), ``unit_jobq``
   * - 22
     - An aborted soft job completes at once while its context still runs a phase, so its index is reused by a new
       job while the old bit phase still writes that index's soft staging region and its verdict, by job index,
       reaches the new job.
     - serious
     - An aborted job in a context completes only after its context is released (see row 29) and its last verdict
       has arrived.
     - The ``top_soft_abort_interleaved_*`` tests, ``unit_jobq``
   * - 23
     - The last output beat of a job sent from a stored pass (read 0, or soft staging holding parity bits) carries
       parity bits above the information bits.
     - minor
     - No change: the output unit already clears every bit past the job's data in its last beat.
     - ``top_hard_decode_255``, ``top_awgn_255_first_half``, ``top_awgn_255_second_half``
   * - 24
     - The order of soft-path completions depends on when a HARD stage ends, which the ports do not show, so a
       testbench cannot predict it. The time of the stage-start parity check and the jobs that the iteration
       histogram counts were not defined either.
     - minor
     - The interface specification now states the order within each kind of soft-path job and leaves the rest free,
       says when a parity flip is certainly seen at the stage start, and names the completions the histogram counts.
     - ``top_awgn_63`` (order checked per kind), ``top_soft_parity_between_stages``, ``top_counters_irq``
   * - 25
     - A working LLR slot is upset after its last line tap. A read that feeds a write without a check (a head read by
       the bit update, or the line phase's read, add and write back of a bundle total) passes on the corrupt value
       with fresh, matching parity, and a zero syndrome then completes OK with an altered decode.
     - serious
     - Every read of protected state that feeds a result is checked, the accumulator's read of the totals included.
       The bit update reads no old working LLR (the line message carries its sign), so a working LLR upset after its
       last line tap is rewritten unread by the bit phase and needs no check.
     - ``top_parity_llr_after_taps`` (no error, data equal), ``top_parity_bundle_mid_line`` (one restart, data
       equal), ``unit_core``
   * - 26
     - One upset is read by up to 32 taps. The first flag marks the attempt and the reload starts at once, then later
       flags of the old phase, tagged only with context and job, mark the new attempt too. At a restart limit of 1 a
       single upset ends as STATE_ERROR, and a late zero verdict of the old attempt could be taken as the new one's
       result.
     - serious
     - An attempt number travels with every phase, load, flag and verdict, and stale ones are dropped. The restart
       waits until the old context is released and its flags and verdicts have drained, and an attempt counts one
       error.
     - ``top_parity_many_taps`` (RESTART_LIMIT 1, loader idle, OK with one restart and one count), ``unit_jobq``,
       ``a_attempt_fresh`` and ``a_restart_count`` in the job tracking checker
   * - 27
     - On (63,45) a speculative line phase's flag reaches the scheduler before the verdict of the bit phase before it,
       so a job that ends on a zero syndrome is restarted or ends as STATE_ERROR.
     - minor
     - A speculative line phase's flags are held until that verdict. A zero verdict drops them after counting, and
       the proofs' notion of a corrupt attempt leaves dropped phases out.
     - ``top_parity_speculative_63``, ``top_parity_speculative_1023`` (OK, no restart, one count), ``unit_jobq``
       (a held error dropped by a zero verdict, which the top level does not produce)
   * - 28
     - Software lowers RESTART_LIMIT while a job has already restarted more often. An equality compare never matches
       and the restart count wraps.
     - minor
     - The limit is latched at dispatch and compared with "at least".
     - ``top_parity_limit_lowered``, ``a_restart_limit`` in the job tracking checker and in ``make formal``'s
       bounded run

Third codeword context
======================

The third context was reviewed before its RTL by a reviewer who had no part in its plan, read the requirements and
the whole plan, and worked cases through the new scheduling where it meets the released design. The added flops,
the cycles per codeword with three contexts (about 330 by hand against the target of 340), the channel ring's
turnaround, the lone latency and the clock held. The two findings below continue the numbering.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 29
     - Three jobs iterate and a fourth waits loaded. One job's bit phase ends while the line unit serves another
       context, and its verdict brings a state parity error (or an abort arrives). No further phase starts for the
       job, so a release at its next phase boundary never comes. The restart never starts, soft completions stall
       behind it in order and the block hangs. A held speculative error on (63,45), and three such aborts, end the
       same way.
     - serious
     - An aborted job or a corrupt attempt releases its context as soon as none of its phases is in flight, at once
       when it is parked between phases.
     - ``top_context_parked_abort`` and ``top_context_parked_parity`` (an abort and a state parity error on a job
       parked between phases while two contexts run and a fourth job waits loaded, every job completed and
       checked), and the progress property on context release in ``make formal``
   * - 30
     - The requirement's two interleaved codewords, measured on traffic that holds only two soft jobs, leave nothing
       to load ahead, so every codeword pays its load, ten phases and its output, about 408 cycles against 400.
     - serious
     - ``CONTEXTS`` (2 or 3, reset value 3) limits the contexts that new jobs bind, and the 400-cycle figure is
       measured on the back-to-back run with ``CONTEXTS`` = 2, where about 360 cycles are expected.
     - ``make iterative-throughput`` (``CONTEXTS`` = 2 and 3, every job running 5 iterations) and
       ``top_context_switch`` (``CONTEXTS`` changed under traffic)

Read-threshold tracking
=======================

Read-threshold tracking was reviewed before its RTL by a reviewer who had no part in its plan, read the requirements
and the whole plan, and worked cases through the tracking section where it meets the released design. The sign of
the estimate, completions out of order across the two paths, commits while jobs of the old bank are live, restarts,
uncorrectable and aborted jobs and shortened codes held. The flops (about 550), the widths and the update of one
completion per cycle at 80 MHz were recomputed and held. The five findings below continue the numbering.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 31
     - An upset flips bit 6 of a slot's offset. Every later read of the slot is taken 64 steps off, every job is
       UNCORRECTABLE, uncorrectable jobs feed no statistics, and the offset never comes back.
     - serious
     - Each offset is stored under a single-error-correcting code and rewritten every cycle from its corrected value,
       which the port register also loads. Reset clears the offsets, so software keeps a copy to restore, and it
       re-seeds a slot whose jobs turn uncorrectable.
     - ``top_track_offset_upset`` (a stored bit forced wrong, port and later steps unchanged), and in the closure
       runs ``make equiv-unit UNIT=acf_out`` with every stored code bit present in the netlist
   * - 32
     - A SOFT3-only profile whose three-read map puts its sign boundary at read 1. Counting errors against the sign of
       the channel LLR balances them around read 1 and parks read 0 a read spacing above the best threshold, at
       several times the lowest error rate.
     - serious
     - Up and down errors are counted against read 0's own bit, which the channel LLR memory keeps beside each LLR.
     - ``top_track_soft3_read1`` (up counts equal to the model's against read 0)
   * - 33
     - The RTL was to match a timing-free model's offsets step for step, but the offset a job is read at depends on
       whether earlier completions have handshaken, so the two diverge under backpressure. A scoreboard tracker fed
       with the completions' own counts would also copy a fault of the up count.
     - serious
     - The model gives the expected results of every job at every offset a test can reach, and the scoreboard takes
       those of the offset actually used. Its own tracker takes the model's counts in the order in which completions
       leave. Tests use a small bound, and the 2-step figure is a figure of the model's drift study.
     - ``top_track_drift_hard`` and ``top_track_drift_soft`` with random backpressure, and in the closure runs a
       planted fault that swaps up and down in a decoder, run against them
   * - 34
     - Software writes an offset beyond the bound, or lowers the bound below a slot's offset. The next step clamps
       from outside the bound, a jump of many steps the wrong way, or the offset wraps in 8 bits.
     - minor
     - An offset write beyond the bound gets PSLVERR, and a bound write clamps every offset at the edge at which it
       takes effect.
     - ``top_track_bounds`` (a step at each bound, a write beyond the bound, the bound lowered below an offset, a
       reserved bit), ``unit_track``
   * - 35
     - After a block refresh software seeds offset 0 where the slot stood at +30. Up to twenty jobs admitted earlier
       were read at +30, and each completes with a large down count that steps the fresh seed away.
     - minor
     - Every job of the slot that is live when an offset write is accepted, and a command accepted in the write's
       cycle, is marked stale, and a stale completion changes no tracker state. The first release used a one-bit
       write stamp per job, which two writes made match again, and asked software to drain the slot between writes.
     - ``top_track_seed_in_flight``, ``top_track_two_writes`` (two writes while jobs of the slot are live, and writes
       in the cycles of an admission and of a completion handshake), ``unit_track``

Table-based Table I decoder
===========================

The table-based decoder was reviewed before its RTL by a reviewer who had no part in its plan, read the requirements
and the whole plan, and worked cases through its section where it meets the released design: equations 2 to 5
against the plan's arithmetic, the sign rule, an LLR of 0 on a line, iteration 0 reading the channel ring,
interleaved contexts of both algorithms, a commit changing the algorithm under traffic and a restart. The widths
(S and t at most 2,016 and 11 bits, bundle totals at most 1,953) and the lookup counts were recomputed and held. No
serious fault was found. The three findings below continue the numbering.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 36
     - A working LLR is upset within a line phase (an LLR of 0 read as +32 by the taps after the upset). The bit
       phase then subtracts more than the line phase added for that bit, t goes negative and, unsigned, wraps to a
       large value, while a checker of S >= F fires in a run that state parity restarts correctly. The masked lane
       of the partial group can also see an unmatched pair.
     - minor
     - t is clamped at 0. The bit phase takes F of the bit's own working LLR from its own line's message, beside its
       sign, so it subtracts exactly what the line phase read at that line's tap 0, and an upset after the last line
       tap is never read. The checker holds for valid lanes of attempts with no state parity report.
     - ``top_table_parity_between_taps`` (an LLR of 0 forced to +32 in data and parity between two line taps, a
       restart and the model's result), ``top_table_parity_after_taps`` (an upset after the last line tap, no
       restart and the model's result), ``top_table_random_start``, ``unit_vnu`` (t at its clamp)
   * - 37
     - Tables with G(63) = phi(1.97) rounding to 2 steps give a line that holds an LLR of 0 the value +-0.25 instead
       of 0, and with F of the largest channel LLR rounding to 1 a maximally shortened (1023,813) line carries about
       25 in S, so no line in iteration 0 exceeds about 0.43 nats and shortened positions lose their full
       confidence. The bit-exact tests share the tables and cannot see either.
     - minor
     - The interface specification states that G is 0 from F(0) up and that F is 0 from the largest working LLR of
       a channel value (60) up, and the table generator fails when either does not hold.
     - The generator's checks (``make model-check``), ``top_table_zero_llr`` (one and two LLRs of 0 on a line) and
       ``top_table_max_shortening`` (maximum shortening, errors only in parity, compared with the floating-point
       Table I)
   * - 38
     - The plan forbade any latency growth because two cycles of bit-phase drain were said to move the two-context
       figure by tens of cycles. Worked through, they cost about 5 cycles per codeword at ``CONTEXTS`` = 2 (372.5
       against 367.5), nothing at 3 and about 10 on a lone codeword.
     - minor
     - A unit may take up to two more stages where a stage does not fit the clock, with the same latency in both
       algorithms, and every figure is measured again.
     - ``make iterative-throughput`` at ``CONTEXTS`` 2 and 3 and ``make lone-latency``, in both algorithms

Input framing against every waiting job
=======================================

Input framing was changed to judge a first beat against every job that still expects passes, the ingress queue and
the pending jobs that job tracking lists, so that a run of lost passes of any length is closed and a beat that no job
can take is dropped at once. The plan was reviewed while its RTL was written, by a reviewer who had no part in it,
read the requirements, the interface specification and the ingress and pending queue RTL, and worked cases through
it: tag uniqueness across admission, dispatch, abort and completion, the dispatch handshake cycle, runs of lost
passes behind four jobs in flight and behind INVALID commands, zero fills of hard and encoder passes, reset and a
start from random state. The six findings below continue the numbering.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 28 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 39
     - The ingress queue's entries are not reset, and a pop shifts zeros into the last one. Once ``head_valid``
       leaves ``s_axis_tready``, a tag 0 first beat sent before its job is dispatched matches the drained head
       entry, is taken as data and pops an empty queue, whose count wraps, and every later job hangs. From a random
       start a first beat in the first cycle after reset is held on an unreset entry.
     - serious
     - Every queue term is gated by the queue count, the head's by ``head_valid``, which also stays in the data word
       and the close ahead. The ingress checker asserts that a pop has a head and that the tags of the queue and the
       waiting list are unique.
     - ``unit_soft`` (a tag 0 job behind a queue that drained four jobs, and entries forced to ones across a
       reset), ``top_framing_lost_flight`` (a tag 0 job right after four one-beat jobs), ``top_framing_stray_idle``
       from a random start
   * - 40
     - After a pass closed short by TLAST on the hard path, its zero fill takes up to 31 cycles, and a stray beat
       presented then waits, against "accepted in the cycle it is presented".
     - minor
     - The interface specification states that every beat waits while a pass is filled with zero words.
     - ``top_framing_random_loss`` (passes cut short by TLAST under random backpressure). Its scoreboard lets a
       stray beat wait during a fill and checks that every other stray beat is taken in the cycle it is presented,
       so the wait itself is allowed there, not demanded
   * - 41
     - Three checks demanded ``s_axis_tready`` low while no job is dispatched, which the new rules and the first
       cycle after reset contradict.
     - minor
     - Replaced by checks of the new rules: a beat that no job can take is accepted at once, and a beat presented
       in the first cycle after reset is accepted.
     - ``top_framing_stray_idle``, ``top_reset_traffic`` and the other reset tests
   * - 42
     - Commands said that beats sent for an INVALID command are stray, but an INVALID command with a live tag
       shares that tag with its owner, which takes a pass it still expects.
     - minor
     - The interface specification says that such a beat is judged like any other and taken by the owner, with
       a row in Where requests meet.
     - ``top_framing_held_cases``
   * - 43
     - A held beat is taken only after the jobs ahead have completed, so a host that stops taking output beats or
       completions while it holds a beat deadlocks.
     - minor
     - The interface specification asks the host to keep taking output and completions while it holds a beat.
     - ``top_framing_lost_flight`` (the testbench's sink and completion agent keep taking under backpressure)
   * - 44
     - Where requests meet had no row for an abort of the job that a held beat names, or for a reset while a beat is
       held.
     - minor
     - Rows added: the aborted job still takes the beat and completes as ABORTED, and after reset the beat is stray.
     - ``top_framing_held_cases``

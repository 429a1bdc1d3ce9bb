"""Table mode of the iterative path, alone and beside min-sum, run by gen_cases.py."""

import itertools

import numpy as np

import acftxn
from acfmodel import bits, codes, minsum, table
from acftxn import parity
from acftxn import constants as k
from acftxn import script as op
from acftxn.outcome import channel_llrs, job_result
from acftxn.scenario import Image, Job
from context_cases import heavy_word, kmax_word, read_counters
from corner_cases import (RESET_MAP1, RESET_MAP3, _random_soft_job, _soft_layout, awgn_accept, expect, ok_at_load,
                          require, reset_profile_image, shortening_set, three_read_image)
from gen_cases import (HARD, HIGH_FIRST, LOW_FIRST, MINSUM, SOFT1, SOFT3, TABLE, Tags, awgn, odd_shortening, print_mix,
                       t_max)
from parity_cases import LARGE, MEDIUM, SMALL, in_turn, iterating, llr_after_taps, quiet, timed_sweep, word
from tracking_cases import DriftSlot, drift_demands, drift_run

# One channel LLR unit is a nat in table mode, so these maps are on that scale. A one-read word at
# the AWGN points below has a raw error rate of about 1e-2, about 4.6 nats.
TABLE_MAP1 = (5, -5)
TABLE_MAP3 = (9, 3, 3, -3, 3, -3, -3, -9)


def profile(sc, slot, code, shortening, policy=SOFT1, algorithm=TABLE, **fields):
    """A profile write and commit, in table mode unless told otherwise."""
    return sc.profile(slot, code, shortening, policy, algorithm=algorithm, **fields)


def degree_llrs(sc, slot, image, reads):
    """Channel LLRs of a job's soft stage on the slot's next bank, by degree, shortened degrees at +15."""
    bank = sc.gens[sc.bank_gen[slot][sc.admission[slot]]]
    c = codes.CODES[bank.code]
    length = c.n - bank.shortening
    stage = k.STAGE_SOFT3 if reads == 3 and bank.policy & SOFT3 else k.STAGE_SOFT1
    chan = channel_llrs(stage, bank, [read[:length] for read in image.reads], length)
    return bank, chan


def decoder_trace(bank, chan, algorithm):
    """The model's iterations of one soft stage with their trace."""
    trace = []
    if algorithm == TABLE:
        table.decode_table_batch(bank.code, bank.shortening, chan[None, :], bank.kmax, bank.lam, trace=trace)
    else:
        minsum.decode_fixed_batch(bank.code, bank.shortening, chan[None, :], bank.kmax, bank.tau, bank.lam,
                                  trace=trace)
    return trace


# AWGN words, bit-exact against the model. Slot plan: shortening (0, the first or the second chosen
# value), policy, reads, tau, lambda, one-read map, three-read map, thresholds. Table mode ignores
# tau, so the slots give it values that would change a min-sum result.
TABLE_AWGN_SLOTS = (
    (0, SOFT1, 1, 1, 4, TABLE_MAP1, None, LOW_FIRST),
    (0, HARD | SOFT1, 1, 8, 6, (4, -4), None, LOW_FIRST),
    (1, SOFT1, 1, 4, 8, TABLE_MAP1, None, LOW_FIRST),
    (2, HARD | SOFT1 | SOFT3, 1, 3, 4, RESET_MAP1, None, LOW_FIRST),
    (0, SOFT3, 3, 4, 4, None, TABLE_MAP3, LOW_FIRST),
    (0, HARD | SOFT3, 3, 2, 5, None, (10, 2, 4, -3, 5, -4, -5, -10), HIGH_FIRST),
    (1, SOFT3, 3, 7, 7, None, RESET_MAP3, HIGH_FIRST),
    (2, HARD | SOFT1 | SOFT3, 3, 4, 4, TABLE_MAP1, (8, 3, 3, -3, 3, -3, -3, -8), LOW_FIRST),
)


def table_awgn(sc, code, points, half=None):
    """The AWGN words of the min-sum tests in table mode, over the slots of TABLE_AWGN_SLOTS"""
    results = awgn(sc, code, points, half=half, slots=TABLE_AWGN_SLOTS, algorithm=TABLE)
    print_mix(sc.name, "one read", results[1])
    print_mix(sc.name, "three reads", results[3])


AWGN_POINTS = {
    SMALL: {(1, False): (2.5, 3.0), (1, True): (2.0, 2.5), (3, False): (2.0, 2.5), (3, True): (1.5, 2.0)},
    MEDIUM: {(1, False): (3.5, 4.0), (1, True): (3.0, 3.5), (3, False): (3.0, 3.5), (3, True): (2.5, 3.0)},
    LARGE: {(1, False): (4.0, 4.5), (1, True): (4.0, 4.25), (3, False): (3.5, 4.0), (3, True): (3.5, 3.75)},
}


def table_awgn_63(sc):
    table_awgn(sc, SMALL, AWGN_POINTS[SMALL])


def table_awgn_255(sc):
    table_awgn(sc, MEDIUM, AWGN_POINTS[MEDIUM])


# The (1023,813) run is sent in two halves, one test each
def table_awgn_1023_first_half(sc):
    table_awgn(sc, LARGE, AWGN_POINTS[LARGE], half=0)


def table_awgn_1023_second_half(sc):
    table_awgn(sc, LARGE, AWGN_POINTS[LARGE], half=1)


# Both algorithms in interleaved contexts. Each code has a min-sum and a table slot with SOFT1 at
# Kmax 8, and (1023,813) two more with HARD and SOFT3. Every round runs four jobs whose algorithms
# alternate, and the rounds follow each other without a wait, so both units keep finding a context
# of the other algorithm ready when a phase ends.
def interleaved(sc, contexts, rounds):
    tags = Tags()
    if contexts != k.CONTEXTS_RESET:
        sc.contexts(contexts, expect=0)
    sc.read(k.REG_CONTEXTS)
    lams = [int(x) for x in sc.rng.permutation(np.arange(1, 9))]
    layout = {}
    slot = 0
    for code, algorithm in itertools.product((LARGE, MEDIUM, SMALL), (MINSUM, TABLE)):
        maps = dict(map1=TABLE_MAP1, map3=TABLE_MAP3) if algorithm else dict(map1=RESET_MAP1, map3=RESET_MAP3)
        profile(sc, slot, code, 0, SOFT1, algorithm, kmax=8, tau=int(sc.rng.integers(2, 9)), lam=lams[slot], **maps)
        layout[code, algorithm, 1] = (slot, 0, 8)
        slot += 1
    for algorithm in (MINSUM, TABLE):
        shortening = odd_shortening(sc, LARGE)
        kmax = int(sc.rng.integers(5, 8))
        maps = dict(map1=TABLE_MAP1, map3=TABLE_MAP3) if algorithm else dict(map1=RESET_MAP1, map3=RESET_MAP3)
        profile(sc, slot, LARGE, shortening, HARD | SOFT3, algorithm, kmax=kmax, lam=lams[slot], **maps)
        layout[LARGE, algorithm, 3] = (slot, shortening, kmax)
        slot += 1
    sc.wait_idle()

    for count in range(rounds):
        stalls = [int(x) for x in sc.rng.choice([0, 10, 25, 50], 2)]
        sc.knobs(in_gap=0, out_stall=stalls[0], cpl_stall=stalls[1])
        first = int(sc.rng.integers(0, 2))
        codes_of_round = [int(x) for x in sc.rng.permutation([LARGE, MEDIUM, SMALL, LARGE])]
        for position, code in enumerate(codes_of_round):
            algorithm = (first + position) % 2
            reads = 3 if code == LARGE and sc.rng.random() < 0.4 else 1
            slot, shortening, kmax = layout[code, algorithm, reads]
            image = kmax_word(sc, slot, code, shortening, reads, kmax)
            sc.command(tags(), slot, reads=reads, image=image)
        if count % 6 == 5:
            sc.wait_idle()
    sc.wait_idle()
    read_counters(sc, range(slot))


def table_contexts_three(sc):
    interleaved(sc, 3, 18)


def table_contexts_two(sc):
    interleaved(sc, 2, 14)


# Commits that flip the algorithm of a busy slot at once. The stream is (1023,813) HARD DECODE
# without gaps, and every sixteenth job carries a pattern that HARD cannot correct, which both
# algorithms decode for all five iterations to different results (status or corrected count), so its
# completion shows which bank it was decoded with. Its soft stage takes as long in either bank, so
# the commit windows carry the same work as the stretch without commits.
def algorithm_split(sc, profiles, code, weights):
    c = codes.CODES[code]
    for _ in range(400):
        codeword = sc.codeword(code, 0)
        trial = Image(-1, codeword, [sc.pattern(c.n, int(sc.rng.choice(weights)))] + [np.zeros_like(codeword)] * 2)
        results = [job_result(Job(-1, 0, 0, 0, 1, k.OP_DECODE, trial), bank, False, trial) for bank in profiles]
        keys = {(r.status, r.iterations, r.corrected) for r in results}
        full = all(r.iterations == bank.kmax for r, bank in zip(results, profiles))
        if results[0].path == k.PATH_SOFT_AFTER_HARD and full and len(keys) == 2:
            return sc.image(trial.codeword, trial.errors[:1])
    raise acftxn.ScenarioError(f"{sc.name}: no word that the two algorithms decode apart")


def table_commit_traffic(sc):
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    slot, code = 0, LARGE
    c = codes.CODES[code]
    algorithms = (TABLE, MINSUM)
    banks = []
    for algorithm in (MINSUM, TABLE):
        profile(sc, slot, code, 0, HARD | SOFT1, algorithm, kmax=5, map1=TABLE_MAP1)
        sc.wait_idle()
        banks.append(sc.gens[sc.bank_gen[slot][sc.admission[slot]]])
    profile(sc, slot, code, 0, HARD | SOFT1, MINSUM, kmax=5, map1=TABLE_MAP1)
    sc.wait_idle()
    tags = Tags()
    jobs = []
    last = {}
    soft_weights = range(c.j1 // 2 + 5, c.j1 // 2 + 10)

    def stream(count, hold_last=False):
        for index in range(count):
            hold = hold_last and index == count - 1
            soft = len(jobs) % 16 == 15
            if soft:
                image = algorithm_split(sc, banks, code, soft_weights)
            else:
                image = sc.decode_image(code, 0, [int(sc.rng.integers(0, t_max(code) + 1))])
            jobs.append(sc.command(tags(), slot, image=image, send=not hold))
            last[soft] = jobs[-1]
        return jobs[-1]

    def stage(round_index):
        profile(sc, slot, code, 0, HARD | SOFT1, algorithms[round_index % 2], commit=False, kmax=5, map1=TABLE_MAP1)

    # Hard and soft jobs complete in their own paths, so a commit that must flip at once waits for the
    # last job of each path that may hold the bank it overwrites
    def wait_for(anchors):
        for anchor in anchors:
            sc.wait_cpl(anchor)

    warm_up, baseline, window, chunk = 32, 96, 48, 80
    stream(warm_up + baseline + chunk)
    sc.lost_window(op.WINDOW_BASELINE, jobs[warm_up], jobs[warm_up + baseline - 1])
    first = warm_up + baseline
    anchors = [jobs[max(i for i in range(first) if i % 16 != 15)], jobs[max(i for i in range(first) if i % 16 == 15)]]
    for round_index in range(4):
        stage(round_index)
        wait_for(anchors)
        flips = sc.events.count(("flip", slot))
        sc.commit(slot)
        require(sc.events.count(("flip", slot)) == flips + 1, "an immediate commit did not flip at once")
        sc.lost_window(op.WINDOW_IMMEDIATE, jobs[first], jobs[first + window - 1])
        anchors = list(last.values())
        first = len(jobs)
        stream(chunk)

    # A second commit before the drain holds the slot until the held job's bank has drained
    held = stream(48, hold_last=True)
    wait_for(anchors)
    sc.wait_cmd(held)
    stage(0)
    sc.commit(slot)
    stage(1)
    sc.commit(slot)
    require(sc.pending[slot] is not None, "the second commit did not wait for the drain")
    sc.check_pending(slot, True)
    stream(48)
    sc.wait_idle()
    sc.lost_check()
    require(not any(job.tag_uncertain for job in jobs), "a tag came back while its owner may be live")
    sc.read(k.REG_COMMIT_STATUS)
    sc.read(k.live_addr(slot))
    sc.read_counters(slot)


# A map entry of 0 on the three-read index 1 (read 0 gave 1, reads 1 and 2 gave 0), which reads
# placed low first never produce, so only the positions we pick have a channel LLR of 0
ZERO_MAP3 = (9, 0, 3, -3, 3, -3, -3, -9)
ZERO_INDEX_READS = (1, 0, 0)


def zero_llr_image(sc, code, shortening, zeros, weak):
    """Three reads of a codeword, reliable everywhere except weak positions with a wrong weak
    decision (index 5 for a 0, index 4 for a 1) and the degrees in zeros (index 1, LLR 0)."""
    c = codes.CODES[code]
    length = c.n - shortening
    codeword = sc.codeword(code, shortening)
    reads = [codeword.copy() for _ in range(3)]
    for wire in sc.rng.choice(length, weak, replace=False):
        pattern = (0, 0, 1) if codeword[wire] else (1, 0, 1)
        for read in range(3):
            reads[read][wire] = pattern[read]
    for degree in zeros:
        wire = length - 1 - degree
        for read in range(3):
            reads[read][wire] = ZERO_INDEX_READS[read]
    return three_read_image(sc, codeword, reads)


def zero_lines(code, zeros):
    """Lines by the count of zero positions they hold."""
    c = codes.CODES[code]
    held = {}
    for degree in zeros:
        for line in c.point_lines[degree]:
            held[int(line)] = held.get(int(line), 0) + 1
    return held


def table_zero_llr(sc):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    tags = Tags()
    for code in (SMALL, MEDIUM, LARGE):
        c = codes.CODES[code]
        sc.wait_idle()
        for slot, shortening in enumerate((0, odd_shortening(sc, code))):
            profile(sc, slot, code, shortening, SOFT3, kmax=8, lam=int(sc.rng.integers(3, 9)), map3=ZERO_MAP3)
        for slot in (0, 1):
            bank = sc.gens[sc.bank_gen[slot][sc.admission[slot]]]
            length = c.n - bank.shortening
            kept = 0
            for _ in range(200):
                # Two points of one line: that line holds two LLRs of 0 and the other lines through
                # either point hold one
                line = int(sc.rng.integers(0, c.n))
                zeros = [int(p) for p in sc.rng.choice(c.line_points[line], 2, replace=False)]
                if any(degree >= length for degree in zeros):
                    continue
                held = zero_lines(code, zeros)
                image = zero_llr_image(sc, code, bank.shortening, zeros, int(sc.rng.integers(1, c.q // 2 + 2)))
                result = sc.predict(slot, image, 3)
                if not (result.soft and result.iterations >= 1):
                    continue
                _, chan = degree_llrs(sc, slot, image, 3)
                trace = decoder_trace(bank, chan, TABLE)
                values = np.asarray(trace[0]["line_value"]).reshape(-1)
                require(all(values[u] == 0 for u in held), f"{sc.name}: a line holding an LLR of 0 has a nonzero value")
                sc.command(tags(), slot, reads=3, image=image)
                kept += 1
                if kept == 6:
                    break
            require(kept == 6, f"{sc.name}: too few words with lines that hold LLRs of 0 on slot {slot}")
        sc.wait_idle()
        read_counters(sc, (0, 1))


# Maximum shortening with errors only in parity. Table mode must decode these words as the
# floating-point Table I does, status and whole word. Near the decoding limit the two can part
# through rounding alone, so such words are counted and left out, and more than one in ten fails
# the test: with F above 0 at the largest channel LLR, shortened positions would lose their full
# confidence and far more words would part.
def table_max_shortening(sc):
    sc.knobs(in_gap=5, out_stall=10, cpl_stall=10)
    tags = Tags()
    for code in (SMALL, MEDIUM, LARGE):
        c = codes.CODES[code]
        shortening = c.k - 1
        length = c.n - shortening
        sc.wait_idle()
        plan = ((0, SOFT1, 1, 4), (1, SOFT3, 3, 6), (2, HARD | SOFT3, 3, 8), (3, SOFT1, 1, 2))
        for slot, policy, _, lam in plan:
            profile(sc, slot, code, shortening, policy, kmax=8, lam=lam, map1=TABLE_MAP1, map3=TABLE_MAP3)
        for slot, policy, reads, lam in plan:
            bank = sc.gens[sc.bank_gen[slot][sc.admission[slot]]]
            low = t_max(code) + 1 if policy & HARD else 1
            high = low + max(1, length // 10)
            drawn = parted = kept = 0
            while kept < 5 and drawn < 400:
                codeword = sc.codeword(code, shortening)
                weight = int(sc.rng.integers(low, high + 1))
                errors = [sc.pattern(length, weight, region=range(1, length)) for _ in range(reads)]
                if reads == 3:
                    errors[1] = errors[0] & sc.pattern(length, length // 2, region=range(1, length))
                    errors[2] = np.zeros(length, dtype=np.uint8)
                trial = Image(-1, codeword, errors + [np.zeros(length, dtype=np.uint8)] * (3 - reads))
                result = sc.predict(slot, trial, reads)
                if not (result.soft and result.iterations >= 1):
                    continue
                drawn += 1
                _, chan = degree_llrs(sc, slot, trial, reads)
                fixed, _, fixed_ok = table.decode_table(code, shortening, chan, bank.kmax, bank.lam)
                exact, _, exact_ok = minsum.decode_float(code, shortening, chan.astype(np.float64), bank.kmax,
                                                         bank.lam / 8.0)
                require(fixed_ok == (result.status == k.OK), f"{sc.name}: the job model and the table decoder differ")
                if fixed_ok != exact_ok or (fixed_ok and not np.array_equal(fixed, exact)):
                    parted += 1
                    continue
                if fixed_ok:
                    sc.command(tags(), slot, reads=reads, image=sc.image(codeword, errors))
                    kept += 1
            require(kept == 5, f"{sc.name}: too few maximally shortened words that table mode corrects on slot {slot}")
            require(parted * 10 <= drawn, f"{sc.name}: table mode and the float Table I part on {parted} of {drawn} "
                                          f"maximally shortened words on slot {slot}")
            print(f"MAX_SHORTENING code={code} slot={slot} drawn={drawn} parted={parted}")
        sc.wait_idle()
        read_counters(sc, range(len(plan)))


# A received word that is already a codeword, in table mode
def table_already_codeword(sc):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    tags = Tags()
    for code in (SMALL, MEDIUM, LARGE):
        c = codes.CODES[code]
        short = shortening_set(sc, code)
        sc.wait_idle()
        for index, shortening in enumerate(short):
            profile(sc, index, code, shortening, SOFT1, map1=TABLE_MAP1)
            profile(sc, 3 + index, code, shortening, SOFT3, map3=TABLE_MAP3)
        for slot in range(6):
            shortening = short[slot % 3]
            reads = 3 if slot >= 3 else 1
            stage = k.STAGE_SOFT3 if reads == 3 else k.STAGE_SOFT1
            for codeword in (sc.codeword(code, shortening), np.zeros(c.n - shortening, dtype=np.uint8)):
                image = three_read_image(sc, codeword, [codeword] * 3) if reads == 3 else sc.image(codeword)
                expect(sc, slot, image, reads, ok_at_load(stage), "OK after 0 iterations")
                sc.command(tags(), slot, reads=reads, image=image)
        sc.wait_idle()
        for slot in range(6):
            sc.read(k.histogram_addr(slot, 0))
            sc.read(k.corrected_addr(slot))


# Kmax exhausted in table mode: UNCORRECTABLE with read 0 after exactly Kmax iterations
def table_kmax_exhaust(sc):
    sc.knobs(in_gap=10, out_stall=15, cpl_stall=15)
    tags = Tags()
    points = {SMALL: (1.5, 2.0, 2.5, 1.0), MEDIUM: (2.5, 3.0, 2.0, 1.5), LARGE: (3.0, 3.5, 2.5, 2.0)}
    plan = ((0, SMALL, 0, SOFT1, 1), (1, MEDIUM, 37, SOFT1 | SOFT3, 1), (2, MEDIUM, 0, HARD | SOFT1, 1),
            (3, MEDIUM, 120, SOFT3, 3), (4, LARGE, 0, SOFT1 | SOFT3, 1), (5, LARGE, 401, HARD | SOFT3, 3))
    for kmax in (1, 8):
        sc.wait_idle()
        for slot, code, shortening, policy, _ in plan:
            profile(sc, slot, code, shortening, policy, kmax=kmax, map1=TABLE_MAP1, map3=TABLE_MAP3)
        for slot, code, shortening, policy, reads in plan:
            c = codes.CODES[code]
            retry = int(bool(policy & SOFT3) and reads == 1)

            def exhausted(r, kmax=kmax, retry=retry):
                return r.status == k.UNCORRECTABLE and r.soft and r.iterations == kmax and r.retry == retry

            sc.command(tags(), slot, reads=reads, image=heavy_word(sc, slot, code, kmax, shortening, reads))
            image, result = awgn_accept(sc, slot, code, shortening, points[code], exhausted, reads=reads)
            require(result.words == bits.pack(image.reads[0][: c.k - shortening]),
                    "an UNCORRECTABLE word returns read 0")
            sc.command(tags(), slot, reads=reads, image=image)
        sc.wait_idle()
        for slot in range(len(plan)):
            sc.read(k.uncorrectable_addr(slot))
            sc.read(k.histogram_addr(slot, kmax))


# An abort of a table-mode codeword while a min-sum one iterates beside it, in both orders. The
# (63,45) sweep takes every offset, so that the cycles just before a first output beat are met.
def abort_beside_minsum(sc, code, offsets, stall):
    tags = Tags()
    profile(sc, 0, code, 0, SOFT1, TABLE, kmax=5, map1=TABLE_MAP1)
    profile(sc, 1, code, 0, SOFT1, MINSUM, kmax=5, map1=RESET_MAP1)
    sc.wait_idle()
    sc.knobs(in_gap=stall, out_stall=stall, cpl_stall=stall)
    points = {SMALL: (2.5, 2.0, 3.0), LARGE: (3.5, 4.0, 3.0)}[code]

    def full_run(r):
        return r.soft and r.iterations == 5

    for count, offset in enumerate(offsets):
        table_image, _ = awgn_accept(sc, 0, code, 0, points, full_run)
        minsum_image, _ = awgn_accept(sc, 1, code, 0, points, full_run)
        order = ((0, table_image), (1, minsum_image))
        if count % 2:
            order = order[::-1]
        jobs = {slot: sc.command(tags(), slot, image=image, passes=False, send=False) for slot, image in order}
        for slot, _ in order:
            sc.passes(jobs[slot])
        sc.send()
        sc.wait_cmd(jobs[order[1][0]])
        sc.delay(offset)
        sc.abort(jobs[0].tag)
        sc.wait_idle()
    sc.read(k.REG_IRQ_STATUS)


def table_abort_interleaved_63(sc):
    abort_beside_minsum(sc, SMALL, range(0, 330), 0)


def table_abort_interleaved_1023(sc):
    abort_beside_minsum(sc, LARGE, range(0, 1250, 10), 20)


# State parity in table mode. A working LLR flipped after the last line tap of its phase is
# rewritten by the bit phase, which reads no working LLR, and is never found.
def table_parity_after_taps(sc):
    llr_after_taps(sc, TABLE, TABLE_MAP1)


def ring_step(n, position):
    """The step of a phase that serves a position (or line)."""
    return (n - position) // 16


def ring_slot(n, position, step):
    """The slot that holds a position while the ring serves a step."""
    return (position - (n - 15 - 16 * step)) % n


def parity_bit(value):
    return bin(value & 0x7F).count("1") & 1


def between_taps(sc, slot, code, algorithm, tags):
    """A lone job whose working LLR of 0 at some position j, after its first bit phase, is replaced
    by +32 with the parity of 0 while the second line phase runs: after line j's tap 0 has read it
    and before a later line through j reads it. Returns the job, or None when the word has no such
    position."""
    bank = sc.gens[sc.bank_gen[slot][sc.admission[slot]]]
    c = codes.CODES[code]
    steps = (c.n + 1) // 16
    image = word(sc, slot, code, iterating(2), "two or more iterations")
    _, chan = degree_llrs(sc, slot, image, 1)
    trace = decoder_trace(bank, chan, algorithm)
    working = np.asarray(trace[0]["llr_out"]).reshape(-1)
    candidates = []
    for position in np.flatnonzero(working == 0):
        own = ring_step(c.n, int(position))
        later = max(ring_step(c.n, int(line)) for line in c.point_lines[position][1:])
        if later - own >= 4:
            candidates.append((int(position), own, later))
    if not candidates:
        return None
    position, own, later = candidates[int(sc.rng.integers(0, len(candidates)))]
    step = int(sc.rng.integers(own + 2, later - 1))
    quiet(sc)
    job = sc.command(tags(), slot, image=image)
    value = 32 | parity_bit(0) << 8
    sc.steps.append([op.FORCE_LLR, 0, ring_slot(c.n, position, step), value, steps + step, 0])
    sc.state_hit(job, parity.Injection(parity.LLR, 0, position, parity.NEXT_WRITE, 0))
    return job


def table_parity_between_taps(sc):
    sc.knobs(in_gap=0, out_stall=5, cpl_stall=5)
    tags = Tags()
    for slot, code in ((0, LARGE), (1, MEDIUM)):
        profile(sc, slot, code, 0, SOFT1, kmax=8, lam=1, map1=TABLE_MAP1)
        kept = 0
        for _ in range(40):
            if between_taps(sc, slot, code, TABLE, tags) is not None:
                kept += 1
                if kept == 3:
                    break
        require(kept == 3, f"{sc.name}: too few words with a working LLR of 0 after the first bit phase")
        quiet(sc)
        sc.read_state(slot)


# Soft traffic of both algorithms on every slot, one slot changing its algorithm after each burst
def table_mixed_traffic(sc):
    tags = Tags()
    layout = _soft_layout(sc)
    algorithms = [int(x) for x in sc.rng.permutation([MINSUM, TABLE] * (k.NUM_SLOTS // 2))]
    for slot, (code, shortening, policy) in enumerate(layout):
        maps = dict(map1=TABLE_MAP1, map3=TABLE_MAP3) if algorithms[slot] else dict(map1=RESET_MAP1, map3=RESET_MAP3)
        profile(sc, slot, code, shortening, policy, algorithms[slot], kmax=int(sc.rng.integers(1, 9)), **maps)
    sc.wait_idle()
    for round_index in range(8):
        stall = int(sc.rng.choice([0, 20, 50, 80]))
        sc.knobs(in_gap=int(sc.rng.integers(0, 30)), out_stall=stall, cpl_stall=stall,
                 cmd_gap=int(sc.rng.integers(0, 20)))
        for _ in range(int(sc.rng.integers(6, 14))):
            _random_soft_job(sc, tags(), layout)
        slot = round_index % k.NUM_SLOTS
        sc.wait_idle()
        algorithms[slot] ^= 1
        code, shortening, policy = layout[slot]
        profile(sc, slot, code, shortening, policy, algorithms[slot], kmax=int(sc.rng.integers(1, 9)),
                lam=int(sc.rng.integers(2, 9)))
    for _ in range(16):
        _random_soft_job(sc, tags(), layout)
    sc.wait_idle()
    for slot in range(k.NUM_SLOTS):
        sc.read_counters(slot)
    sc.read(k.REG_IRQ_STATUS)


# Read-threshold tracking of table-mode slots, as track_drift_soft
def table_track_drift(sc):
    jobs = 100
    policy = HARD | SOFT1 | SOFT3
    specs = [DriftSlot(1, MEDIUM, 40.0, 6, policy, 0.4, algorithm=TABLE),
             DriftSlot(2, LARGE, 44.0, 12, policy, 0.4, algorithm=TABLE)]
    drift_run(sc, specs, jobs, 4, 3.5, drift_demands(jobs, 3, -1))


# Resets while table-mode jobs iterate in the three contexts and a fourth loads, each followed by an
# APB read, a command and its first beat in the first cycle after reset
RESET_LOAD_HOLD = 440


def table_reset_traffic(sc):
    sc.knobs(in_gap=10, out_stall=20, cpl_stall=20)
    tags = Tags()
    for round_index in range(4):
        layout = _soft_layout(sc)
        layout[0] = [LARGE, 0, SOFT1]
        for slot, (code, shortening, policy) in enumerate(layout):
            algorithm = TABLE if slot == 0 else int(sc.rng.integers(0, 2))
            profile(sc, slot, code, shortening, policy, algorithm, kmax=8 if slot == 0 else 5, map1=TABLE_MAP1,
                    map3=TABLE_MAP3)
        sc.write(k.REG_IRQ_ENABLE, k.IRQ_MASK)
        for index in range(4):
            image, _ = awgn_accept(sc, 0, LARGE, 0, (3.5, 3.0, 4.0), lambda r: r.soft and r.iterations == 8)
            sc.command(tags(), 0, image=image, send=index < 3)
        sc.wait_input()
        sc.delay(RESET_LOAD_HOLD)
        sc.send()
        sc.wait_input()
        for _ in range(int(sc.rng.integers(4, 10))):
            _random_soft_job(sc, tags(), layout)
        sc.delay(8 + 17 * round_index + int(sc.rng.integers(0, 6)))

        reads = 1 if round_index % 2 == 0 else 3
        cycles = 1 if round_index % 2 == 0 else int(sc.rng.integers(2, 7))
        read_addr = (k.REG_ID, k.staging_addr(0, 0), k.REG_STATUS, k.REG_CONTEXTS)[round_index]
        sc.reset(cycles=cycles, first_read=read_addr, first_beat=True,
                 first_job_args=dict(tag=tags(), slot=1, reads=reads, opcode=k.OP_DECODE,
                                     image=reset_profile_image(sc, reads)))
        sc.wait_idle()
        sc.read(k.staging_addr(0, 0))
        sc.read(k.REG_STATUS)
        sc.read(k.corrected_addr(1))
        sc.read(k.REG_IRQ_ENABLE)

    # The reset profile is min-sum, and table mode works again after a new commit
    profile(sc, 0, LARGE, 0, SOFT1, kmax=8, map1=TABLE_MAP1)
    for _ in range(4):
        image, _ = awgn_accept(sc, 0, LARGE, 0, (4.0, 3.5), lambda r: r.soft and r.iterations >= 2)
        sc.command(tags(), 0, image=image)
    sc.wait_idle()


# Figures in table mode, checked against the same limits as min-sum
def table_iterative_run(sc, contexts, limit, count=200):
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    sc.contexts(contexts, expect=0)
    profile(sc, 0, LARGE, 0, SOFT1, kmax=5, map1=TABLE_MAP1)
    sc.wait_idle()
    jobs = []
    results = []
    for tag in range(count):
        image, result = awgn_accept(sc, 0, LARGE, 0, (4.0, 3.75, 3.5), lambda r: r.soft and r.iterations == 5)
        jobs.append(sc.command(tag, 0, image=image))
        results.append(result)
    sc.wait_idle()
    sc.iterative_throughput(jobs[0], jobs[-1], 5, limit)
    sc.steps[-1][5] |= TABLE << 4
    print_mix(sc.name, "SOFT1 table", results)


def table_iterative_throughput(sc):
    table_iterative_run(sc, 3, 340)


def table_iterative_throughput_two(sc):
    table_iterative_run(sc, 2, 400)


def table_lone_latency(sc):
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    policies = (HARD | SOFT1, SOFT1, HARD | SOFT3, SOFT3)
    runs = []
    for kmax, limit in ((5, 1000), (8, 0)):
        for policy in policies:
            slot = len(runs)
            profile(sc, slot, LARGE, 0, policy, kmax=kmax, map1=TABLE_MAP1, map3=TABLE_MAP3)
            runs.append((slot, policy, kmax, limit))
    sc.wait_idle()
    tags = Tags()
    results = []
    for slot, policy, kmax, limit in runs:
        reads = 3 if policy & SOFT3 else 1
        points = (4.0, 3.75, 3.5) if reads == 1 else (3.5, 3.25, 3.0)
        image, result = awgn_accept(sc, slot, LARGE, 0, points,
                                    lambda r, kmax=kmax: r.soft and r.iterations == kmax, reads=reads)
        job = sc.command(tags(), slot, reads=reads, image=image)
        sc.wait_idle()
        sc.latency(job, policy, kmax, limit)
        sc.steps[-1][5] = TABLE
        results.append(result)
    print_mix(sc.name, "lone table", results)


# A few (63,45) table-mode jobs, short enough for the synthesized netlist. The middle job is min-sum
# and loads while the first iterates, so both units switch algorithm between phases, and the last
# job fails all eight iterations alone.
def table_short(sc):
    sc.knobs(in_gap=0, out_stall=10, cpl_stall=10)
    tags = Tags()
    profile(sc, 0, SMALL, 0, SOFT1, kmax=8, map1=TABLE_MAP1)
    profile(sc, 1, SMALL, 0, SOFT1, MINSUM, kmax=8, map1=RESET_MAP1)
    sc.wait_idle()
    points = AWGN_POINTS[SMALL][1, False]
    plan = ((0, iterating(3)), (1, iterating(2)), (0, iterating(1)))
    images = [awgn_accept(sc, slot, SMALL, 0, points, accept)[0] for slot, accept in plan]
    in_turn(*[sc.command(tags(), slot, image=image) for (slot, _), image in zip(plan, images)])
    sc.wait_idle()
    sc.command(tags(), 0, image=heavy_word(sc, 0, SMALL, 8))
    sc.wait_idle()
    read_counters(sc, (0, 1))


CASES = {
    "table_awgn_63": table_awgn_63,
    "table_awgn_255": table_awgn_255,
    "table_awgn_1023_first_half": table_awgn_1023_first_half,
    "table_awgn_1023_second_half": table_awgn_1023_second_half,
    "table_contexts_three": table_contexts_three,
    "table_contexts_two": table_contexts_two,
    "table_commit_traffic": table_commit_traffic,
    "table_zero_llr": table_zero_llr,
    "table_max_shortening": table_max_shortening,
    "table_already_codeword": table_already_codeword,
    "table_kmax_exhaust": table_kmax_exhaust,
    "table_abort_interleaved_63": table_abort_interleaved_63,
    "table_abort_interleaved_1023": table_abort_interleaved_1023,
    "table_parity_after_taps": table_parity_after_taps,
    "table_parity_between_taps": table_parity_between_taps,
    "table_mixed_traffic": table_mixed_traffic,
    "table_track_drift": table_track_drift,
    "table_reset_traffic": table_reset_traffic,
    "table_iterative_throughput": table_iterative_throughput,
    "table_iterative_throughput_two": table_iterative_throughput_two,
    "table_lone_latency": table_lone_latency,
    "table_short": table_short,
}

COVER = {
    "table_abort_interleaved_63": 0x06,
    "table_parity_after_taps": parity.COVER_STATE_HEALED,
}

# Cover points of the bound checkers that a test must reach. Streams of soft jobs keep a context ready
# for each unit, so phases follow each other with no gap.
CHECKER_COVER = {
    "table_awgn_63": "line_start_table",
    "table_awgn_255": "line_start_table",
    "table_contexts_three": "three_iterating,line_start_no_gap,bit_start_no_gap,c_vnu_pack_next_job,"
                            "acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,c_back_to_back_code,"
                            "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,c_back_to_back_scale,"
                            "acf_syn_chk.c_back_to_back",
    "table_contexts_two": "line_start_no_gap,bit_start_no_gap,c_vnu_pack_next_job,acf_mem_rings_chk.c_back_to_back,"
                          "c_back_to_back_context,c_back_to_back_code,c_line_back_to_back,c_bit_back_to_back,"
                          "c_back_to_back_job,c_back_to_back_scale,acf_syn_chk.c_back_to_back",
    "table_iterative_throughput": "c_vnu_pack_next_job,acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,"
                                  "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,"
                                  "acf_syn_chk.c_back_to_back",
    "table_iterative_throughput_two": "c_vnu_pack_next_job,acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,"
                                      "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,"
                                      "acf_syn_chk.c_back_to_back",
    "table_parity_between_taps": "restart_taken,table_restart,c_report_llr",
    "table_reset_traffic": "reset_iterate_load",
    "table_short": "three_iterating",
}

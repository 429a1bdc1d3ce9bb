"""Soft-path corner cases and the hard decoder's weight limit, run by gen_cases.py."""

import contextlib
import itertools

import numpy as np

import acftxn
import gen_cases
from acfmodel import bits, codes, minsum, table
from acftxn import channel
from acftxn import constants as k
from acftxn.outcome import job_result
from acftxn.profile import RESET
from acftxn.scenario import Image, Job
from gen_cases import HARD, SOFT1, SOFT3, Tags, odd_shortening, t_max

OK = k.OK
UNCORRECTABLE = k.UNCORRECTABLE
RESET_MAP1 = (6, -6)
RESET_MAP3 = (12, 4, 4, -4, 4, -4, -4, -12)

# Three-read map with a distinct magnitude per pattern, so that a tie on a line is one we place
TIE_MAP3 = (14, 3, 9, -6, 6, -9, -3, -14)
TIE_WEAK = {0: (1, 0, 0), 1: (0, 1, 1)}
TIE_NOISE = {0: ((0, 1, 0), (0, 0, 1)), 1: ((1, 1, 0), (1, 0, 1))}


def require(condition, message):
    if not condition:
        raise acftxn.ScenarioError(message)


def expect(sc, slot, image, reads, check, what):
    """The model's result for image on slot, which must be the kind of case the test needs."""
    result = sc.predict(slot, image, reads)
    require(check(result), f"{sc.name}: the model does not give {what} (status {result.status}, "
                           f"stage {result.stage}, iterations {result.iterations})")
    return result


def info_words(code, shortening, codeword):
    return bits.pack(codeword[: codes.CODES[code].k - shortening])


def three_read_image(sc, codeword, reads):
    return sc.image(codeword, [codeword ^ read for read in reads])


def shortening_set(sc, code):
    c = codes.CODES[code]
    return (0, odd_shortening(sc, code), c.k - 1)


FALLBACK_POINTS = (2.0, 1.5, 1.0, 0.5, 0.0)


def awgn_accept(sc, slot, code, shortening, points, accept, reads=1, thresholds=gen_cases.LOW_FIRST):
    """pick_awgn over a list of Eb/N0 points, then lower ones, the first that yields a wanted word."""
    for ebn0 in tuple(points) + FALLBACK_POINTS:
        try:
            return sc.pick_awgn(slot, code, shortening, ebn0, accept, reads=reads, thresholds=thresholds,
                                tries=300)
        except acftxn.ScenarioError:
            continue
    raise acftxn.ScenarioError(f"{sc.name}: no AWGN word at {points} dB for code {code} s={shortening}")


# Soft staging at iteration 0
def ok_at_load(stage):
    return lambda r: r.status == OK and r.stage == stage and r.iterations == 0


def soft_already_codeword(sc):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    tags = Tags()
    for code in (0, 1, 2):
        c = codes.CODES[code]
        short = shortening_set(sc, code)
        sc.wait_idle()
        for index, shortening in enumerate(short):
            sc.profile(index, code, shortening, SOFT1, map1=RESET_MAP1)
            sc.profile(3 + index, code, shortening, SOFT3, map3=RESET_MAP3)
        sc.profile(6, code, short[1], HARD | SOFT3, map3=RESET_MAP3)
        sc.profile(7, code, 0, SOFT1, map1=(5, -9))

        # One read that is a codeword
        for slot in (0, 1, 2, 7):
            shortening = short[slot] if slot < 3 else 0
            length = c.n - shortening
            for codeword in (sc.codeword(code, shortening), np.zeros(length, dtype=np.uint8),
                             sc.codeword(code, shortening)):
                image = sc.image(codeword)
                expect(sc, slot, image, 1, ok_at_load(k.STAGE_SOFT1), "SOFT1 OK after 0 iterations")
                sc.command(tags(), slot, image=image)

        # Three reads that agree on a codeword
        for slot in (3, 4, 5):
            shortening = short[slot - 3]
            codeword = sc.codeword(code, shortening)
            image = three_read_image(sc, codeword, [codeword] * 3)
            expect(sc, slot, image, 3, ok_at_load(k.STAGE_SOFT3), "SOFT3 OK after 0 iterations")
            sc.command(tags(), slot, reads=3, image=image)

        # Reads 1 and 2 outvote the errors of read 0 (and a few of read 1), so the LLR signs are
        # right although read 0 is far from a codeword
        for slot in (3, 4, 5, 6):
            shortening = short[slot - 3] if slot < 6 else short[1]
            length = c.n - shortening
            for _ in range(100):
                codeword = sc.codeword(code, shortening)
                weight = min(length - 1, c.j1 + int(sc.rng.integers(0, c.q)))
                positions = sc.rng.permutation(length)
                read0 = codeword.copy()
                read0[positions[:weight]] ^= 1
                read1 = codeword.copy()
                read1[positions[weight: weight + min(3, length - weight)]] ^= 1
                image = three_read_image(sc, codeword, [read0, read1, codeword])
                result = sc.predict(slot, image, 3)
                # On the HARD+SOFT3 slot, read 0 must also defeat the majority-logic decoder
                if slot != 6 or result.path == k.PATH_SOFT_AFTER_HARD:
                    break
            require(ok_at_load(k.STAGE_SOFT3)(result) and result.corrected == weight,
                    "reads 1 and 2 must give a codeword at load that differs from read 0 in its errors")
            sc.command(tags(), slot, reads=3, image=image)
        sc.wait_idle()
        for slot in range(8):
            sc.read(k.histogram_addr(slot, 0))
            sc.read(k.corrected_addr(slot))


# Kmax exhausted
def soft_kmax_exhaust(sc):
    sc.knobs(in_gap=10, out_stall=15, cpl_stall=15)
    tags = Tags()
    points = {0: (1.5, 2.0, 2.5, 1.0), 1: (2.5, 3.0, 2.0, 1.5), 2: (3.0, 3.5, 2.5, 2.0)}
    for kmax in (1, 8):
        sc.wait_idle()
        plan = (
            (0, 1, 0, SOFT1, 1),
            (1, 1, 37, SOFT1 | SOFT3, 1),
            (2, 1, 0, HARD | SOFT1, 1),
            (3, 1, 120, SOFT3, 3),
            (4, 1, 11, HARD | SOFT3, 3),
            (5, 0, 0, SOFT1, 1),
            (6, 2, 0, SOFT1 | SOFT3, 1),
            (7, 2, 401, HARD | SOFT3, 3),
        )
        for slot, code, shortening, policy, _ in plan:
            sc.profile(slot, code, shortening, policy, kmax=kmax, map1=RESET_MAP1, map3=RESET_MAP3)
        for slot, code, shortening, policy, reads in plan:
            c = codes.CODES[code]
            retry = int(bool(policy & SOFT3) and reads == 1)

            def exhausted(r, kmax=kmax, retry=retry):
                return r.status == UNCORRECTABLE and r.soft and r.iterations == kmax and r.retry == retry

            # A word with a quarter of its bits wrong in every read, and words from the channel
            # that fail exactly at Kmax
            length = c.n - shortening
            for _ in range(200):
                codeword = sc.codeword(code, shortening)
                error = sc.pattern(length, length // 4)
                heavy = sc.image(codeword, [error] * reads)
                if exhausted(sc.predict(slot, heavy, reads)):
                    break
            expect(sc, slot, heavy, reads, exhausted, f"UNCORRECTABLE after {kmax} iterations")
            sc.command(tags(), slot, reads=reads, image=heavy)
            for _ in range(2):
                image, result = awgn_accept(sc, slot, code, shortening, points[code], exhausted, reads=reads)
                require(result.words == bits.pack(image.reads[0][: c.k - shortening]),
                        "an UNCORRECTABLE word returns read 0")
                sc.command(tags(), slot, reads=reads, image=image)
        sc.wait_idle()
        for slot in range(8):
            sc.read(k.uncorrectable_addr(slot))
            sc.read(k.histogram_addr(slot, kmax))
        sc.read(k.REG_IRQ_STATUS)

    # Kmax 1 stops a word that a second iteration would have corrected
    sc.wait_idle()
    sc.profile(0, 1, 0, SOFT1, kmax=1, map1=RESET_MAP1)
    sc.profile(1, 1, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    found = 0
    for _ in range(4000):
        trial = sc.awgn_image(1, 0, 3.5, register=False)
        first = sc.predict(0, trial, 1)
        later = sc.predict(1, trial, 1)
        if first.status == UNCORRECTABLE and first.iterations == 1 and later.status == OK and later.iterations >= 2:
            image = sc.image(trial.codeword, trial.errors[:1])
            sc.command(tags(), 0, image=image)
            sc.command(tags(), 1, image=image)
            found += 1
            if found == 4:
                break
    require(found == 4, "no words that a second iteration corrects")
    sc.wait_idle()
    sc.read(k.histogram_addr(0, 1))


# Abort of one of two interleaved soft jobs. Each row of the plan is a test of its own, and the
# long (1023,813) row runs in two halves of its offsets.
ABORT_PLAN = (
    (0, 0, 0, SOFT1, 1, range(0, 330), 0),
    (1, 1, 17, SOFT1, 1, range(0, 560), 0),
    (2, 1, 0, SOFT3, 3, range(0, 620, 3), 20),
    (3, 2, 0, SOFT1, 1, range(0, 1250, 4), 0),
    (4, 2, 300, HARD | SOFT1, 1, range(0, 1250, 11), 20),
)
ABORT_POINTS = {0: (2.5, 2.0, 3.0), 1: (3.0, 3.5, 2.5), 2: (3.5, 4.0, 3.0)}


def abort_interleaved(sc, row, first=0, last=None):
    tags = Tags()
    slot, code, shortening, policy, reads, offsets, stall = ABORT_PLAN[row]
    sc.profile(slot, code, shortening, policy, kmax=5, map1=RESET_MAP1, map3=RESET_MAP3)
    sc.wait_idle()
    sc.knobs(in_gap=stall, out_stall=stall, cpl_stall=stall)

    def full_run(r):
        return r.soft and r.iterations == 5

    # The (63,45) sweep aborts each of the two jobs at every offset, so that the cycle before a
    # first output beat is met whichever job it belongs to. The others alternate by the offset's
    # place in the whole row to stay within the testbench's job limit.
    dense = code == 0
    for count in range(first, len(offsets) if last is None else last):
        offset = offsets[count]
        for victim_index in (0, 1) if dense else (count % 2,):
            first_image, _ = awgn_accept(sc, slot, code, shortening, ABORT_POINTS[code], full_run, reads=reads)
            second_image, _ = awgn_accept(sc, slot, code, shortening, ABORT_POINTS[code], full_run, reads=reads)
            job_a = sc.command(tags(), slot, reads=reads, image=first_image, passes=False, send=False)
            job_b = sc.command(tags(), slot, reads=reads, image=second_image, passes=False, send=False)
            sc.passes(job_a)
            sc.passes(job_b)
            sc.send()
            sc.wait_cmd(job_b)
            sc.delay(offset)
            sc.abort((job_a, job_b)[victim_index].tag)
            sc.wait_idle()
    sc.read(k.REG_IRQ_STATUS)


def soft_abort_interleaved_63(sc):
    abort_interleaved(sc, 0)


def soft_abort_interleaved_255(sc):
    abort_interleaved(sc, 1)


def soft_abort_interleaved_255_three_reads(sc):
    abort_interleaved(sc, 2)


def soft_abort_interleaved_1023_early(sc):
    abort_interleaved(sc, 3, last=len(ABORT_PLAN[3][5]) // 2)


def soft_abort_interleaved_1023_late(sc):
    abort_interleaved(sc, 3, first=len(ABORT_PLAN[3][5]) // 2)


def soft_abort_interleaved_1023_shortened(sc):
    abort_interleaved(sc, 4)


# Tie on a line minimum
def _line_phase_next_distinct(code, llr, tau8, fixed=minsum.DEFAULT_FIXED):
    """Line phase with the second minimum taken as the next distinct magnitude, the way a
    comparator tree that drops equal values would get it wrong."""
    lines = _CORRECT_LINE_PHASE(code, llr, tau8, fixed)
    magnitude = np.abs(llr[..., code.line_points])
    min1 = magnitude.min(axis=-1)
    larger = np.where(magnitude > min1[..., None], magnitude, np.iinfo(np.int64).max)
    min2 = larger.min(axis=-1)
    min2 = np.where(min2 == np.iinfo(np.int64).max, min1, min2)
    lines["min2"] = np.minimum(fixed.scale(min2, tau8), fixed.msg_mag_max)
    return lines


_CORRECT_LINE_PHASE = minsum.fixed_line_phase


@contextlib.contextmanager
def _next_distinct_minimum():
    minsum.fixed_line_phase = _line_phase_next_distinct
    try:
        yield
    finally:
        minsum.fixed_line_phase = _CORRECT_LINE_PHASE


def tied_word(sc, code, shortening, tau, lam, kmax, map3):
    """Three reads whose first line phase has a line with its minimum magnitude on exactly two
    points, a bit j and another one, and whose decode differs when that tie is mishandled."""
    c = codes.CODES[code]
    length = c.n - shortening
    for _ in range(3000):
        codeword = sc.codeword(code, shortening)
        by_degree = bits.wire_to_degree(codeword, c.n, shortening)
        reads = [np.zeros(c.n, dtype=np.uint8) for _ in range(3)]
        for read in reads:
            read[:] = by_degree
        line = int(sc.rng.integers(0, c.n))
        points = c.line_points[line]
        inside = points[points < length]
        if inside.size < 2:
            continue
        weak = set(int(p) for p in sc.rng.choice(inside, 2, replace=False))
        for position in weak:
            for read, value in zip(reads, TIE_WEAK[int(by_degree[position])]):
                read[position] = value
        # Noise elsewhere: medium patterns, and strong wrong bits that make it iterate
        candidates = [p for p in range(length) if p not in weak]
        noisy = sc.rng.choice(candidates, max(2, length // 8), replace=False)
        for position in noisy:
            if sc.rng.random() < 0.25:
                for read in reads:
                    read[position] ^= 1
            else:
                choice = TIE_NOISE[int(by_degree[position])][int(sc.rng.integers(0, 2))]
                for read, value in zip(reads, choice):
                    read[position] = value
        wire = [bits.degree_to_wire(read, c.n, shortening) for read in reads]
        chan = minsum.map_three(wire[0], wire[1], wire[2], map3)
        trace = []
        right = minsum.decode_fixed(code, shortening, chan, kmax, tau, lam, trace=trace)
        if right[1] == 0:
            continue
        first = np.abs(trace[0]["llr_in"][0][points])
        if np.count_nonzero(first == first.min()) != 2 or set(points[first == first.min()]) != weak:
            continue
        with _next_distinct_minimum():
            wrong = minsum.decode_fixed(code, shortening, chan, kmax, tau, lam)
        if right[1] == wrong[1] and right[2] == wrong[2] and np.array_equal(right[0], wrong[0]):
            continue
        return codeword, [codeword ^ read for read in wire], line
    raise acftxn.ScenarioError(f"{sc.name}: no word with a telling tie for code {code}")


def soft_tied_minimum(sc):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    tags = Tags()
    plan = (
        (0, 0, 0, 4, 4, 5),
        (1, 0, 13, 6, 5, 8),
        (2, 1, 0, 4, 4, 5),
        (3, 1, 101, 3, 7, 8),
        (4, 2, 0, 4, 4, 5),
        (5, 2, 555, 8, 6, 8),
    )
    for slot, code, shortening, tau, lam, kmax in plan:
        sc.profile(slot, code, shortening, SOFT3, kmax=kmax, tau=tau, lam=lam, map3=TIE_MAP3)
    # With the one-read map every point of every line ties in the first line phase
    sc.profile(6, 1, 0, SOFT1, map1=RESET_MAP1)
    sc.wait_idle()
    for slot, code, shortening, tau, lam, kmax in plan:
        for _ in range(4):
            codeword, errors, _ = tied_word(sc, code, shortening, tau, lam, kmax, TIE_MAP3)
            image = sc.image(codeword, errors)
            expect(sc, slot, image, 3, lambda r: r.soft and r.iterations >= 1, "a soft decode that iterates")
            sc.command(tags(), slot, reads=3, image=image)
    for _ in range(6):
        image, _ = awgn_accept(sc, 6, 1, 0, (3.5, 3.0), lambda r: r.soft and r.iterations >= 1)
        sc.command(tags(), 6, image=image)
    sc.wait_idle()


# Escalation policies
def soft_policies(sc):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    tags = Tags()
    policies = [policy for policy in range(8)]
    layout = {}
    for round_index, group in enumerate((policies[:4], policies[4:])):
        sc.wait_idle()
        for index, policy in enumerate(group):
            for reads in (1, 3):
                slot = 2 * index + (reads == 3)
                code = (round_index + index + reads) % 3
                c = codes.CODES[code]
                shortening = (0, odd_shortening(sc, code), c.k - 1)[(index + reads) % 3]
                sc.profile(slot, code, shortening, policy, kmax=5, map1=RESET_MAP1, map3=RESET_MAP3)
                layout[slot] = (code, shortening, policy, reads)
        for slot, (code, shortening, policy, reads) in layout.items():
            c = codes.CODES[code]
            length = c.n - shortening
            images = []
            # Clean, within the HARD limit, beyond it, and hopeless
            images.append(sc.decode_image(code, shortening, [0] * reads))
            images.append(sc.decode_image(code, shortening, [min(length, t_max(code))] + [2] * (reads - 1)))
            images.append(sc.decode_image(code, shortening, [min(length, c.j1 + 2)] + [3] * (reads - 1)))
            images.append(sc.decode_image(code, shortening, [length // 3] * reads))
            for _ in range(3):
                images.append(sc.awgn_image(code, shortening, (2.5, 3.5, 4.0)[code], reads))
            for image in images:
                sc.command(tags(), slot, reads=reads, image=image)
        sc.wait_idle()
        for slot in layout:
            sc.read(k.uncorrectable_addr(slot))
            sc.read(k.corrected_addr(slot))
        sc.read(k.REG_IRQ_STATUS)

    # HARD+SOFT1 with three reads and SOFT3 off runs SOFT1 on read 0; SOFT3 with one read asks
    # for a retry when it fails, and SOFT3 alone with one read has no stage at all
    sc.wait_idle()
    sc.profile(0, 1, 0, HARD | SOFT1, map1=RESET_MAP1)
    sc.profile(1, 1, 0, HARD | SOFT3, map3=RESET_MAP3)
    sc.profile(2, 1, 0, SOFT1 | SOFT3, map1=RESET_MAP1, map3=RESET_MAP3)
    sc.profile(3, 1, 0, SOFT3, map3=RESET_MAP3)
    soft_after_hard = lambda r: r.stage == k.STAGE_SOFT1 and r.path == k.PATH_SOFT_AFTER_HARD  # noqa: E731
    for _ in range(3):
        image, _ = awgn_accept(sc, 0, 1, 0, (3.0, 2.5, 3.5), soft_after_hard, reads=3)
        sc.command(tags(), 0, reads=3, image=image)
    for slot in (1, 2):
        for _ in range(3):
            image, _ = awgn_accept(sc, slot, 1, 0, (2.0, 2.5, 1.5), lambda r: r.status == UNCORRECTABLE and r.retry)
            sc.command(tags(), slot, image=image)
    sc.command(tags(), 3, image=sc.decode_image(1, 0, [3]))
    sc.wait_idle()
    sc.read(k.REG_IRQ_STATUS)


# Parity flips between stages
def _split_last_pass(sc, job, reads):
    """Every pass but the last beat of the last one, then that beat; returns the beat item."""
    beats = (job.image.codeword.size + 31) // 32
    require(beats > 1, "a one-beat pass leaves no beat after the flip")
    for read in range(reads - 1):
        sc.item(job, read)
    sc.item(job, reads - 1, beats=beats - 1, tlast_at=0xFFFF)
    return beats


def soft_parity_between_stages(sc):
    sc.knobs(in_gap=5, out_stall=5, cpl_stall=5)
    tags = Tags()
    plan = (
        (0, 1, 0, HARD | SOFT1, 1),
        (1, 2, 77, HARD | SOFT3, 3),
        (2, 0, 5, HARD | SOFT1 | SOFT3, 1),
        (3, 0, 0, HARD | SOFT3, 3),
    )
    for slot, code, shortening, policy, _ in plan:
        sc.profile(slot, code, shortening, policy, map1=RESET_MAP1, map3=RESET_MAP3)
    sc.profile(4, 0, 0, HARD)
    sc.profile(5, 2, 0, HARD | SOFT1, kmax=8, map1=RESET_MAP1)
    sc.profile(6, 2, 0, SOFT3, kmax=8, map3=RESET_MAP3)
    sc.wait_idle()

    # A flip after dispatch and before the last beat, with HARD enabled and failing, is seen at
    # the soft stage start. With HARD succeeding it changes nothing.
    for slot, code, shortening, policy, reads in plan:
        c = codes.CODES[code]
        length = c.n - shortening
        for word in range(4):
            for hard_fails in (True, False):
                bank = sc.admission[slot]
                weight = min(length, c.j1 + 3) if hard_fails else t_max(code)
                for _ in range(100):
                    image = sc.decode_image(code, shortening, [weight] + [0] * (reads - 1))
                    if (sc.predict(slot, image, reads).stage == k.STAGE_HARD) != hard_fails:
                        break
                require((sc.predict(slot, image, reads).stage == k.STAGE_HARD) != hard_fails,
                        "HARD must fail exactly when planned")
                job = sc.command(tags(), slot, reads=reads, image=image, passes=False, send=False)
                beats = _split_last_pass(sc, job, reads)
                sc.send()
                sc.wait_input()
                sc.inject(slot, bank, word)
                sc.item(job, reads - 1, beats=1, first=False, offset=beats - 1)
                sc.decode(tags(), 4, 0, 0, [2], send=False)
                sc.send()
                sc.wait_idle()
                # The flip stays: a read of the word fails, and so does the next job's dispatch
                sc.read(k.bank_addr(slot, bank, word))
                sc.decode(tags(), slot, code, shortening, [1], reads=reads)
                sc.wait_idle()
                sc.inject(slot, bank, word)
                sc.decode(tags(), slot, code, shortening, [weight], reads=reads)
                sc.wait_idle()

    # A flip after the last stage start changes nothing for that job: the lone job's soft stage
    # is well under way 400 cycles after its last beat, and runs eight iterations
    for slot, reads in ((5, 1), (6, 3)):
        for word in range(4):
            bank = sc.admission[slot]
            image, result = awgn_accept(sc, slot, 2, 0, (3.5, 3.0, 4.0),
                                        lambda r: r.soft and r.iterations == 8, reads=reads)
            job = sc.command(tags(), slot, reads=reads, image=image)
            sc.wait_input()
            sc.delay(400)
            sc.inject(slot, bank, word, after_last_stage=[job])
            sc.wait_idle()
            sc.read(k.bank_addr(slot, bank, word))
            sc.decode(tags(), slot, 2, 0, [1], reads=reads)
            sc.wait_idle()
            sc.inject(slot, bank, word)
            sc.decode(tags(), slot, 2, 0, [2], reads=reads)
            sc.wait_idle()
    for slot in range(7):
        sc.read(k.uncorrectable_addr(slot))
        sc.read(k.corrected_addr(slot))
    sc.read(k.REG_IRQ_STATUS)


# Mixed traffic with commits to busy slots
def _soft_layout(sc):
    layout = []
    for slot in range(k.NUM_SLOTS):
        code = int(sc.rng.integers(0, 3))
        c = codes.CODES[code]
        shortening = int(sc.rng.choice([0, int(sc.rng.integers(0, c.k)), c.k - 1]))
        policy = int(sc.rng.choice([HARD, HARD | SOFT1, HARD | SOFT3, HARD | SOFT1 | SOFT3, SOFT1, SOFT3,
                                    SOFT1 | SOFT3]))
        layout.append([code, shortening, policy])
    return layout


def _random_soft_job(sc, tag, layout, slot=None, send=True):
    slot = int(sc.rng.integers(0, k.NUM_SLOTS)) if slot is None else slot
    code, shortening, policy = layout[slot]
    c = codes.CODES[code]
    if sc.rng.random() < 0.2:
        return sc.encode(tag, slot, code, shortening, send=send)
    reads = 3 if (policy & SOFT3 and sc.rng.random() < 0.6) or sc.rng.random() < 0.1 else 1
    roll = sc.rng.random()
    length = c.n - shortening
    if roll < 0.5:
        image = sc.awgn_image(code, shortening, (2.5, 3.5, 4.0)[code], reads)
    elif roll < 0.8:
        image = sc.decode_image(code, shortening, [int(sc.rng.integers(0, min(length, c.j1 + 4) + 1))] * reads)
    else:
        image = sc.decode_image(code, shortening, [int(sc.rng.integers(0, t_max(code) + 1))] * reads)
    return sc.command(tag, slot, reads=reads, image=image, send=send)


def soft_mixed_traffic(sc):
    tags = Tags()
    layout = _soft_layout(sc)
    for slot, (code, shortening, policy) in enumerate(layout):
        sc.profile(slot, code, shortening, policy, kmax=int(sc.rng.integers(1, 9)), map1=RESET_MAP1,
                   map3=RESET_MAP3)
    sc.wait_idle()

    def traffic(count, send=True):
        for _ in range(count):
            _random_soft_job(sc, tags(), layout, send=send)

    def restage(slot):
        code, shortening, _ = layout[slot]
        policy = int(sc.rng.choice([HARD | SOFT1, SOFT1, HARD | SOFT3, SOFT3 | SOFT1, HARD]))
        layout[slot][2] = policy
        sc.profile(slot, code, shortening, policy, commit=False, kmax=int(sc.rng.integers(1, 9)),
                   tau=int(sc.rng.integers(2, 9)), lam=int(sc.rng.integers(2, 9)))

    held_on = [None] * k.NUM_SLOTS
    for round_index in range(10):
        stall = int(sc.rng.choice([0, 20, 50, 80]))
        sc.knobs(in_gap=int(sc.rng.integers(0, 30)), out_stall=stall, cpl_stall=stall,
                 cmd_gap=int(sc.rng.integers(0, 20)))
        slot = round_index % k.NUM_SLOTS
        if held_on[slot] is not None:
            sc.wait_cpl(held_on[slot])
        traffic(int(sc.rng.integers(4, 12)))

        # A job on the slot holds its passes back, and with them every later pass, so the slot
        # is busy at both commits. The first flips at once because the other bank has drained,
        # which takes a wait in each path.
        held = _random_soft_job(sc, tags(), layout, slot=slot, send=False)
        held_on[slot] = held
        sc.wait_cmd(held)
        sc.wait_bank(slot, 1 - sc.admission[slot])
        restage(slot)
        sc.commit(slot)
        traffic(int(sc.rng.integers(2, 6)), send=False)
        for _ in range(2):
            _random_soft_job(sc, tags(), layout, slot=slot, send=False)

        # The second commit waits for the held job's bank, and holds commands naming the slot
        restage(slot)
        sc.commit(slot)
        sc.check_pending(slot, True)
        traffic(int(sc.rng.integers(1, 4)), send=False)
        _random_soft_job(sc, tags(), layout, slot=slot, send=False)
        traffic(int(sc.rng.integers(1, 4)), send=False)
        sc.send()
    sc.wait_idle()
    for slot in range(k.NUM_SLOTS):
        sc.read_counters(slot)
    sc.read(k.REG_COMMIT_STATUS)
    sc.read(k.REG_IRQ_STATUS)


# Reset under soft traffic
def reset_profile_image(sc, reads):
    """A (1023,813) word whose HARD stage fails under the reset profile, so that the job after
    a reset runs its soft stage."""
    for ebn0 in (3.5, 3.0, 4.0):
        for _ in range(200):
            trial = sc.awgn_image(2, 0, ebn0, reads, register=False)
            probe = Job(-1, sc.epoch, 0, 0, reads, k.OP_DECODE, trial)
            if job_result(probe, RESET, False, trial).path == k.PATH_SOFT_AFTER_HARD:
                return sc.image(trial.codeword, trial.errors[:reads])
    raise acftxn.ScenarioError(f"{sc.name}: no word that HARD fails under the reset profile")


# Cycles from the third job's last beat to the release of the fourth job's beats
RESET_LOAD_HOLD = 440


def soft_reset_traffic(sc):
    sc.knobs(in_gap=10, out_stall=20, cpl_stall=20)
    tags = Tags()
    for round_index in range(6):
        layout = _soft_layout(sc)
        layout[0] = [2, 0, SOFT1]
        for slot, (code, shortening, policy) in enumerate(layout):
            sc.profile(slot, code, shortening, policy, kmax=8 if slot == 0 else 5, map1=RESET_MAP1,
                       map3=RESET_MAP3)
        sc.write(k.REG_IRQ_ENABLE, k.IRQ_MASK)

        # Four (1023,813) jobs that run all eight iterations. The first three iterate in the three
        # contexts. The third context starts its first bit phase 350 to 420 cycles after the third
        # job's last beat, so we hold the fourth job's beats back long enough that its load into
        # the channel ring starts after that. The load takes about 72 cycles from a few cycles
        # after the fourth job's last beat, and the resets of the six rounds are spread over it.
        for index in range(4):
            image, _ = awgn_accept(sc, 0, 2, 0, (3.5, 3.0, 4.0), lambda r: r.soft and r.iterations == 8)
            sc.command(tags(), 0, image=image, send=index < 3)
        sc.wait_input()
        sc.delay(RESET_LOAD_HOLD)
        sc.send()
        sc.wait_input()
        for _ in range(int(sc.rng.integers(6, 16))):
            _random_soft_job(sc, tags(), layout)
        sc.delay(8 + 11 * round_index + int(sc.rng.integers(0, 6)))

        # The command after reset binds the reset profile, (1023,813) with HARD, SOFT1 and SOFT3
        reads = 1 if round_index % 2 == 0 else 3
        cycles = 1 if round_index % 3 == 0 else int(sc.rng.integers(2, 7))
        read_addr = (k.REG_ID, k.staging_addr(0, 0), k.REG_STATUS)[round_index % 3]
        sc.reset(cycles=cycles, first_read=read_addr, first_beat=True,
                 first_job_args=dict(tag=tags(), slot=1, reads=reads, opcode=k.OP_DECODE,
                                     image=reset_profile_image(sc, reads)))
        sc.wait_idle()
        sc.read(k.REG_STATUS)
        sc.read(k.REG_COMMIT_STATUS)
        sc.read(k.corrected_addr(1))
        sc.read(k.histogram_addr(1, 0))
        sc.read(k.REG_IRQ_ENABLE)
    layout = _soft_layout(sc)
    for slot, (code, shortening, policy) in enumerate(layout):
        sc.profile(slot, code, shortening, policy)
    for _ in range(16):
        _random_soft_job(sc, tags(), layout)
    sc.wait_idle()


# Transfer order of hard decisions, and loads into the shared channel ring, one code per test
def transfer_order(sc, code):
    sc.knobs(in_gap=5, out_stall=10, cpl_stall=10)
    tags = Tags()
    points = {0: (2.5, 3.0, 2.0), 1: (3.5, 3.0, 4.0), 2: (4.0, 4.5, 3.5)}
    c = codes.CODES[code]
    # Shortenings that put n - s at every residue that matters to the 16-bit groups and the
    # 32-bit staging words, and the extremes
    shortenings = sorted({0, 1, 15, 16, 17, 31, odd_shortening(sc, code), c.k - 1})
    sc.wait_idle()
    for slot, shortening in enumerate(shortenings):
        policy = SOFT1 if slot % 2 == 0 else SOFT3
        sc.profile(slot, code, shortening, policy, kmax=8, map1=RESET_MAP1, map3=RESET_MAP3)
    for slot, shortening in enumerate(shortenings):
        reads = 1 if slot % 2 == 0 else 3
        for want in (0, 1, 2, 3):
            if want == 0:
                image = sc.decode_image(code, shortening, [0] * reads)
                if reads == 3:
                    image = sc.decode_image(code, shortening, [2, 0, 0])
                expect(sc, slot, image, reads, lambda r: r.status == OK and r.iterations == 0, "OK at load")
            else:
                image, _ = awgn_accept(
                    sc, slot, code, shortening, points[code],
                    lambda r, want=want: r.status == OK and r.soft and r.iterations >= want, reads=reads)
            sc.command(tags(), slot, reads=reads, image=image)
    sc.wait_idle()
    for slot in range(len(shortenings)):
        sc.read(k.corrected_addr(slot))


def soft_transfer_order_63(sc):
    transfer_order(sc, 0)


def soft_transfer_order_255(sc):
    transfer_order(sc, 1)


def soft_transfer_order_1023(sc):
    transfer_order(sc, 2)


# Two contexts under bursts of one slot back to back, then under runs that mix codes with
# backpressure, as two tests
TWO_CONTEXT_PLAN = ((0, 2, 0, SOFT1, 1), (1, 2, 250, SOFT3, 3), (2, 1, 0, SOFT1, 1), (3, 0, 0, SOFT1, 1),
                    (4, 1, 77, HARD | SOFT3, 3))


def two_contexts(sc, bursts):
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    tags = Tags()
    plan = TWO_CONTEXT_PLAN
    for slot, code, shortening, policy, _ in plan:
        sc.profile(slot, code, shortening, policy, kmax=5, map1=RESET_MAP1, map3=RESET_MAP3)
    sc.wait_idle()
    points = {0: (2.0, 2.5, 3.0), 1: (3.0, 3.5, 2.5), 2: (3.5, 4.0, 3.0)}
    for burst in bursts:
        if burst >= 3:
            sc.knobs(in_gap=0, out_stall=30, cpl_stall=30, cmd_gap=0)
        # Jobs of one slot back to back, then a run that mixes codes. Iterations 1 to 5 make
        # the contexts free up at different times, so every load meets the other context's
        # iterations, and a context's next load its own job's later phases.
        chosen = [plan[burst % 3]] * 8 if burst < 3 else [plan[int(i)] for i in sc.rng.integers(0, 5, 10)]
        for slot, code, shortening, _, reads in chosen:
            want = int(sc.rng.integers(1, 6))
            try:
                image, _ = awgn_accept(sc, slot, code, shortening, points[code],
                                       lambda r, want=want: r.soft and r.iterations == want, reads=reads)
            except acftxn.ScenarioError:
                # Some counts are rare on the short codes, where any soft decode that iterates does
                image, _ = awgn_accept(sc, slot, code, shortening, points[code],
                                       lambda r: r.soft and r.iterations >= 1, reads=reads)
            sc.command(tags(), slot, reads=reads, image=image)
        sc.wait_idle()
    for slot in range(5):
        sc.read(k.corrected_addr(slot))
        for index in range(6):
            sc.read(k.histogram_addr(slot, index))


def soft_two_contexts_bursts(sc):
    two_contexts(sc, range(3))


def soft_two_contexts_mixed(sc):
    two_contexts(sc, range(3, 6))


# Majority-logic decoder at its limit
def hard_weight_limit(sc):
    sc.knobs(in_gap=5, out_stall=5, cpl_stall=5)
    tags = Tags()
    per_code = 320
    for code in (0, 1, 2):
        c = codes.CODES[code]
        shortenings = (0, odd_shortening(sc, code), int(sc.rng.integers(1, c.k)), c.k - 1)
        sc.wait_idle()
        for index, shortening in enumerate(shortenings):
            sc.profile(index, code, shortening, HARD)
        for count in range(per_code):
            index = count % len(shortenings)
            shortening = shortenings[index]
            length = c.n - shortening
            codeword = sc.codeword(code, shortening)
            error = sc.pattern(length, t_max(code))
            image = sc.image(codeword, [error])
            result = sc.predict(index, image, 1)
            require(result.status == OK and result.stage == k.STAGE_HARD
                    and result.words == info_words(code, shortening, codeword)
                    and result.corrected == t_max(code),
                    f"the model fails a weight {t_max(code)} pattern on code {code}")
            sc.command(tags(), index, image=image)
        sc.wait_idle()
        for index in range(len(shortenings)):
            sc.read(k.corrected_addr(index))
            sc.read(k.uncorrectable_addr(index))


# Every three-read map entry, read noise between the reads
# Distinct values, so that any entry taken from the wrong place changes some channel LLR
MAP3_ENTRY_MAPS = (
    (15, 3, 9, -6, 6, -9, -2, -13),
    (13, -3, 7, -10, 10, -7, 2, -15),
    (14, 5, 9, -3, 2, -10, -6, -13),
)
MAP3_READ_NOISE = 0.25
MAP3_POINTS = {0: (1.5, 2.0, 2.5), 1: (2.5, 3.0, 3.5), 2: (3.6, 3.9, 4.2)}
# A maximally shortened word carries one information bit and decodes far below the other points
MAP3_SHORT_POINTS = (0.0, 0.5, 1.0)
MAP3_MIN_JOBS = 8
MAP3_TRIES = 1500


def map3_mistakes(map3):
    """Maps that a faulty read combiner would apply instead of map3: one entry replaced by another
    entry, the three read bits of the index in another order, and reads taken inverted."""
    map3 = tuple(map3)
    wrong = {}
    for entry, other in itertools.permutations(range(8), 2):
        wrong[f"entry {entry} holds entry {other}"] = map3[:entry] + (map3[other],) + map3[entry + 1:]
    for order in itertools.permutations(range(3)):
        if order != (0, 1, 2):
            wrong[f"index bits from reads {order}"] = tuple(
                map3[sum((index >> order[bit] & 1) << bit for bit in range(3))] for index in range(8))
    for mask in range(1, 8):
        wrong[f"index xor {mask}"] = tuple(map3[index ^ mask] for index in range(8))
    return wrong


def soft_outcome(decoded, iterations, ok, kmax):
    """What a soft stage shows at the ports: an UNCORRECTABLE result returns read 0 whatever the
    decoder ended with."""
    if not ok:
        return (False, kmax)
    return (True, int(iterations), bytes(decoded))


def map3_caught(profile, reads, result, wrong):
    """Names of the wrong maps under which the SOFT3 stage on these reads ends differently."""
    length = codes.CODES[profile.code].n - profile.shortening
    index = channel.map3_index([read[:length] for read in reads])
    maps = [tuple(profile.map3)] + list(wrong.values())
    chan = np.asarray(maps, dtype=np.int64)[:, index]
    differs = np.any(chan != chan[0], axis=1)
    differs[0] = True
    rows = np.flatnonzero(differs)
    if profile.algorithm == k.ALGORITHM_TABLE:
        decoded, iterations, ok, _ = table.decode_table_batch(
            profile.code, profile.shortening, chan[rows], profile.kmax, profile.lam)
    else:
        decoded, iterations, ok, _ = minsum.decode_fixed_batch(
            profile.code, profile.shortening, chan[rows], profile.kmax, profile.tau, profile.lam)
    outcomes = [soft_outcome(decoded[i], iterations[i], ok[i], profile.kmax) for i in range(rows.size)]
    require(outcomes[0][:2] == (result.status == OK, result.iterations),
            "the batch decoder disagrees with the model's result for the profile's own map")
    names = list(wrong)
    return {names[row - 1] for row, outcome in zip(rows[1:], outcomes[1:]) if outcome != outcomes[0]}


def map3_words_for_slot(sc, slot, code, shortening, points):
    """Three-read AWGN words with read noise on slot, drawn until every map3 entry occurs in a job
    that runs SOFT3 and every wrong map of map3_mistakes changes the result of one of them."""
    c = codes.CODES[code]
    length = c.n - shortening
    require(sc.pending[slot] is None, "the slot's commit must have taken effect")
    profile = sc.gens[sc.bank_gen[slot][sc.admission[slot]]]
    wrong = map3_mistakes(profile.map3)
    missed = set(wrong)
    used = np.zeros(8, dtype=np.int64)
    images = []
    for attempt in range(MAP3_TRIES):
        if not missed and used.all() and len(images) >= MAP3_MIN_JOBS:
            break
        thresholds = (gen_cases.LOW_FIRST, gen_cases.HIGH_FIRST)[attempt % 2]
        sigma = channel.noise_sigma(code, points[attempt // 2 % len(points)])
        codeword = sc.codeword(code, shortening)
        reads = channel.noisy_reads(sc.rng, codeword, sigma, thresholds, MAP3_READ_NOISE)
        trial = Image(-1, codeword, [codeword ^ read for read in reads])
        result = sc.predict(slot, trial, 3)
        if result.stage != k.STAGE_SOFT3:
            continue
        counts = channel.map3_counts(reads, length)
        caught = map3_caught(profile, reads, result, {name: wrong[name] for name in missed})
        news = bool(caught) or bool(np.any((counts > 0) & (used == 0)))
        if not news and len(images) >= MAP3_MIN_JOBS:
            continue
        missed -= caught
        used += counts
        images.append((sc.image(codeword, [codeword ^ read for read in reads]), result))
    require(used.all(), f"{sc.name}: code {code} s={shortening} leaves map3 entries "
                        f"{[entry for entry in range(8) if not used[entry]]} unused")
    require(not missed, f"{sc.name}: code {code} s={shortening}: no word tells these maps from "
                        f"the profile's: {sorted(missed)}")
    return images, used, len(wrong)


def map3_entries(sc, code):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    tags = Tags()
    c = codes.CODES[code]
    # slot: shortening, policy, kmax, tau, lambda, Eb/N0 points
    points = MAP3_POINTS[code]
    plan = ((0, SOFT3, 5, 4, 4, points), (odd_shortening(sc, code), HARD | SOFT3, 6, 3, 6, points),
            (c.k - 1, SOFT1 | SOFT3, 5, 5, 3, MAP3_SHORT_POINTS))
    sc.wait_idle()
    for slot, (shortening, policy, kmax, tau, lam, _) in enumerate(plan):
        sc.profile(slot, code, shortening, policy, kmax=kmax, tau=tau, lam=lam, map1=RESET_MAP1,
                   map3=MAP3_ENTRY_MAPS[slot])
    jobs = []
    code_used = np.zeros(8, dtype=np.int64)
    for slot, (shortening, *_, points) in enumerate(plan):
        images, used, mistakes = map3_words_for_slot(sc, slot, code, shortening, points)
        code_used += used
        jobs += [(slot, image) for image, _ in images]
        results = [result for _, result in images]
        ok = sum(result.status == OK for result in results)
        print(f"MAP3_ENTRIES {sc.name} code=({c.n},{c.k}) shortening={shortening} jobs={len(images)} "
              f"OK={ok} UNCORRECTABLE={len(images) - ok} wrong_maps_caught={mistakes} "
              f"positions_per_entry={' '.join(str(int(count)) for count in used)}")
    require(code_used.all(), f"{sc.name}: code {code} leaves a map3 entry unused")
    for position in sc.rng.permutation(len(jobs)):
        slot, image = jobs[int(position)]
        sc.command(tags(), slot, reads=3, image=image)
    sc.wait_idle()
    for slot in range(len(plan)):
        sc.read_counters(slot)


def soft_map3_entries_63(sc):
    map3_entries(sc, 0)


def soft_map3_entries_255(sc):
    map3_entries(sc, 1)


def soft_map3_entries_1023(sc):
    map3_entries(sc, 2)


# A few AWGN words of each read count, short enough to run on the synthesized netlist
def awgn_short(sc):
    points = {(1, False): (2.5, 3.0), (1, True): (2.0, 2.5), (3, False): (2.0, 2.5), (3, True): (1.5, 2.0)}
    gen_cases.awgn_counters(sc, 0, points, count=8)


# Completions of the two paths
def _overtaking_round(sc, tags, owner_tag, slot, shortening, weight):
    """A soft (63,45) job on slot 1, three (1023,813) hard jobs on slot, the last of which owns
    owner_tag, and a second soft job. Returns the first soft job, the owner and the second soft
    job."""
    early = sc.decode(tags(), 1, 0, 0)
    for _ in range(2):
        sc.decode(tags(), slot, 2, shortening, [weight])
    owner = sc.decode(owner_tag, slot, 2, shortening, [weight])
    late = sc.decode(tags(), 1, 0, 0)
    for job in (early, late):
        require(sc.predict(1, job.image).path == k.PATH_SOFT, "the soft jobs must start soft")
    return early, owner, late


def _soft_and_hard_slots(sc):
    sc.profile(0, 2, 0, HARD)
    sc.profile(1, 0, 0, SOFT1, map1=RESET_MAP1)
    sc.wait_idle()


def cross_path_tag_reuse(sc):
    """A soft job overtakes a backlog of hard jobs. When the wait for it ends, the tag of the
    older soft job is free and the tag of the last hard job is still live."""
    _soft_and_hard_slots(sc)
    tags = Tags(16)
    for round_index, stall in enumerate((70, 80, 90)):
        # The output stall stretches each hard job's 26 output beats to 90 cycles or more, far
        # longer than the soft job takes, so the soft job completes first
        sc.knobs(out_stall=stall)
        weight = int(sc.rng.integers(0, t_max(2) + 1))
        early, owner, late = _overtaking_round(sc, tags, 200 + round_index, 0, 0, weight)
        sc.wait_cpl(late, still_live=(owner,))
        require(early.done_known and not owner.done_known, "the wait must complete the soft path only")
        taken = sc.decode(owner.tag, 1, 0, 0)
        require(taken.invalid == acftxn.scenario.INVALID_TAG, "the hard job's tag must be live")
        reused = sc.decode(early.tag, 1, 0, 0, [1])
        require(reused.invalid == acftxn.scenario.INVALID_NONE and not reused.tag_uncertain,
                "the older soft job's tag must be free")
        sc.wait_idle()
    sc.read(k.REG_IRQ_STATUS)


def cross_path_commit_pending(sc):
    """A commit moves slot 0 to its other bank under a backlog of hard jobs, and a soft job
    overtakes the backlog. A second commit after the wait for the soft job waits for the last
    hard job, and holds the next command on the slot."""
    _soft_and_hard_slots(sc)
    tags = Tags(16)
    shortening = 0
    for stall in (70, 80, 90):
        sc.knobs(out_stall=stall)
        weight = int(sc.rng.integers(0, t_max(2) + 1))
        _, owner, late = _overtaking_round(sc, tags, tags(), 0, shortening, weight)
        sc.wait_cmd(owner)
        shortening = int(sc.rng.integers(1, 200))
        flips = sc.events.count(("flip", 0))
        sc.profile(0, 2, shortening, HARD)
        require(sc.events.count(("flip", 0)) == flips + 1, "the first commit must flip at once")

        sc.wait_cpl(late, still_live=(owner,))
        shortening = int(sc.rng.integers(1, 200))
        sc.profile(0, 2, shortening, HARD)
        require(sc.pending[0] is not None, "the second commit must wait for the hard job")
        sc.check_pending(0, True)
        sc.decode(tags(), 0, 2, shortening, [weight])
        sc.wait_idle()
        sc.read(k.REG_COMMIT_STATUS)
        sc.read(k.live_addr(0))


CASES = {
    "awgn_short": awgn_short,
    "soft_already_codeword": soft_already_codeword,
    "soft_kmax_exhaust": soft_kmax_exhaust,
    "soft_abort_interleaved_63": soft_abort_interleaved_63,
    "soft_abort_interleaved_255": soft_abort_interleaved_255,
    "soft_abort_interleaved_255_three_reads": soft_abort_interleaved_255_three_reads,
    "soft_abort_interleaved_1023_early": soft_abort_interleaved_1023_early,
    "soft_abort_interleaved_1023_late": soft_abort_interleaved_1023_late,
    "soft_abort_interleaved_1023_shortened": soft_abort_interleaved_1023_shortened,
    "soft_tied_minimum": soft_tied_minimum,
    "soft_policies": soft_policies,
    "soft_parity_between_stages": soft_parity_between_stages,
    "soft_mixed_traffic": soft_mixed_traffic,
    "soft_reset_traffic": soft_reset_traffic,
    "soft_transfer_order_63": soft_transfer_order_63,
    "soft_transfer_order_255": soft_transfer_order_255,
    "soft_transfer_order_1023": soft_transfer_order_1023,
    "soft_two_contexts_bursts": soft_two_contexts_bursts,
    "soft_two_contexts_mixed": soft_two_contexts_mixed,
    "hard_weight_limit": hard_weight_limit,
    "soft_map3_entries_63": soft_map3_entries_63,
    "soft_map3_entries_255": soft_map3_entries_255,
    "soft_map3_entries_1023": soft_map3_entries_1023,
    "cross_path_tag_reuse": cross_path_tag_reuse,
    "cross_path_commit_pending": cross_path_commit_pending,
}

# Each abort sweep must reach an abort that lands after the job's passes have closed, and those that
# reach one a cycle before a first presentation in both simulators must keep reaching it. The
# shortened (1023,813) sweep reaches that one in the simulator but not in the Verilator build, whose
# random backpressure differs, so only the (63,45) and (255,191) sweeps demand it.
COVER = {
    "soft_abort_interleaved_63": 0x06,
    "soft_abort_interleaved_255": 0x06,
    "soft_abort_interleaved_255_three_reads": 0x04,
    "soft_abort_interleaved_1023_early": 0x04,
    "soft_abort_interleaved_1023_late": 0x04,
    "soft_abort_interleaved_1023_shortened": 0x04,
}

SEEDS = {"soft_map3_entries_63": 2, "soft_map3_entries_255": 2, "soft_map3_entries_1023": 2}

# Cover points of the bound checkers that a test must reach, handed to its run as +CHECKER_COVER
CHECKER_COVER = {"soft_reset_traffic": "reset_iterate_load"}

#!/usr/bin/env python3
"""Write the stimulus and expected files of one top-level test."""

import argparse
import importlib
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import acftxn  # noqa: E402
from acfmodel import codes, encoder  # noqa: E402
from acftxn import constants as k  # noqa: E402
from acftxn import script as op  # noqa: E402
from acftxn.outcome import job_result  # noqa: E402
from acftxn.profile import RESET, cfg_word, map1_word, map3_words  # noqa: E402
from acftxn.scenario import Image, Job  # noqa: E402

HARD = k.POLICY_HARD
SOFT1 = k.POLICY_SOFT1
SOFT3 = k.POLICY_SOFT3
MINSUM = k.ALGORITHM_MINSUM
TABLE = k.ALGORITHM_TABLE

# Read thresholds of a three-read image. Read 0 is always at 0, so with the reset three-read
# map the index r0 + 2 r1 + 4 r2 takes 0, 4, 5, 7 for LOW_FIRST and 0, 2, 3, 7 for HIGH_FIRST,
# from the most reliable 0 to the most reliable 1.
LOW_FIRST = (0.0, -0.4, 0.4)
HIGH_FIRST = (0.0, 0.4, -0.4)

TESTS = {}


def test(function):
    TESTS[function.__name__] = function
    return function


# Helpers
class Builder(acftxn.Scenario):
    """Scenario with the shortcuts every test uses.

    Tests here and in corner_cases.py (``CASES = {name: function(sc)}``) get a Builder. Besides
    the steps of acftxn.Scenario (command, item, passes, send, wait_cmd, wait_cpl, wait_idle,
    wait_input, delay, knobs, write, read, commit, inject, abort, the timed steps, latency,
    restart_cost and iterative_throughput) it offers:

    info(count), codeword(code, shortening, info=None)
        Random information bits, and the codeword of given or random information.
    pattern(length, weight, region=None)
        Error pattern of the given weight, with its ones among the positions in region.
    decode_image(code, shortening, weights=(0,), region=None, codeword=None)
        Image whose read r is the codeword with a random pattern of weight weights[r].
    awgn_image(code, shortening, ebn0_db, reads=1, thresholds=LOW_FIRST, codeword=None,
               register=True)
        Image from the BI-AWGN channel at Eb/N0 (rate k/n): read r is the bit (y < t_r) with
        t_r = thresholds[r]. With register=False the image is only for predict().
    pick_awgn(slot, code, shortening, ebn0_db, accept, reads=1, thresholds=LOW_FIRST,
              tries=4000)
        Draw AWGN images until accept(result) holds for the model's result on slot, register
        that image and return (image, result).
    encode_image(code, shortening, info=None)
    profile(slot, code, shortening, policy=HARD, commit=True, kmax=5, tau=4, lam=4, map1=None,
            map3=None, limit=None)
        Write the staging CFG word, and the maps when given as entry lists (MAP1 also when a
        tracking limit is given, with the reset entries), then commit.
    decode(tag, slot, code, shortening, weights=(0,), reads=1, send=True, region=None)
    encode(tag, slot, code, shortening, info=None, send=True)
    predict(slot, image, reads=1)
        The model's Result (status, stage, retry, iterations, corrected, words, path) for a
        DECODE of image that binds the slot's next bank, without adding a job.
    read_counters(slot)
        Read the slot's corrected-bit and uncorrectable counters and every histogram bin.
    """

    def info(self, count):
        return self.rng.integers(0, 2, count).astype(np.uint8)

    def codeword(self, code, shortening, info=None):
        c = codes.CODES[code]
        if info is None:
            info = self.info(c.k - shortening)
        return np.asarray(encoder.encode(code, shortening, info), dtype=np.uint8)

    def pattern(self, length, weight, region=None):
        error = np.zeros(length, dtype=np.uint8)
        positions = np.arange(length) if region is None else np.asarray(region)
        if weight:
            error[self.rng.choice(positions, weight, replace=False)] = 1
        return error

    def decode_image(self, code, shortening, weights=(0,), region=None, codeword=None):
        if codeword is None:
            codeword = self.codeword(code, shortening)
        length = codes.CODES[code].n - shortening
        errors = [self.pattern(length, w, region) for w in weights]
        return self.image(codeword, errors)

    def awgn_image(self, code, shortening, ebn0_db, reads=1, thresholds=LOW_FIRST, codeword=None,
                   register=True):
        c = codes.CODES[code]
        if codeword is None:
            codeword = self.codeword(code, shortening)
        sigma = np.sqrt(1.0 / (2.0 * (c.k / c.n) * 10.0 ** (ebn0_db / 10.0)))
        received = 1.0 - 2.0 * codeword + sigma * self.rng.standard_normal(codeword.size)
        errors = [(received < threshold).astype(np.uint8) ^ codeword for threshold in thresholds[:reads]]
        if register:
            return self.image(codeword, errors)
        padded = errors + [np.zeros_like(codeword)] * (3 - len(errors))
        return Image(-1, codeword, padded)

    def skip_awgn_image(self, code, shortening, ebn0_db, reads=1, thresholds=LOW_FIRST):
        """Draw an AWGN image as awgn_image does and drop it, so that the images after it are those
        of a case that sends it."""
        trial = self.awgn_image(code, shortening, ebn0_db, reads, thresholds, register=False)
        self._junk(trial.codeword.size)

    def pick_awgn(self, slot, code, shortening, ebn0_db, accept, reads=1, thresholds=LOW_FIRST, tries=4000):
        for _ in range(tries):
            trial = self.awgn_image(code, shortening, ebn0_db, reads, thresholds, register=False)
            result = self.predict(slot, trial, reads)
            if accept(result):
                return self.image(trial.codeword, trial.errors[:reads]), result
        raise acftxn.ScenarioError(f"no AWGN word at {ebn0_db} dB in {tries} tries gave the wanted result")

    def encode_image(self, code, shortening, info=None):
        c = codes.CODES[code]
        if info is None:
            info = self.info(c.k - shortening)
        return self.image(np.asarray(info, dtype=np.uint8))

    def profile(self, slot, code, shortening, policy=HARD, commit=True, kmax=5, tau=4, lam=4, map1=None,
                map3=None, limit=None, algorithm=k.ALGORITHM_MINSUM):
        self.write(k.staging_addr(slot, 0), cfg_word(code, shortening, kmax, tau, lam, policy, algorithm), expect=0)
        if map1 is not None or limit is not None:
            entries = map1 if map1 is not None else RESET.map1
            self.write(k.staging_addr(slot, 1), map1_word(entries, limit or 0), expect=0)
        if map3 is not None:
            for word, value in enumerate(map3_words(map3)):
                self.write(k.staging_addr(slot, 2 + word), value, expect=0)
        if commit:
            return self.commit(slot)
        return None

    def decode(self, tag, slot, code, shortening, weights=(0,), reads=1, send=True, region=None):
        weights = tuple(weights) + (0,) * (reads - len(weights))
        image = self.decode_image(code, shortening, weights[:reads], region)
        return self.command(tag, slot, reads=reads, image=image, send=send)

    def encode(self, tag, slot, code, shortening, info=None, send=True):
        image = self.encode_image(code, shortening, info)
        return self.command(tag, slot, opcode=k.OP_ENCODE, image=image, send=send)

    def predict(self, slot, image, reads=1):
        if self.pending[slot] is not None:
            gen = self.pending[slot][0]
        else:
            gen = self.bank_gen[slot][self.admission[slot]]
        job = Job(-1, self.epoch, 0, slot, reads, k.OP_DECODE, image)
        return job_result(job, self.gens[gen], False, image)

    def read_counters(self, slot):
        self.read(k.corrected_addr(slot))
        self.read(k.uncorrectable_addr(slot))
        for index in range(k.HISTOGRAM_BINS):
            self.read(k.histogram_addr(slot, index))


class Tags:
    """Hands out tags in turn so that a tag comes back only after 256 others."""

    def __init__(self, start=0):
        self.next = start

    def __call__(self):
        tag = self.next
        self.next = (self.next + 1) & 0xFF
        return tag


def odd_shortening(sc, code):
    c = codes.CODES[code]
    return int(sc.rng.integers(0, (c.k - 1) // 2)) * 2 + 1


def t_max(code):
    return codes.CODES[code].j1 // 2


# Encoder
@test
def encode_roundtrip(sc):
    sc.knobs(in_gap=20, out_stall=20, cpl_stall=20)
    combos = []
    for code in (0, 1, 2):
        c = codes.CODES[code]
        for shortening in (0, odd_shortening(sc, code), c.k - 1):
            combos.append((code, shortening))
    tags = Tags()
    for group in (combos[:8], combos[8:]):
        sc.wait_idle()
        for slot, (code, shortening) in enumerate(group):
            sc.profile(slot, code, shortening)
        for slot, (code, shortening) in enumerate(group):
            c = codes.CODES[code]
            count = c.k - shortening
            for info in (sc.info(count), np.ones(count, dtype=np.uint8), np.zeros(count, dtype=np.uint8)):
                sc.encode(tags(), slot, code, shortening, info)
                codeword = sc.codeword(code, shortening, info)
                sc.command(tags(), slot, image=sc.image(codeword))
    sc.wait_idle()


# Hard decoding
def hard_decode(sc, code, per_weight, heavy):
    c = codes.CODES[code]
    sc.knobs(in_gap=10, out_stall=15, cpl_stall=15)
    shortenings = (0, odd_shortening(sc, code), c.k - 1)
    policies = {shortenings[0]: (HARD, HARD | SOFT1, HARD | SOFT3), shortenings[1]: (HARD, HARD | SOFT3),
                shortenings[2]: (HARD, HARD | SOFT1, HARD | SOFT3)}
    slot_of = {}
    for shortening in shortenings:
        for policy in policies[shortening]:
            slot = len(slot_of)
            sc.profile(slot, code, shortening, policy)
            slot_of[shortening, policy] = slot
    tags = Tags()
    for shortening in shortenings:
        length = c.n - shortening
        weights = list(range(min(t_max(code), length) + 1))
        for weight in weights:
            for _ in range(per_weight):
                policy = int(sc.rng.choice(policies[shortening]))
                reads = 3 if sc.rng.random() < 0.3 else 1
                extra = [int(sc.rng.integers(0, length // 4 + 1)) for _ in range(reads - 1)]
                sc.decode(tags(), slot_of[shortening, policy], code, shortening, [weight] + extra, reads)
        heavier = list(range(t_max(code) + 1, min(c.j1 + 2, length) + 1))
        heavier += [int(sc.rng.integers(c.j1, max(c.j1 + 1, length // 3))) for _ in range(heavy)]
        for weight in heavier:
            if weight > length:
                continue
            policy = int(sc.rng.choice(policies[shortening]))
            sc.decode(tags(), slot_of[shortening, policy], code, shortening, [weight])
        # A received word that is a codeword other than the all-zero one
        sc.command(tags(), slot_of[shortening, HARD], image=sc.image(sc.codeword(code, shortening)))
    sc.wait_idle()
    for slot in range(len(slot_of)):
        sc.read(k.corrected_addr(slot))
        sc.read(k.uncorrectable_addr(slot))


@test
def hard_decode_63(sc):
    hard_decode(sc, 0, per_weight=6, heavy=8)


@test
def hard_decode_255(sc):
    hard_decode(sc, 1, per_weight=3, heavy=6)


@test
def hard_decode_1023(sc):
    hard_decode(sc, 2, per_weight=2, heavy=4)


@test
def hard_exhaustive_63(sc):
    """Every weight 1 and weight 2 pattern on (63,45), unshortened."""
    n = codes.CODES[0].n
    sc.profile(0, 0, 0, HARD)
    tags = Tags()
    patterns = [(i,) for i in range(n)] + [(i, j) for i in range(n) for j in range(i + 1, n)]
    for positions in patterns:
        error = np.zeros(n, dtype=np.uint8)
        error[list(positions)] = 1
        sc.command(tags(), 0, image=sc.image(sc.codeword(0, 0), [error]))
    sc.wait_idle()
    sc.read(k.corrected_addr(0))
    sc.read(k.uncorrectable_addr(0))


@test
def max_shortening_parity(sc):
    """An unshortened all-ones word, then at once a maximally shortened word with parity errors."""
    sc.knobs(in_gap=0, out_stall=10, cpl_stall=10)
    tags = Tags()
    for code in (0, 1, 2):
        c = codes.CODES[code]
        full, short = 2 * code, 2 * code + 1
        sc.profile(full, code, 0, HARD)
        sc.profile(short, code, c.k - 1, HARD)
    for code in (0, 1, 2):
        c = codes.CODES[code]
        full, short = 2 * code, 2 * code + 1
        shortening = c.k - 1
        parity = np.arange(1, c.n - shortening)
        ones = np.ones(c.n, dtype=np.uint8)
        for weight in range(t_max(code) + 1):
            sc.command(tags(), full, image=sc.image(ones, [sc.pattern(c.n, int(sc.rng.integers(0, 3)))]))
            sc.decode(tags(), short, code, shortening, [weight], region=parity)
            sc.command(tags(), full, image=sc.image(ones))
            sc.encode(tags(), short, code, shortening)
    sc.wait_idle()


# Framing
def good_jobs(sc, tags, count, slot=0, code=2, shortening=0):
    weights = [int(sc.rng.integers(0, t_max(code) + 1)) for _ in range(count)]
    return [sc.decode(tags(), slot, code, shortening, [weight]) for weight in weights]


def framing_setup(sc):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    sc.profile(0, 2, 0, HARD)
    sc.profile(1, 0, 0, HARD | SOFT3)
    sc.profile(2, 1, 17, HARD)


@test
def framing_tlast(sc):
    framing_setup(sc)
    tags = Tags(10)
    beats = 32
    cases = [
        ("missing", dict(tlast_at=0xFFFF)),
        ("early", dict(tlast_at=int(sc.rng.integers(0, beats - 1)))),
        ("early at first beat", dict(tlast_at=0)),
        ("late", dict(beats=beats + 3, tlast_at=beats + 2)),
        ("late without tlast", dict(beats=beats + 2, tlast_at=0xFFFF)),
        ("one beat late", dict(beats=beats + 1, tlast_at=beats)),
    ]
    for _, shape in cases:
        good_jobs(sc, tags, 1)
        image = sc.decode_image(2, 0, [2])
        job = sc.command(tags(), 0, image=image, passes=False, send=False)
        sc.item(job, 0, **shape)
        sc.send()
        good_jobs(sc, tags, 2)
        sc.wait_idle()
        sc.read(k.REG_DROP_COUNT)
    # A short pass on a one-beat word
    good_jobs(sc, tags, 1, slot=2, code=1, shortening=17)
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    sc.read(k.REG_IRQ_STATUS)


@test
def framing_passes(sc):
    framing_setup(sc)
    tags = Tags(40)
    def three_read(weights=(1, 4, 4)):
        image = sc.decode_image(0, 0, weights)
        return sc.command(tags(), 1, reads=3, image=image, passes=False, send=False)

    # First beat while a pass is open: pass cut without TLAST, then the next job's first beat
    job = sc.command(tags(), 0, image=sc.decode_image(2, 0, [1]), passes=False, send=False)
    sc.item(job, 0, beats=11, tlast_at=0xFFFF)
    sc.send()
    good_jobs(sc, tags, 2)
    sc.wait_idle()

    # Pass 1 missing: pass 2 named right after pass 0
    job = three_read()
    sc.item(job, 0)
    sc.item(job, 2)
    sc.send()
    good_jobs(sc, tags, 1, slot=1, code=0)
    sc.wait_idle()

    # Pass 2 missing: the next job's pass 0 closes it
    job = three_read()
    sc.item(job, 0)
    sc.item(job, 1)
    sc.send()
    good_jobs(sc, tags, 2, slot=1, code=0)
    sc.wait_idle()

    # HARD succeeds on read 0, then pass 2 is short
    job = three_read((2, 0, 0))
    sc.item(job, 0)
    sc.item(job, 1)
    sc.item(job, 2, tlast_at=0)
    sc.send()
    good_jobs(sc, tags, 1)
    sc.wait_idle()

    # HARD succeeds on read 0, then pass 2 never comes
    job = three_read((1, 0, 0))
    sc.item(job, 0)
    sc.item(job, 1)
    sc.send()
    good_jobs(sc, tags, 1, slot=1, code=0)
    sc.wait_idle()

    # HARD succeeds, pass 2 cut short by a first beat of pass 2 again
    job = three_read((3, 0, 0))
    sc.item(job, 0)
    sc.item(job, 1)
    sc.item(job, 2, beats=1, tlast_at=0xFFFF)
    sc.item(job, 2)
    sc.send()
    good_jobs(sc, tags, 1)
    sc.wait_idle()

    # A 3-read job whose passes are all fine, for contrast
    job = three_read((2, 9, 9))
    sc.passes(job)
    sc.send()
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    sc.read(k.REG_IRQ_STATUS)


@test
def framing_stray(sc):
    framing_setup(sc)
    tags = Tags(80)
    first = good_jobs(sc, tags, 2)
    sc.wait_idle()
    # A whole pass naming a finished job, then one naming a tag never used
    stray_image = sc.decode_image(2, 0, [0])
    nxt = sc.command(tags(), 0, image=sc.decode_image(2, 0, [4]), passes=False, send=False)
    sc.item(None, tag=first[0].tag, pass_index=0, beats=32, image=stray_image, gate=nxt.index)
    sc.item(None, tag=200, pass_index=1, beats=5, image=stray_image, gate=nxt.index)
    sc.passes(nxt)
    sc.send()
    good_jobs(sc, tags, 1)
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    # Beats with no first beat before them, and a repeated pass 0 after a good pass
    nxt = sc.command(tags(), 0, image=sc.decode_image(2, 0, [1]), passes=False, send=False)
    sc.item(None, tag=nxt.tag, pass_index=0, beats=3, first=False, image=stray_image, gate=nxt.index)
    sc.passes(nxt)
    sc.item(nxt, 0)
    sc.command(tags(), 0, image=sc.decode_image(2, 0, [2]), send=False)
    sc.send()
    # A later pass of a one-read job is stray too
    nxt = sc.command(tags(), 0, image=sc.decode_image(2, 0, [1]), passes=False, send=False)
    sc.item(nxt, 0, pass_index=1, beats=2)
    sc.item(nxt, 0)
    sc.send()
    good_jobs(sc, tags, 1)
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    sc.read(k.REG_IRQ_STATUS)
    # Clearing the drop count
    sc.write(k.REG_DROP_COUNT, 0x1234)
    sc.read(k.REG_DROP_COUNT)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_DROP)
    sc.read(k.REG_IRQ_STATUS)


@test
def framing_tag_reuse(sc):
    """Job A with a false TLAST at beat 20 of 32, then C and D reusing its tag."""
    framing_setup(sc)
    tags = Tags(120)
    for wait in (True, False, False, True):
        good_jobs(sc, tags, 1)
        job_a = sc.command(5, 0, image=sc.decode_image(2, 0, [2]), passes=False, send=False)
        sc.item(job_a, 0, tlast_at=19)
        sc.send()
        if wait:
            sc.wait_cpl(job_a)
        job_c = sc.decode(5, 0, 2, 0, [3])
        if wait:
            sc.wait_cpl(job_c)
        sc.decode(5, 0, 2, 0, [1])
        good_jobs(sc, tags, 2)
        sc.wait_idle()
        sc.read(k.REG_DROP_COUNT)


# Lost and late passes against every job that still expects passes
def loss_setup(sc):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    sc.profile(0, 0, 0, HARD)
    sc.profile(1, 2, 0, HARD)
    sc.profile(2, 1, 17, HARD | SOFT3)
    sc.profile(3, 0, 0, SOFT1)
    sc.profile(4, 0, 31, HARD)
    sc.wait_idle()


LOSS_CODES = {0: (0, 0), 1: (2, 0), 2: (1, 17), 3: (0, 0), 4: (0, 31)}


def loss_job(sc, tag, slot, reads=1, weight=1):
    code, shortening = LOSS_CODES[slot]
    weights = [weight] + [int(sc.rng.integers(0, 3)) for _ in range(reads - 1)]
    image = sc.decode_image(code, shortening, weights)
    return sc.command(tag, slot, reads=reads, image=image, passes=False, send=False)


def late_pass(sc, job, read=0):
    """A whole copy of one pass of job, sent after the job has closed."""
    return sc.item(None, tag=job.tag, pass_index=read, beats=sc._pass_beats(job), image=job.image, read=read)


def clear_drops(sc):
    sc.write(k.REG_DROP_COUNT, 0)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)


def read_drops(sc):
    sc.read(k.REG_DROP_COUNT)
    sc.read(k.REG_IRQ_STATUS)


@test
def framing_stale_idle(sc):
    """A late pass of a job that closed as missing, sent while no job waits, then its tag reused."""
    loss_setup(sc)
    # (slot of X and K, reads of X, pass of X sent late, slot of the new job, input gap)
    rounds = ((0, 1, 0, 0, 10), (1, 1, 0, 1, 0), (2, 3, 1, 2, 20), (3, 1, 0, 0, 10), (0, 1, 0, 3, 40))
    for slot, reads, late_read, new_slot, gap in rounds:
        sc.knobs(in_gap=gap, out_stall=10, cpl_stall=10)
        clear_drops(sc)
        stale = loss_job(sc, 205, slot, reads)
        other = loss_job(sc, 125, slot)
        sc.item(other, 0)
        late_pass(sc, stale, late_read)
        sc.send()
        sc.wait_cpl(stale)
        sc.wait_input(presented=True)
        code, shortening = LOSS_CODES[new_slot]
        sc.decode(205, new_slot, code, shortening, [0])
        sc.wait_idle()
        read_drops(sc)


@test
def framing_stale_open(sc):
    """A late pass of a closed job whose first beat cuts the open pass of a later job short."""
    loss_setup(sc)
    # (slot, reads of J, pass of J left open, beats of it sent, input gap)
    rounds = ((0, 1, 0, 1, 10), (1, 1, 0, 10, 0), (2, 3, 1, 3, 20), (3, 1, 0, 1, 10), (1, 1, 0, 31, 30))
    for slot, reads, open_read, sent, gap in rounds:
        sc.knobs(in_gap=gap, out_stall=10, cpl_stall=10)
        clear_drops(sc)
        stale = loss_job(sc, 205, slot)
        cut = loss_job(sc, 125, slot, reads)
        for read in range(open_read):
            sc.item(cut, read)
        sc.item(cut, open_read, beats=sent, tlast_at=0xFFFF)
        late_pass(sc, stale)
        sc.send()
        sc.wait_cpl(stale)
        sc.wait_input(presented=True)
        code, shortening = LOSS_CODES[slot]
        sc.decode(205, slot, code, shortening, [0])
        sc.wait_idle()
        read_drops(sc)


def dispatched(sc, jobs):
    """Wait until every job is admitted and the ones that fit in flight are dispatched."""
    sc.wait_cmd(jobs[-1])
    sc.delay(16)


@test
def framing_lost_runs(sc):
    """Runs of lost passes among dispatched jobs, closed by a first beat several passes on."""
    loss_setup(sc)
    tags = Tags(1)
    clear_drops(sc)

    # A's pass and B's pass 0 lost: B's pass 1 closes both
    a = loss_job(sc, tags(), 0)
    b = loss_job(sc, tags(), 0, reads=3)
    c = loss_job(sc, tags(), 0)
    dispatched(sc, [a, b, c])
    sc.item(b, 1)
    sc.item(b, 2)
    sc.item(c, 0)
    sc.send()
    sc.wait_idle()

    # A and B send nothing, C's pass 0 closes both
    jobs = [loss_job(sc, tags(), 0) for _ in range(3)]
    dispatched(sc, jobs)
    sc.passes(jobs[2])
    sc.send()
    sc.wait_idle()

    # The same on (1023,813), whose lost passes are filled with 32 zero words each
    jobs = [loss_job(sc, tags(), 1) for _ in range(4)]
    dispatched(sc, jobs)
    sc.passes(jobs[3])
    sc.send()
    sc.wait_idle()

    # An ENCODE and a SOFT1 job lost ahead of a HARD job
    lost = [sc.command(tags(), 0, opcode=k.OP_ENCODE, image=sc.encode_image(0, 0), passes=False, send=False),
            loss_job(sc, tags(), 3)]
    named = loss_job(sc, tags(), 0)
    dispatched(sc, lost + [named])
    sc.passes(named)
    sc.send()
    sc.wait_idle()

    # A three-read job loses pass 2, and the next three-read job is named at its pass 2
    first = loss_job(sc, tags(), 2, reads=3)
    second = loss_job(sc, tags(), 2, reads=3)
    after = loss_job(sc, tags(), 2)
    dispatched(sc, [first, second, after])
    sc.item(first, 0)
    sc.item(first, 1)
    sc.item(second, 2)
    sc.passes(after)
    sc.send()
    sc.wait_idle()

    # An open pass cut by a first beat two jobs on
    jobs = [loss_job(sc, tags(), 1) for _ in range(3)]
    dispatched(sc, jobs)
    sc.item(jobs[0], 0, beats=7, tlast_at=0xFFFF)
    sc.passes(jobs[2])
    sc.send()
    sc.wait_idle()

    # The named pass sent as soon as its command is admitted, while the jobs ahead may still be pending
    jobs = [loss_job(sc, tags(), 0) for _ in range(3)]
    sc.passes(jobs[2])
    sc.send()
    good_jobs(sc, tags, 2, slot=0, code=0)
    sc.wait_idle()
    read_drops(sc)


@test
def framing_lost_flight(sc):
    """Jobs in flight wait for lost passes while the first beat names a job in the pending queue."""
    loss_setup(sc)
    tags = Tags(60)
    clear_drops(sc)

    def lost_run(count, slots=(0,)):
        jobs = [loss_job(sc, tags(), slots[index % len(slots)]) for index in range(count)]
        sc.wait_cmd(jobs[-1])
        sc.read_status_settled()
        return jobs

    # Four in flight, the fifth pending and named
    jobs = lost_run(5)
    sc.passes(jobs[4])
    sc.send()
    sc.wait_idle()

    # The seventh admitted job named, then its successor
    jobs = lost_run(8, slots=(0, 3))
    sc.passes(jobs[6])
    sc.passes(jobs[7])
    sc.send()
    sc.wait_idle()

    # Twelve lost on three codes, the thirteenth named
    jobs = lost_run(13, slots=(1, 0, 3, 2))
    sc.passes(jobs[12])
    sc.send()
    sc.wait_idle()

    # Pass 1 and pass 2 of a pending three-read job whose earlier passes are lost
    for named_read in (1, 2):
        jobs = lost_run(4, slots=(2,))
        three = loss_job(sc, tags(), 2, reads=3)
        last = loss_job(sc, tags(), 2)
        sc.wait_cmd(last)
        sc.read_status_settled()
        for read in range(named_read, 3):
            sc.item(three, read)
        sc.passes(last)
        sc.send()
        sc.wait_idle()

    # Nine lost, the tenth named, with soft jobs in flight
    jobs = lost_run(10, slots=(3, 3, 1))
    sc.passes(jobs[9])
    sc.send()
    sc.wait_idle()

    # Four one-beat jobs fill the jobs in flight and close one after another, and the first beat of a
    # tag 0 job then comes as soon as its command is admitted, before its dispatch
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0)
    for tag in (1, 2, 3, 4):
        sc.decode(tag, 4, 0, 31, [1])
    sc.wait_input()
    sc.decode(0, 4, 0, 31, [1])
    sc.wait_idle()
    read_drops(sc)


@test
def framing_stray_idle(sc):
    """Stray beats while no job is admitted, and in the first cycle after reset."""
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    sc.profile(0, 0, 0, HARD)
    sc.wait_idle()
    image = sc.decode_image(0, 0, [0])
    for gap in (10, 0):
        sc.knobs(in_gap=gap, out_stall=10, cpl_stall=10)
        clear_drops(sc)
        sc.item(None, tag=7, pass_index=0, beats=2, image=image)
        sc.item(None, tag=7, pass_index=0, beats=3, first=False, image=image)
        sc.item(None, tag=200, pass_index=2, beats=1, image=image)
        sc.item(None, tag=0, pass_index=3, beats=4, tlast_at=1, image=image)
        sc.send()
        sc.wait_idle()
        read_drops(sc)

    # After a job has completed, beats naming it and its next pass
    clear_drops(sc)
    job = sc.decode(9, 0, 0, 0, [1])
    sc.wait_idle()
    sc.item(None, tag=job.tag, pass_index=0, beats=2, image=job.image)
    sc.item(None, tag=job.tag, pass_index=1, beats=2, image=job.image)
    sc.send()
    sc.wait_idle()
    read_drops(sc)

    # A run of stray beats from the first cycle after reset, with and without a command there. Each
    # reset cuts off a three-read job (tag 0x37) that has taken its pass 0 and a job (tag 0x38) that
    # waits for its pass, and the beats after reset name their next passes.
    for round_index in range(4):
        sc.profile(2, 0, 0, HARD | SOFT3)
        waiting = sc.command(0x37, 2, reads=3, image=sc.decode_image(0, 0, [1, 0, 0]), passes=False, send=False)
        behind = sc.command(0x38, 2, image=sc.decode_image(0, 0, [1]), passes=False, send=False)
        sc.item(waiting, 0)
        sc.send()
        sc.wait_cmd(behind)
        sc.wait_input()
        cycles = 1 if round_index % 2 == 0 else int(sc.rng.integers(2, 6))
        if round_index < 2:
            sc.reset(cycles=cycles, first_read=k.REG_DROP_COUNT,
                     first_stray=dict(tag=0x37, pass_index=1, beats=3, image=waiting.image, read=1))
        else:
            reset_image = sc.decode_image(RESET.code, RESET.shortening, [2])
            sc.reset(cycles=cycles, first_read=k.REG_ID, first_beat=True,
                     first_job_args=dict(tag=0x38, slot=0, reads=1, opcode=k.OP_DECODE, image=reset_image))
        sc.wait_idle()
        read_drops(sc)


# Profiles of the random loss run: (code, shortening, policy), every route on every code
RANDOM_LOSS_SLOTS = (
    (0, 0, HARD),
    (1, 17, HARD | SOFT3),
    (2, 0, HARD),
    (0, 5, SOFT1),
    (1, 0, SOFT3),
    (2, 300, SOFT1),
    (1, 0, HARD | SOFT1),
    (2, 101, SOFT3),
)


@test
def framing_random_loss(sc, count=320):
    """Random traffic on every code and route whose passes are lost, cut short, sent late and sent
    again for closed jobs, with runs of one to eight jobs that lose every pass."""
    for slot, (code, shortening, policy) in enumerate(RANDOM_LOSS_SLOTS):
        sc.profile(slot, code, shortening, policy, kmax=3)
    sc.wait_idle()
    tags = Tags(0)
    made = 0
    since_idle = 0

    def new_job(slot=None, lose=False):
        nonlocal made
        slot = int(sc.rng.integers(0, k.NUM_SLOTS)) if slot is None else slot
        code, shortening, policy = RANDOM_LOSS_SLOTS[slot]
        made += 1
        if sc.rng.random() < 0.15:
            image = sc.encode_image(code, shortening)
            return sc.command(tags(), slot, opcode=k.OP_ENCODE, image=image, passes=False, send=False)
        reads = 1
        if policy & SOFT3 and (policy == SOFT3 or sc.rng.random() < 0.6):
            reads = 3
        weights = [int(sc.rng.integers(0, t_max(code) + 2)) for _ in range(reads)]
        image = sc.decode_image(code, shortening, weights)
        return sc.command(tags(), slot, reads=reads, image=image, passes=False, send=False)

    def send_passes(job, after_open):
        """The job's passes, one of them broken now and then. Returns whether the last one is left
        open or missing, so that only a later first beat can close it."""
        count = 1 if job.op == k.OP_ENCODE else job.reads
        beats = sc._pass_beats(job)
        roll = sc.rng.random()
        broken = int(sc.rng.integers(0, count)) if roll < 0.3 else -1
        # Beats without a first beat would be data of a pass left open
        if not after_open and sc.rng.random() < 0.08:
            sc.item(None, tag=job.tag, pass_index=0, beats=int(sc.rng.integers(1, 4)), first=False,
                    image=job.image, gate=job.index)
        for read in range(count):
            if read != broken:
                sc.item(job, read)
                continue
            shape = int(sc.rng.integers(0, 5 if beats > 1 else 3))
            if shape == 0:
                # Lost
                if read == count - 1:
                    return True
            elif shape == 1:
                # Late, with or without TLAST on its last beat
                extra = int(sc.rng.integers(1, 4))
                sc.item(job, read, beats=beats + extra,
                        tlast_at=beats + extra - 1 if sc.rng.random() < 0.5 else 0xFFFF)
            elif shape == 2:
                sc.item(job, read, tlast_at=0xFFFF)
            elif shape == 3:
                sc.item(job, read, tlast_at=int(sc.rng.integers(0, beats - 1)))
            else:
                # Cut short by the next first beat
                sc.item(job, read, beats=int(sc.rng.integers(1, beats)), tlast_at=0xFFFF)
                if read == count - 1:
                    return True
        return False

    while made < count:
        sc.knobs(in_gap=int(sc.rng.choice([0, 5, 20, 40])), out_stall=int(sc.rng.choice([0, 10, 40, 70])),
                 cpl_stall=int(sc.rng.choice([0, 10, 40, 70])), cmd_gap=int(sc.rng.integers(0, 20)))
        episode = []
        waiting = False
        for _ in range(int(sc.rng.integers(4, 12))):
            if sc.rng.random() < 0.1:
                run = [new_job() for _ in range(int(sc.rng.integers(1, 9)))]
                episode += run
                waiting = True
                continue
            job = new_job()
            episode.append(job)
            waiting = send_passes(job, waiting)
        if waiting:
            job = new_job()
            episode.append(job)
            sc.passes(job)
        sc.send()
        since_idle += len(episode)

        # A pass of a closed job sent again, then its tag taken by a new command
        if sc.rng.random() < 0.35:
            stale = episode[int(sc.rng.integers(0, len(episode)))]
            read = int(sc.rng.integers(0, 1 if stale.op == k.OP_ENCODE else stale.reads))
            beats = sc._pass_beats(stale)
            sc.item(None, tag=stale.tag, pass_index=read, beats=int(sc.rng.integers(1, beats + 1)), image=stale.image,
                    read=read)
            sc.send()
            sc.wait_cpl(stale)
            sc.wait_input(presented=True)
            slot = int(sc.rng.integers(0, k.NUM_SLOTS))
            code, shortening, policy = RANDOM_LOSS_SLOTS[slot]
            reads = 3 if policy == SOFT3 else 1
            weights = [int(sc.rng.integers(0, t_max(code) + 1)) for _ in range(reads)]
            sc.command(stale.tag, slot, reads=reads, image=sc.decode_image(code, shortening, weights))
            made += 1
        if since_idle > 40 or sc.rng.random() < 0.3:
            sc.wait_idle()
            sc.read(k.REG_DROP_COUNT)
            since_idle = 0
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    sc.read(k.REG_IRQ_STATUS)
    for slot in range(k.NUM_SLOTS):
        sc.read(k.corrected_addr(slot))
        sc.read(k.uncorrectable_addr(slot))


@test
def framing_held_cases(sc):
    """A first beat held behind four jobs that wait for lost passes, meeting an abort or a reset, and
    first beats of a live owner's passes sent for an INVALID command with its tag."""
    loss_setup(sc)
    tags = Tags(80)

    def held_run(slots=(0,), named_slot=0, named_reads=1):
        jobs = [loss_job(sc, tags(), slots[index % len(slots)]) for index in range(4)]
        jobs.append(loss_job(sc, tags(), named_slot, reads=named_reads))
        sc.wait_cmd(jobs[-1])
        sc.read_status_settled()
        return jobs

    # Aborts while the beat is held. Completions are held from before the beat, so the jobs ahead
    # cannot free an index and the beat stays held until the release. Only jobs behind the first
    # of the four are aborted, because its own completion may already be on the port.
    rounds = (
        ((0,), 0, 1, (4,), 10),
        ((0,), 0, 1, (2,), 0),
        ((1, 0), 2, 3, (1, 4), 20),
        ((0, 4), 1, 1, (3, 4), 10),
    )
    for slots, named_slot, named_reads, aborted, gap in rounds:
        sc.knobs(in_gap=gap, out_stall=10, cpl_stall=10)
        clear_drops(sc)
        jobs = held_run(slots, named_slot, named_reads)
        sc.pin_completions(True)
        named = sc.passes(jobs[4])
        sc.send(through=named[0])
        sc.wait_input(presented=True)
        sc.delay(24)
        for index in aborted:
            sc.abort(jobs[index].tag)
        sc.delay(8)
        sc.pin_completions(False)
        sc.send()
        sc.wait_idle()
        read_drops(sc)

    # Reset while the beat is held. The flash model keeps the same beat on the port through a
    # one-cycle reset, where it must be taken at once as stray, and the rest of its pass follows.
    for named_slot in (0, 1):
        sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
        clear_drops(sc)
        jobs = held_run(named_slot=named_slot)
        sc.pin_completions(True)
        named = jobs[4]
        held = sc.item(named, 0)
        sc.send()
        sc.wait_input(presented=True)
        sc.delay(16)
        sc.reset(cycles=1, first_read=k.REG_DROP_COUNT,
                 first_stray=dict(tag=named.tag, pass_index=0, beats=held.beats, image=named.image, read=0))
        sc.pin_completions(False)
        sc.wait_idle()
        read_drops(sc)
        loss_setup(sc)

    # First beats of a live owner's passes sent for an INVALID command with the owner's tag. Each
    # round gives the owner's reads, the reads sent by the owner itself, the read sent for the
    # INVALID command, and the weights of the owner's reads.
    code, shortening = LOSS_CODES[2]
    owner_rounds = (
        (3, (0, 2), 1, (t_max(code) + 3, 1, 1)),
        (3, (0, 2), 1, (1, 0, 0)),
        (1, (), 0, (2,)),
        (3, (0,), 2, (t_max(code) + 3, 1, 1)),
        (3, (1, 2), 0, (t_max(code) + 3, 0, 0)),
    )
    for reads, own_reads, sent_read, weights in owner_rounds:
        sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
        clear_drops(sc)
        owner = sc.command(tags(), 2, reads=reads, image=sc.decode_image(code, shortening, list(weights)),
                           passes=False, send=False)
        sc.wait_cmd(owner)
        invalid = sc.command(owner.tag, 0, reads=reads, image=owner.image, passes=False, send=False)
        for read in sorted(own_reads + (sent_read,)):
            if read == sent_read:
                sc.item(None, tag=owner.tag, pass_index=read, beats=sc._pass_beats(owner), image=owner.image,
                        read=read, gate=invalid.index)
            else:
                sc.item(owner, read)
        sc.send()
        good_jobs(sc, tags, 1, slot=0, code=0)
        sc.wait_idle()
        read_drops(sc)


# Commands and tags
@test
def invalid_commands(sc):
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    sc.profile(0, 1, 0, HARD)
    sc.profile(3, 1, 0, 0)
    sc.profile(4, 0, 5, HARD)
    tags = Tags(30)
    image = sc.decode_image(1, 0, [1])
    for opcode, reads in ((2, 1), (3, 1), (0, 0), (0, 2), (1, 3), (1, 0), (1, 2), (3, 3)):
        sc.command(tags(), 5, reads=reads, opcode=opcode, image=image)
        good_jobs(sc, tags, 1, slot=0, code=1)
    sc.wait_idle()
    # An INVALID command whose beats are sent anyway: every beat is stray
    bad = sc.command(tags(), 2, reads=1, opcode=2, image=image)
    nxt = sc.command(tags(), 0, image=sc.decode_image(1, 0, [2]), passes=False, send=False)
    sc.item(bad, 0, tag=bad.tag, image=image, gate=nxt.index)
    sc.passes(nxt)
    sc.send()
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    # No applicable stage: INVALID at dispatch, passes still consumed; ENCODE ignores the policy
    sc.decode(tags(), 3, 1, 0, [1])
    sc.decode(tags(), 3, 1, 0, [0, 1, 1], reads=3)
    sc.encode(tags(), 3, 1, 0)
    good_jobs(sc, tags, 1, slot=0, code=1)
    sc.wait_idle()
    # Three reads with SOFT1 alone: SOFT1 still applies, so the command is not INVALID
    sc.profile(6, 1, 0, SOFT1)
    sc.decode(tags(), 6, 1, 0, [0, 1, 1], reads=3)
    sc.profile(7, 1, 0, HARD | SOFT1)
    sc.decode(tags(), 7, 1, 0, [9, 0, 0], reads=3)
    good_jobs(sc, tags, 1, slot=0, code=1)
    sc.wait_idle()
    # Duplicate of a live tag, with the owner held back by its passes
    owner = sc.decode(77, 0, 1, 0, [2], send=False)
    sc.wait_cmd(owner)
    dup = sc.decode(77, 4, 0, 5, [1], send=False)
    sc.wait_cmd(dup)
    sc.send()
    sc.wait_idle()
    # An abort of that tag reaches only the owner
    owner = sc.decode(78, 0, 1, 0, [2], send=False)
    sc.wait_cmd(owner)
    dup = sc.decode(78, 4, 0, 5, [1], send=False)
    sc.wait_cmd(dup)
    sc.abort(78)
    sc.send()
    good_jobs(sc, tags, 1, slot=0, code=1)
    sc.wait_idle()
    sc.read(k.REG_DROP_COUNT)
    sc.read(k.REG_IRQ_STATUS)


@test
def tag_reuse_cycle(sc):
    """A tag reused in the cycle of its completion handshake, and around it."""
    sc.profile(0, 0, 0, HARD)
    tags = Tags(1)
    for delta in (0, 1, -1, 2, 0, 1, 0, 0):
        sc.wait_idle()
        sc.hold_completions(True)
        sc.decode(9, 0, 0, 0, [1])
        sc.command_at_completion(9, 0, image=sc.decode_image(0, 0, [2]), delta=delta)
        sc.hold_completions(False)
        good_jobs(sc, tags, 1, slot=0, code=0)
        sc.wait_idle()
    sc.read(k.REG_IRQ_STATUS)


def abort_setup(sc):
    sc.profile(0, 1, 0, HARD)
    sc.profile(1, 1, 0, 0)
    sc.profile(2, 1, 0, HARD | SOFT3)
    return Tags(50)


def abort_sweep(sc, tags, slot, weights, short):
    """Aborts at every cycle of the life of one kind of job, then every ninth cycle up to 600."""
    for offset in list(range(0, 250)) + list(range(250, 600, 9)):
        image = sc.decode_image(1, 0, weights)
        job = sc.command(tags(), slot, image=image, passes=False, send=False)
        sc.item(job, 0, tlast_at=2 if short else None)
        sc.send()
        sc.wait_cmd(job)
        sc.delay(offset)
        sc.abort(job.tag)
        # The tail of a short pass is stray and is taken only once the next job is dispatched
        if short:
            sc.decode(tags(), 0, 1, 0, [1])
        sc.wait_idle()
    sc.read(k.REG_IRQ_STATUS)


@test
def abort_sweep_ok(sc):
    """Aborts before dispatch, of a pending job, of tags not live, around an admission, and over the
    life of an OK job."""
    tags = abort_setup(sc)
    # Aborts that land before anything of the job could be presented
    job = sc.decode(tags(), 0, 1, 0, [1], send=False)
    sc.wait_cmd(job)
    sc.abort(job.tag)
    sc.send()
    sc.wait_idle()
    # Pending behind four jobs that wait for their passes
    held = [sc.decode(tags(), 0, 1, 0, [1], send=False) for _ in range(4)]
    job = sc.decode(tags(), 0, 1, 0, [2], send=False)
    sc.wait_cmd(job)
    sc.abort(job.tag)
    sc.send()
    sc.wait_idle()
    # Tag not live, and a refused write
    sc.abort(held[0].tag)
    sc.abort(0xEE)
    sc.abort(tags(), strb=0x3)
    # Aborts timed around the admission of the command they name
    for delta in (-2, -1, 0, 1, 2, 0, 1, 0):
        sc.abort_in_admission_cycle(0, tags(), sc.decode_image(1, 0, [1]), delta=delta)
        sc.wait_idle()
    abort_sweep(sc, tags, 0, [1], False)


@test
def abort_sweep_invalid(sc):
    """The abort sweep over a job found INVALID at dispatch."""
    abort_sweep(sc, abort_setup(sc), 1, [1], False)


@test
def abort_sweep_uncorrectable(sc):
    """The abort sweep over an UNCORRECTABLE job."""
    abort_sweep(sc, abort_setup(sc), 2, [20], False)


@test
def abort_sweep_framing(sc):
    """The abort sweep over a FRAMING_ERROR job with a short pass."""
    abort_sweep(sc, abort_setup(sc), 0, [1], True)


# Profiles
@test
def profile_same_cycle(sc):
    """Commits timed against an admission naming the slot, and one on another slot."""
    tags = Tags(3)
    policies = (HARD, SOFT1)
    sc.profile(4, 0, 9, SOFT1)
    sc.profile(5, 0, 9, SOFT1)
    for round_index, delta in enumerate((0, -1, 1, 0, 2, 0, -2, 0, 0, 1, 0, 0)):
        slot = 4 if round_index % 6 != 5 else 5
        sc.wait_idle()
        sc.profile(slot, 0, 9, policies[round_index % 2], commit=False)
        sc.commit_in_admission_cycle(slot, tags(), sc.decode_image(0, 9, [2]), delta=delta)
        good_jobs(sc, tags, 1, slot=0, code=2)
        sc.wait_idle()
        sc.read(k.REG_COMMIT_STATUS)
        sc.read(k.live_addr(slot))
    sc.read(k.REG_IRQ_STATUS)


@test
def profile_second_commit(sc):
    sc.knobs(in_gap=5, out_stall=5, cpl_stall=5)
    tags = Tags(60)
    sc.profile(1, 1, 3, HARD)
    sc.profile(2, 0, 0, HARD)
    sc.wait_idle()
    first = [sc.decode(tags(), 1, 1, 3, [2], send=False) for _ in range(2)]
    sc.wait_cmd(first[-1])
    sc.read(k.live_addr(1))
    sc.profile(1, 1, 40, HARD)
    sc.read(k.REG_COMMIT_STATUS)
    sc.wait_cmd(sc.decode(tags(), 1, 1, 40, [1], send=False))
    sc.write(k.staging_addr(1, 0), cfg_word(1, 77, 5, 4, 4, HARD), expect=0)
    sc.commit(1)
    sc.check_pending(1, True)
    sc.read(k.REG_COMMIT_STATUS)
    sc.write(k.staging_addr(1, 0), cfg_word(1, 78, 5, 4, 4, HARD), expect=1)
    sc.write(k.staging_addr(1, 1), 0x0000_0505, expect=1)
    sc.commit(1)
    sc.wait_cmd(sc.decode(tags(), 2, 0, 0, [1], send=False))
    sc.check_pending(1, True)
    sc.decode(tags(), 1, 1, 77, [3], send=False)
    sc.delay(40)
    sc.check_pending(1, True)
    sc.send()
    sc.wait_idle()
    sc.check_pending(1, False)
    sc.read(k.REG_COMMIT_STATUS)
    sc.read(k.bank_addr(1, 0, 0))
    sc.read(k.bank_addr(1, 1, 0))
    sc.read(k.live_addr(1))
    sc.read(k.REG_IRQ_STATUS)
    # Same again with the traffic of other slots flowing while slot 1 waits
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0)
    block = [sc.decode(tags(), 1, 1, 77, [1], send=False) for _ in range(2)]
    sc.wait_cmd(block[-1])
    sc.profile(1, 1, 12, HARD)
    sc.profile(1, 1, 13, HARD)
    sc.check_pending(1, True)
    sc.decode(tags(), 2, 0, 0, [2], send=False)
    sc.decode(tags(), 2, 0, 0, [3], send=False)
    sc.decode(tags(), 1, 1, 13, [1], send=False)
    sc.send()
    sc.wait_idle()
    sc.read(k.REG_COMMIT_STATUS)


@test
def profile_registers(sc):
    sc.read(k.REG_ID)
    for slot in range(k.NUM_SLOTS):
        for word in range(4):
            sc.read(k.staging_addr(slot, word))
            sc.read(k.bank_addr(slot, 0, word))
            sc.read(k.bank_addr(slot, 1, word))
            sc.write(k.bank_addr(slot, int(sc.rng.integers(0, 2)), word), 0)
    sc.read(k.REG_COMMIT_STATUS)
    for addr in (k.REG_ABORT, k.REG_COMMIT, k.REG_PARITY_INJECT):
        sc.read(addr)
    for addr in (k.REG_ID, k.REG_STATUS, k.REG_COMMIT_STATUS, k.live_addr(3)):
        sc.write(addr, 0xFFFF_FFFF)
    for addr in (0x01C, 0x024, 0x026, 0x028, 0x03C, 0x060, 0x0FC, 0x130, 0x13C, 0x2F0, 0x300, 0x3FC, 0x408, 0x4FC, 0x52C,
                 0x53C, 0x700, 0xFFC, 0x102, 0x501):
        sc.read(addr)
        sc.write(addr, 0)
    # Field ranges
    slot = 6
    cfg = cfg_word(1, 100, 5, 4, 4, HARD)
    sc.write(k.staging_addr(slot, 0), cfg, expect=0)
    bad_cfgs = [
        cfg_word(3, 0, 5, 4, 4, HARD),
        cfg_word(0, 45, 5, 4, 4, HARD),
        cfg_word(1, 191, 5, 4, 4, HARD),
        cfg_word(2, 813, 5, 4, 4, HARD),
        cfg_word(2, 1023, 5, 4, 4, HARD),
        cfg_word(1, 0, 0, 4, 4, HARD),
        cfg_word(1, 0, 9, 4, 4, HARD),
        cfg_word(1, 0, 5, 0, 4, HARD),
        cfg_word(1, 0, 5, 9, 4, HARD),
        cfg_word(1, 0, 5, 4, 0, HARD),
        cfg_word(1, 0, 5, 4, 15, HARD),
        cfg | 1 << 2,
        cfg | 1 << 3,
        cfg | 1 << 14,
        cfg | 1 << 15,
        cfg_word(1, 0, 5, 0, 4, HARD, TABLE),
        cfg_word(1, 0, 5, 9, 4, HARD, TABLE),
        cfg_word(1, 0, 5, 4, 0, HARD, TABLE),
    ]
    good_cfgs = [
        cfg_word(0, 44, 1, 1, 1, 0),
        cfg_word(1, 190, 8, 8, 8, 7),
        cfg_word(2, 812, 8, 1, 8, 5),
        cfg_word(2, 0, 1, 8, 1, 2),
        cfg | 1 << 31,
        cfg_word(0, 44, 1, 1, 1, 0, TABLE),
        cfg_word(2, 812, 8, 8, 8, 7, TABLE),
    ]
    for value in bad_cfgs:
        sc.write(k.staging_addr(slot, 0), value, expect=1)
        sc.read(k.staging_addr(slot, 0))
    for value in good_cfgs:
        sc.write(k.staging_addr(slot, 0), value, expect=0)
        sc.read(k.staging_addr(slot, 0))
    # Byte strobes merge before the check
    sc.write(k.staging_addr(slot, 0), cfg_word(0, 44, 5, 4, 4, HARD), expect=0)
    sc.write(k.staging_addr(slot, 0), 0xFFFF_FFC3, strb=0x1, expect=1)
    sc.write(k.staging_addr(slot, 0), 0x0000_00C1, strb=0x1, expect=0)
    sc.write(k.staging_addr(slot, 0), 0xFFFF_FFFF, strb=0x0, expect=0)
    sc.write(k.staging_addr(slot, 0), 0x0090_0000, strb=0x4, expect=1)
    sc.write(k.staging_addr(slot, 0), 0x0080_0000, strb=0x4, expect=1)
    sc.write(k.staging_addr(slot, 0), 0x0085_0000, strb=0x4, expect=0)
    sc.read(k.staging_addr(slot, 0))
    # ALGORITHM shares byte 3 with lambda and the policy
    sc.write(k.staging_addr(slot, 0), 0x9400_0000, strb=0x8, expect=0)
    sc.read(k.staging_addr(slot, 0))
    sc.write(k.staging_addr(slot, 0), 0x9000_0000, strb=0x8, expect=1)
    sc.write(k.staging_addr(slot, 0), 0x1400_0000, strb=0x8, expect=0)
    sc.read(k.staging_addr(slot, 0))
    # Map entries: -16 is refused, -15 and +15 are fine, and bits outside the entries are reserved
    for word, entries in ((1, 2), (2, 4), (3, 4)):
        for entry in range(entries):
            sc.write(k.staging_addr(slot, word), 0x10 << (8 * entry), expect=1)
            sc.write(k.staging_addr(slot, word), 0x20 << (8 * entry), expect=1)
            sc.write(k.staging_addr(slot, word), 0x11 << (8 * entry), expect=0)
            sc.write(k.staging_addr(slot, word), 0x0F << (8 * entry), expect=0)
        sc.read(k.staging_addr(slot, word))
    # The tracking limit in MAP1 [31:16] takes 0 to 1023, also when a strobe merges it
    sc.write(k.staging_addr(slot, 1), 0x0400_0000, expect=1)
    sc.write(k.staging_addr(slot, 1), 0xFFFF_0F0F, expect=1)
    sc.write(k.staging_addr(slot, 1), 0x03FF_0F0F, expect=0)
    sc.read(k.staging_addr(slot, 1))
    sc.write(k.staging_addr(slot, 1), 0x0400_0000, strb=0x8, expect=1)
    sc.write(k.staging_addr(slot, 1), 0x0001_0000, strb=0x4, expect=0)
    sc.read(k.staging_addr(slot, 1))
    sc.write(k.staging_addr(slot, 1), 0x0000_0F0F, expect=0)
    # Write-only controls with partial strobes, and a refused parity store
    sc.commit(slot, strb=0x1)
    sc.inject(slot, 3, 0)
    sc.inject(slot, 0, 0, strb=0x7)
    sc.abort(3, strb=0x8)
    sc.read(k.REG_COMMIT_STATUS)
    sc.read(k.bank_addr(slot, 0, 0))
    sc.commit(slot)
    sc.read(k.REG_COMMIT_STATUS)
    for word in range(4):
        sc.read(k.bank_addr(slot, 1, word))
    # Enable register
    sc.write(k.REG_IRQ_ENABLE, 0xFFFF_FFFF)
    sc.read(k.REG_IRQ_ENABLE)
    sc.write(k.REG_IRQ_ENABLE, 0x0000_0000, strb=0x2)
    sc.read(k.REG_IRQ_ENABLE)
    sc.write(k.REG_IRQ_ENABLE, 0x0000_0005, strb=0x1)
    sc.read(k.REG_IRQ_ENABLE)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    sc.write(k.REG_IRQ_STATUS, k.IRQ_COMMIT)
    sc.read(k.REG_IRQ_STATUS)
    # A job on the changed slot uses the committed profile
    sc.decode(1, slot, 1, 44, [1])
    sc.wait_idle()
    sc.read(k.REG_STATUS)
    for slot_index in range(k.NUM_SLOTS):
        sc.read(k.live_addr(slot_index))
        sc.read_counters(slot_index)


@test
def profile_parity(sc):
    sc.knobs(in_gap=5, out_stall=5, cpl_stall=5)
    tags = Tags(90)
    sc.profile(0, 1, 0, HARD)
    sc.profile(1, 1, 0, HARD)
    # A flip on the admission bank before the command
    for word in range(4):
        sc.wait_idle()
        bank = 1
        sc.inject(0, bank, word)
        sc.read(k.bank_addr(0, bank, word))
        sc.decode(tags(), 0, 1, 0, [1])
        sc.encode(tags(), 0, 1, 0)
        good_jobs(sc, tags, 1, slot=1, code=1)
        sc.wait_idle()
        sc.inject(0, bank, word)
        sc.read(k.bank_addr(0, bank, word))
        sc.decode(tags(), 0, 1, 0, [2])
    sc.wait_idle()
    # A flip on the bank of a job that waits behind four others
    for _ in range(4):
        sc.decode(tags(), 1, 1, 0, [1], send=False)
    victim = sc.decode(tags(), 0, 1, 0, [1], send=False)
    sc.wait_cmd(victim)
    sc.delay(20)
    sc.inject(0, 1, 0)
    sc.send()
    sc.wait_idle()
    sc.inject(0, 1, 0)
    # A corrupted staging word is carried into the bank by a commit
    sc.write(k.staging_addr(0, 0), cfg_word(1, 20, 5, 4, 4, HARD), expect=0)
    sc.inject(0, 2, 2)
    sc.read(k.staging_addr(0, 2))
    sc.commit(0)
    sc.read(k.bank_addr(0, 0, 2))
    sc.decode(tags(), 0, 1, 20, [1])
    sc.wait_idle()
    # Writing the staging word again restores its parity
    sc.write(k.staging_addr(0, 2), k.RESET_PROFILE[2], expect=0)
    sc.read(k.staging_addr(0, 2))
    sc.commit(0)
    sc.decode(tags(), 0, 1, 20, [1])
    # A flip on the other bank does nothing to the jobs
    sc.wait_idle()
    sc.inject(0, 0, 1)
    sc.decode(tags(), 0, 1, 20, [2])
    sc.wait_idle()
    sc.read(k.REG_IRQ_STATUS)


@test
def profile_bank_select(sc):
    """Each round commits a new shortening under traffic; every job must use its own bank."""
    sc.knobs(in_gap=15, out_stall=15, cpl_stall=15)
    tags = Tags(0)
    slot = 3
    rounds = []
    sc.profile(slot, 1, 0, HARD)
    for round_index in range(12):
        code = 1 if round_index % 3 else 0
        c = codes.CODES[code]
        shortening = int(sc.rng.integers(0, c.k))
        # The bank this commit overwrites was last used two rounds ago
        if len(rounds) >= 2:
            sc.wait_cpl(rounds[-2][-1])
        sc.profile(slot, code, shortening, HARD)
        jobs = []
        for _ in range(int(sc.rng.integers(2, 6))):
            weight = int(sc.rng.integers(0, t_max(code) + 1))
            if sc.rng.random() < 0.3:
                jobs.append(sc.encode(tags(), slot, code, shortening))
            else:
                jobs.append(sc.decode(tags(), slot, code, shortening, [weight]))
            if sc.rng.random() < 0.5:
                good_jobs(sc, tags, 1, slot=0, code=2)
        sc.wait_cmd(jobs[-1])
        rounds.append(jobs)
    sc.wait_idle()
    sc.read(k.REG_COMMIT_STATUS)
    sc.read(k.REG_IRQ_STATUS)



# Profile words at a pending commit's flip and after reset
def random_profile_word(sc, word):
    """A legal profile word: a (63,45) HARD CFG, or maps drawn at random with tracking off."""
    if word == 0:
        return cfg_word(0, int(sc.rng.integers(0, 45)), int(sc.rng.integers(1, 9)), int(sc.rng.integers(1, 9)),
                        int(sc.rng.integers(1, 9)), HARD)
    entries = [int(value) for value in sc.rng.integers(-15, 16, 8)]
    if word == 1:
        return map1_word(entries[:2])
    return map3_words(entries)[word - 2]


def fresh_profile(sc, avoid):
    """Four profile words, each unlike the same word of every profile in avoid."""
    words = []
    for word in range(4):
        value = random_profile_word(sc, word)
        while any(value == profile.words[word] for profile in avoid):
            value = random_profile_word(sc, word)
        words.append(value)
    return words


def write_staging(sc, slot, words):
    for word, value in enumerate(words):
        sc.write(k.staging_addr(slot, word), value, expect=0)


def admission_profile(sc, slot):
    return sc.gens[sc.bank_gen[slot][sc.admission[slot]]]


def flip_round(sc, tags, slot, word, kind, offset):
    """Hold a job on the admission bank, commit twice so that the second commit waits for that job,
    and make one access to the slot's word around the flip that the job's completion brings."""
    sc.wait_idle()
    sc.pin_completions(True)
    old = admission_profile(sc, slot)
    holder = sc.decode(tags(), slot, old.code, old.shortening, [1])
    sc.wait_cmd(holder)
    target = 1 - sc.admission[slot]
    write_staging(sc, slot, fresh_profile(sc, [old, sc.staging[slot], sc.gens[sc.bank_gen[slot][target]]]))
    sc.commit(slot)
    committed = fresh_profile(sc, [old, sc.staging[slot], admission_profile(sc, slot)])
    write_staging(sc, slot, committed)
    sc.commit(slot)
    sc.check_pending(slot, True)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
    if kind == "staging":
        sc.access_at_flip(holder, k.staging_addr(slot, word), offset)
    elif kind == "bank":
        # The first commit flipped at once, so the pending one fills the holder's bank
        sc.access_at_flip(holder, k.bank_addr(slot, 1 - target, word), offset)
    else:
        value = random_profile_word(sc, word)
        while value == committed[word]:
            value = random_profile_word(sc, word)
        sc.access_at_flip(holder, k.staging_addr(slot, word), offset, data=value)
    sc.pin_completions(False)

    # The next job of the slot binds the bank that the commit wrote, which keeps the staging
    # profile as it stood at the flip
    new = admission_profile(sc, slot)
    sc.decode(tags(), slot, new.code, new.shortening, [int(sc.rng.integers(0, t_max(0) + 1))])
    sc.wait_idle()
    sc.read(k.REG_COMMIT_STATUS)
    for index in range(4):
        sc.read(k.staging_addr(slot, index))
        sc.read(k.bank_addr(slot, target, index))
    sc.read(k.bank_addr(slot, 1 - target, word))


@test
def profile_flip_access(sc):
    """Reads of a staging and a bank word and staging writes whose setup phase is one cycle before,
    in and one cycle after the flip of a pending commit of their slot, on every word."""
    tags = Tags(20)
    slot = 5
    sc.profile(slot, 0, 12, HARD)
    sc.wait_idle()

    # Lag of irq behind a DONE event, and of the flip behind the drain
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_DONE)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
    sc.pin_completions(True)
    first = sc.decode(tags(), slot, 0, 12, [2])
    sc.wait_cmd(first)
    sc.irq_lag(first)
    sc.pin_completions(False)
    sc.wait_idle()
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_COMMIT)
    sc.pin_completions(True)
    old = admission_profile(sc, slot)
    holder = sc.decode(tags(), slot, old.code, old.shortening, [1])
    sc.wait_cmd(holder)
    sc.profile(slot, 0, 30, HARD)
    sc.profile(slot, 0, 7, HARD)
    sc.check_pending(slot, True)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
    sc.flip_lag(holder)
    sc.pin_completions(False)

    for word in range(4):
        for kind in ("staging", "bank", "write"):
            for offset in (-1, 0, 1):
                flip_round(sc, tags, slot, word, kind, offset)
    sc.read(k.REG_IRQ_STATUS)


# Partial writes after reset, each merged with the reset word into a legal one
RESET_PARTIAL_WRITES = ((0x0000_0001, 0x1), (0x0000_0003, 0x1), (0x0000_0F00, 0x2), (0x0500_0000, 0x8))


@test
def profile_reset_access(sc):
    """Profile word reads and writes in the first cycle after a reset with every store of the slot
    away from the reset profile, with the setup phase in the last reset cycle and in the first
    cycle after it."""
    sc.knobs(in_gap=10, out_stall=20, cpl_stall=20)
    tags = Tags(0)
    slot = 3
    kinds = ("staging", "bank0", "bank1", "write", "partial", "bank_write")
    for late in (False, True):
        for word in range(4):
            for index, kind in enumerate(kinds):
                sc.wait_idle()
                write_staging(sc, slot, fresh_profile(sc, [RESET, sc.staging[slot]]))
                sc.commit(slot)
                write_staging(sc, slot, fresh_profile(sc, [RESET, sc.staging[slot]]))
                sc.commit(slot)
                write_staging(sc, slot, fresh_profile(sc, [RESET, sc.staging[slot]] +
                                                      [sc.gens[gen] for gen in sc.bank_gen[slot]]))
                if (word + index) % 4:
                    profile = admission_profile(sc, slot)
                    for _ in range(int(sc.rng.integers(3, 8))):
                        weight = int(sc.rng.integers(0, t_max(0) + 1))
                        sc.decode(tags(), slot, profile.code, profile.shortening, [weight])
                    good_jobs(sc, tags, 2, slot=1, code=2)
                    sc.delay(int(sc.rng.integers(5, 400)))

                access = dict(addr=k.staging_addr(slot, word), late=late)
                if kind in ("bank0", "bank1"):
                    access["addr"] = k.bank_addr(slot, int(kind[-1]), word)
                elif kind == "write":
                    value = random_profile_word(sc, word)
                    if word == 0:
                        value = cfg_word(1, int(sc.rng.integers(0, 191)), 5, 4, 4, HARD)
                    access["data"] = value
                elif kind == "partial":
                    access["data"], access["strb"] = RESET_PARTIAL_WRITES[word]
                elif kind == "bank_write":
                    access.update(addr=k.bank_addr(slot, word % 2, word), data=0)
                image = sc.decode_image(2, 0, [int(sc.rng.integers(0, t_max(2) + 1))])
                cycles = 1 if index % 2 == 0 else int(sc.rng.integers(2, 6))
                sc.reset(cycles=cycles, first_access=access,
                         first_job_args=dict(tag=tags(), slot=slot, reads=1, opcode=k.OP_DECODE, image=image))
                sc.wait_idle()
                for store in range(4):
                    sc.read(k.staging_addr(slot, store))
                sc.read(k.bank_addr(slot, 0, word))
                sc.read(k.bank_addr(slot, 1, word))
                sc.read(k.REG_COMMIT_STATUS)

                # A job under the staging profile as the access left it
                sc.commit(slot)
                profile = admission_profile(sc, slot)
                sc.decode(tags(), slot, profile.code, profile.shortening,
                          [int(sc.rng.integers(0, t_max(profile.code) + 1))])
    sc.wait_idle()
    sc.read(k.REG_IRQ_STATUS)


# Traffic
def program_mixed_slots(sc):
    layout = []
    for slot in range(k.NUM_SLOTS):
        code = int(sc.rng.integers(0, 3))
        c = codes.CODES[code]
        shortening = int(sc.rng.choice([0, int(sc.rng.integers(0, c.k)), c.k - 1]))
        policy = int(sc.rng.choice([HARD, HARD, HARD | SOFT1, HARD | SOFT3, HARD | SOFT1 | SOFT3, SOFT1]))
        sc.profile(slot, code, shortening, policy)
        layout.append((code, shortening))
    return layout


def random_job(sc, tag, layout, slot=None, send=True):
    slot = int(sc.rng.integers(0, k.NUM_SLOTS)) if slot is None else slot
    code, shortening = layout[slot]
    c = codes.CODES[code]
    if sc.rng.random() < 0.3:
        return sc.encode(tag, slot, code, shortening, send=send)
    reads = 3 if sc.rng.random() < 0.25 else 1
    roll = sc.rng.random()
    length = c.n - shortening
    if roll < 0.8:
        weight = int(sc.rng.integers(0, min(t_max(code), length) + 1))
    else:
        weight = int(sc.rng.integers(0, max(1, length // 5) + 1))
    return sc.decode(tag, slot, code, shortening, [weight] + [int(sc.rng.integers(0, 8))] * (reads - 1),
                     reads=reads, send=send)


@test
def mixed_traffic(sc):
    sc.knobs(in_gap=30, out_stall=40, cpl_stall=40, cmd_gap=10)
    layout = program_mixed_slots(sc)
    tags = Tags(0)
    for count in range(300):
        random_job(sc, tags(), layout)
        if count == 150:
            sc.knobs(in_gap=5, out_stall=70, cpl_stall=70, cmd_gap=0)
    sc.wait_idle()
    for slot in range(k.NUM_SLOTS):
        sc.read(k.corrected_addr(slot))
        sc.read(k.uncorrectable_addr(slot))
    sc.read(k.REG_IRQ_STATUS)


@test
def reset_traffic(sc):
    sc.knobs(in_gap=10, out_stall=20, cpl_stall=20)
    tags = Tags(0)
    for round_index in range(5):
        layout = program_mixed_slots(sc)
        # With the interrupt enabled, irq is high when reset arrives
        sc.write(k.REG_IRQ_ENABLE, k.IRQ_MASK)
        for _ in range(int(sc.rng.integers(6, 20))):
            random_job(sc, tags(), layout)
        sc.delay(int(sc.rng.integers(5, 1500)))
        image = sc.decode_image(2, 0, [3])
        read_addr = k.REG_ID if round_index % 2 == 0 else k.staging_addr(0, 0)
        cycles = 1 if round_index % 2 == 0 else int(sc.rng.integers(2, 6))
        sc.reset(cycles=cycles, first_read=read_addr, first_beat=True,
                 first_job_args=dict(tag=tags(), slot=0, reads=1, opcode=k.OP_DECODE, image=image))
        sc.wait_idle()
        sc.read(k.staging_addr(0, 0))
        sc.read(k.bank_addr(0, 1, 0))
        sc.read(k.REG_COMMIT_STATUS)
        sc.read(k.REG_DROP_COUNT)
        sc.read(k.corrected_addr(0))
        sc.read(k.REG_IRQ_ENABLE)
    layout = program_mixed_slots(sc)
    for _ in range(20):
        random_job(sc, tags(), layout)
    sc.wait_idle()


@test
def throughput(sc):
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    sc.profile(0, 2, 0, HARD)
    sc.wait_idle()
    jobs = 200
    sc.mark_start()
    for tag in range(jobs):
        sc.decode(tag, 0, 2, 0, [int(sc.rng.integers(0, t_max(2) + 1))])
    sc.wait_idle()
    sc.mark_stop(jobs * codes.CODES[2].n, 28)


@test
def counters_irq(sc):
    sc.knobs(in_gap=5, out_stall=5, cpl_stall=5)
    tags = Tags(0)
    sc.profile(0, 0, 0, HARD)
    sc.profile(1, 1, 30, HARD | SOFT3)
    sc.profile(2, 0, 0, 0)
    sc.wait_idle()
    sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    for enable in (k.IRQ_DONE, k.IRQ_UNCORRECTABLE, k.IRQ_ERROR, k.IRQ_DROP, k.IRQ_COMMIT, k.IRQ_MASK, 0):
        sc.write(k.REG_IRQ_ENABLE, enable)
        sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
        sc.check_irq()
        sc.decode(tags(), 0, 0, 0, [2])
        sc.decode(tags(), 1, 1, 30, [40])
        sc.decode(tags(), 2, 0, 0, [0])
        nxt = sc.command(tags(), 0, image=sc.decode_image(0, 0, [1]), passes=False, send=False)
        sc.item(None, tag=250, pass_index=0, beats=2, image=nxt.image, gate=nxt.index)
        sc.passes(nxt)
        sc.send()
        sc.wait_idle()
        sc.read(k.REG_IRQ_STATUS)
        sc.check_irq()
        for bit in (k.IRQ_DONE, k.IRQ_UNCORRECTABLE, k.IRQ_ERROR, k.IRQ_DROP):
            sc.write(k.REG_IRQ_STATUS, bit)
            sc.read(k.REG_IRQ_STATUS)
            sc.check_irq()
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_MASK)
    sc.profile(3, 0, 0, HARD)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    sc.write(k.REG_IRQ_STATUS, 0xFFFF_FFFF, strb=0x0)
    sc.read(k.REG_IRQ_STATUS)
    sc.write(k.REG_IRQ_STATUS, 0xFFFF_FFFF)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    for slot in range(3):
        sc.read_counters(slot)
    sc.read(k.REG_DROP_COUNT)
    # Clearing writes, one per counter
    sc.write(k.corrected_addr(0), 0x55)
    sc.write(k.uncorrectable_addr(1), 0x0, strb=0x0)
    sc.write(k.histogram_addr(1, 3), 0x1)
    sc.read(k.corrected_addr(0))
    sc.read(k.uncorrectable_addr(1))
    sc.read(k.corrected_addr(1))
    sc.decode(tags(), 0, 0, 0, [3])
    sc.wait_idle()
    sc.read(k.corrected_addr(0))
    # A clear in the cycle of a counter update wins over it; one a cycle earlier or later does not.
    # Lag counts the cycles from the completion handshake to the end of the clearing access.
    # The first held completion is the one whose counter is cleared
    for round_index, lag in enumerate((2, 2, 1, 1, 3, 3, 0, 0, 2, 2)):
        sc.hold_completions(True)
        if round_index % 2 == 0:
            sc.decode(tags(), 0, 0, 0, [2])
            sc.decode(tags(), 1, 1, 30, [40])
            sc.clear_at_completion(k.corrected_addr(0), lag=lag)
        else:
            sc.decode(tags(), 1, 1, 30, [40])
            sc.decode(tags(), 0, 0, 0, [2])
            sc.clear_at_completion(k.uncorrectable_addr(1), lag=lag)
        sc.hold_completions(False)
        sc.wait_idle()
        sc.read(k.corrected_addr(0))
        sc.read(k.uncorrectable_addr(1))
        sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
    # An IRQ_STATUS clear in the cycle of a DONE event leaves the bit set
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_DONE)
    for _ in range(3):
        sc.hold_completions(True)
        sc.decode(tags(), 0, 0, 0, [1])
        sc.clear_at_completion(k.REG_IRQ_STATUS, k.IRQ_DONE)
        sc.hold_completions(False)
        sc.wait_idle()
        sc.read(k.REG_IRQ_STATUS)
        sc.check_irq()


@test
def commit_traffic(sc):
    """Commits on the slot of a gap-free (1023,813) HARD stream, first ones that flip at once,
    then a second commit before the drain. One job in eight carries a heavy pattern, and the
    profiles alternate between HARD and HARD with SOFT3, so the retry bit of those jobs shows
    which bank they decoded with."""
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    slot, code = 0, 2
    c = codes.CODES[code]
    policies = (HARD | SOFT3, HARD)
    sc.profile(slot, code, 0, HARD)
    sc.wait_idle()
    tags = Tags()
    jobs = []

    def stream(count, hold_last=False):
        for index in range(count):
            if sc.rng.random() < 0.125:
                weight = int(sc.rng.integers(c.j1 + 2, 3 * c.j1))
            else:
                weight = int(sc.rng.integers(0, t_max(code) + 1))
            hold = hold_last and index == count - 1
            jobs.append(sc.decode(tags(), slot, code, 0, [weight], send=not hold))
        return jobs[-1]

    def stage(round_index):
        sc.profile(slot, code, 0, policies[round_index % 2], commit=False)

    # The first jobs fill the block; the rest of the first stretch is the baseline
    warm_up, baseline, window, chunk = 30, 100, 40, 75
    stream(warm_up + baseline + chunk)
    sc.lost_window(op.WINDOW_BASELINE, jobs[warm_up], jobs[warm_up + baseline - 1])
    anchor = jobs[warm_up + baseline - 1]

    # Commits that flip at once. Each waits for the last job that may hold the bank it
    # overwrites, so the anchor is the last job queued before the previous commit.
    for round_index in range(4):
        stage(round_index)
        sc.wait_cpl(anchor)
        flips = sc.events.count(("flip", slot))
        sc.commit(slot)
        if sc.events.count(("flip", slot)) != flips + 1:
            raise acftxn.ScenarioError("an immediate commit did not flip at once")
        sc.lost_window(op.WINDOW_IMMEDIATE, jobs[anchor.index + 1], jobs[anchor.index + window])
        anchor = jobs[-1]
        stream(chunk)

    # A second commit before the drain: the last job of this stretch holds its pass back until
    # both commits are in, so the bank it is bound to is certainly still live
    held = stream(60, hold_last=True)
    sc.wait_cpl(anchor)
    sc.wait_cmd(held)
    stage(0)
    sc.commit(slot)
    stage(1)
    sc.commit(slot)
    if sc.pending[slot] is None:
        raise acftxn.ScenarioError("the second commit did not wait for the drain")
    sc.check_pending(slot, True)
    stream(60)
    sc.lost_window(op.WINDOW_PENDING, jobs[held.index - window // 2], jobs[held.index + window // 2])
    sc.wait_idle()
    sc.lost_check()
    if any(job.tag_uncertain for job in jobs):
        raise acftxn.ScenarioError("a tag came back while its owner may be live")
    sc.read(k.REG_COMMIT_STATUS)
    sc.read(k.live_addr(slot))
    sc.read(k.REG_IRQ_STATUS)


@test
def status_register(sc):
    """STATUS exact while every job in the block waits for a pass we hold back, from one job up
    to a full pending queue with a command refused at the port and back down, then within its
    bounds under stalled and under light traffic."""
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    sc.profile(0, 1, 0, HARD)
    sc.profile(1, 0, 0, HARD | SOFT3)
    sc.wait_idle()
    tags = Tags(0)
    held = []
    for _ in range(k.IN_FLIGHT + k.PENDING_DEPTH):
        slot = int(sc.rng.integers(0, 2))
        code = 1 - slot
        held.append(sc.decode(tags(), slot, code, 0, [int(sc.rng.integers(0, t_max(code) + 1))], send=False))
        sc.wait_cmd(held[-1])
        sc.read_status_settled()
    extra = sc.decode(tags(), 0, 1, 0, [2], send=False)
    sc.delay(100)
    sc.check_admitted(extra, False)
    sc.read_status_settled(refused=(extra,))
    sc.check_admitted(extra, False)
    sc.read(k.live_addr(0))
    sc.read(k.live_addr(1))
    # Release one job at a time; the first completion lets the refused command in
    for job in held + [extra]:
        sc.send(through=job.items[-1])
        sc.wait_cpl(job)
        if job is held[0]:
            sc.wait_cmd(extra)
        if job is not extra:
            sc.read_status_settled()
    sc.wait_idle()
    sc.read(k.REG_STATUS)
    # Bounds under traffic: stalled output and completion ports fill the queues, and light
    # traffic with gaps leaves them partly empty
    for in_gap, stall, cmd_gap in ((5, 70, 0), (20, 10, 95)):
        sc.knobs(in_gap=in_gap, out_stall=stall, cpl_stall=stall, cmd_gap=cmd_gap)
        for _ in range(80):
            slot = int(sc.rng.integers(0, 2))
            code = 1 - slot
            sc.decode(tags(), slot, code, 0, [int(sc.rng.integers(0, t_max(code) + 1))])
        for _ in range(40):
            sc.read(k.REG_STATUS)
            sc.delay(int(sc.rng.integers(0, 40)))
        sc.wait_idle()
        sc.read(k.REG_STATUS)


@test
def drop_count(sc):
    """Stray beats counted, saturation at 0xFFFF, the clear by any write and against a drop in
    the same cycle, and IRQ_STATUS.DROP with its enable and clear."""
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    sc.profile(0, 0, 0, HARD)
    sc.wait_idle()
    sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
    tags = Tags(0)

    def strays(runs):
        """Runs of stray beats ahead of a job, so that the ingress is waiting while they pass.
        A run is (beats, first): with first set it opens with a first beat naming a tag that
        no job owns."""
        job = sc.command(tags(), 0, image=sc.decode_image(0, 0, [1]), passes=False, send=False)
        for beats, first in runs:
            sc.item(None, tag=250, pass_index=int(sc.rng.integers(0, 3)), beats=beats, first=first,
                    tlast_at=beats - 1 if first else 0xFFFF, image=job.image, gate=job.index)
        sc.passes(job)
        sc.send()
        sc.wait_idle()

    def held_job():
        job = sc.command(tags(), 0, image=sc.decode_image(0, 0, [1]), passes=False, send=False)
        sc.wait_cmd(job)
        sc.delay(16)
        return job

    def timed(addr, data, offset):
        job = held_job()
        stray = sc.item(None, tag=251, beats=1, first=False, tlast_at=0xFFFF, image=job.image, gate=job.index)
        sc.stray_at_write(addr, data, stray, offset)
        return job

    def finish(job):
        sc.passes(job)
        sc.send()
        sc.wait_idle()

    # Counting, and the clear by writes of any data and strobes
    sc.read(k.REG_DROP_COUNT)
    strays([(1, False), (5, True), (37, False)])
    sc.read(k.REG_DROP_COUNT)
    for data, strb in ((0xFFFF_FFFF, 0xF), (0, 0x0), (0x1234, 0x2)):
        strays([(int(sc.rng.integers(1, 20)), bool(sc.rng.integers(0, 2)))])
        sc.read(k.REG_DROP_COUNT)
        sc.write(k.REG_DROP_COUNT, data, strb=strb, expect=0)
        sc.read(k.REG_DROP_COUNT)
    # Up to saturation and past it
    strays([(k.DROP_COUNT_MAX - 1, False)])
    sc.read(k.REG_DROP_COUNT)
    strays([(1, False)])
    sc.read(k.REG_DROP_COUNT)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_DROP)
    sc.read(k.REG_IRQ_STATUS)
    strays([(2, False)])
    sc.read(k.REG_DROP_COUNT)
    sc.read(k.REG_IRQ_STATUS)
    strays([(100, True)])
    sc.read(k.REG_DROP_COUNT)
    sc.write(k.REG_DROP_COUNT, 0)
    sc.read(k.REG_DROP_COUNT)
    sc.read(k.REG_IRQ_STATUS)
    strays([(3, False)])
    sc.read(k.REG_DROP_COUNT)
    # A stray beat one cycle before the clear, in its cycle and one cycle after
    for offset in (-1, 0, 1, 0):
        strays([(int(sc.rng.integers(1, 9)), False)])
        job = timed(k.REG_DROP_COUNT, 0, offset)
        sc.read(k.REG_DROP_COUNT)
        finish(job)
        sc.read(k.REG_DROP_COUNT)
    # IRQ_STATUS.DROP, its enable and clear; clearing one of the two leaves the other
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_DROP)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    strays([(4, False)])
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK & ~k.IRQ_DROP)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    sc.write(k.REG_DROP_COUNT, 0)
    sc.read(k.REG_IRQ_STATUS)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_DROP)
    sc.read(k.REG_IRQ_STATUS)
    sc.read(k.REG_DROP_COUNT)
    sc.check_irq()
    # A stray beat one cycle before the first cycle of the clearing access, in it, in the
    # second access cycle and one cycle after the access
    for offset in (-1, 0, 1, 2, 0):
        job = timed(k.REG_IRQ_STATUS, k.IRQ_DROP, offset)
        sc.read(k.REG_IRQ_STATUS)
        sc.check_irq()
        finish(job)
        sc.write(k.REG_IRQ_STATUS, k.IRQ_MASK)
        sc.read(k.REG_IRQ_STATUS)
        sc.check_irq()
    sc.read(k.REG_DROP_COUNT)


# Soft decoding
STAGE_NAMES = {k.STAGE_NONE: "NONE", k.STAGE_HARD: "HARD", k.STAGE_SOFT1: "SOFT1", k.STAGE_SOFT3: "SOFT3"}


def print_mix(name, label, results):
    """One log line with the model's outcomes, so that the mix of a test is visible."""
    ok = [r for r in results if r.status == k.OK]
    failed = [r for r in results if r.status == k.UNCORRECTABLE]
    by_stage = {STAGE_NAMES[stage]: sum(r.stage == stage for r in ok) for stage in (1, 2, 3)}
    soft = [r for r in results if r.soft and r.has_data]
    histogram = " ".join(f"{i}:{sum(r.iterations == i for r in soft)}" for i in range(9))
    print(f"MODEL_MIX {name} {label}: jobs={len(results)} OK={len(ok)} "
          f"(HARD {by_stage['HARD']}, SOFT1 {by_stage['SOFT1']}, SOFT3 {by_stage['SOFT3']}) "
          f"UNCORRECTABLE={len(failed)} soft_iterations {histogram}")


# Slot plan of the AWGN tests: shortening (0, the first or the second chosen value), policy,
# reads, tau, lambda, maps (None keeps the reset maps), thresholds
AWGN_SLOTS = (
    (0, SOFT1, 1, 4, 4, None, None, LOW_FIRST),
    (0, HARD | SOFT1, 1, 4, 4, (7, -5), None, LOW_FIRST),
    (1, SOFT1, 1, 5, 6, None, None, LOW_FIRST),
    (2, HARD | SOFT1 | SOFT3, 1, 4, 4, None, None, LOW_FIRST),
    (0, SOFT3, 3, 4, 4, None, None, LOW_FIRST),
    (0, HARD | SOFT3, 3, 4, 4, None, (13, 2, 5, -3, 6, -4, -6, -11), HIGH_FIRST),
    (1, SOFT3, 3, 3, 7, None, None, HIGH_FIRST),
    (2, HARD | SOFT1 | SOFT3, 3, 4, 4, (5, -5), (12, 4, 4, -4, 4, -4, -4, -12), LOW_FIRST),
)


def awgn(sc, code, points, count=300, group=128, half=None, slots=AWGN_SLOTS, algorithm=MINSUM):
    """count one-read and count three-read AWGN words over the eight slots of slots (AWGN_SLOTS by
    default) in the given algorithm, with Eb/N0 drawn per word from points[(reads, hard first)].
    half (0 or 1) sends only that half of the words, which are the same as in the whole run."""
    c = codes.CODES[code]
    sc.knobs(in_gap=10, out_stall=10, cpl_stall=10)
    shortenings = (0, odd_shortening(sc, code), int(sc.rng.integers(c.k // 2, c.k - 1)))
    for slot, (short, policy, _, tau, lam, map1, map3, _) in enumerate(slots):
        sc.profile(slot, code, shortenings[short], policy, kmax=5, tau=tau, lam=lam, map1=map1, map3=map3,
                   algorithm=algorithm)
    sc.wait_idle()
    plan = [slot for slot in range(len(slots)) for _ in range(count // 4)]
    plan = [int(slot) for slot in sc.rng.permutation(plan)]
    tags = Tags()
    results = {1: [], 3: []}
    for index, slot in enumerate(plan):
        short, policy, reads, _, _, _, _, thresholds = slots[slot]
        ebn0 = float(sc.rng.choice(points[reads, bool(policy & HARD)]))
        if half is not None and index * 2 // len(plan) != half:
            sc.skip_awgn_image(code, shortenings[short], ebn0, reads, thresholds)
            continue
        image = sc.awgn_image(code, shortenings[short], ebn0, reads, thresholds)
        sc.command(tags(), slot, reads=reads, image=image)
        results[reads].append(sc.predict(slot, image, reads))
        if index % group == group - 1:
            sc.wait_idle()
    sc.wait_idle()
    for slot in range(len(slots)):
        sc.read_counters(slot)
    return results


def awgn_counters(sc, code, points, count=300, half=None):
    """The min-sum AWGN words, then clears of single histogram bins"""
    results = awgn(sc, code, points, count=count, half=half)
    # A write clears its own bin only
    for slot, index in ((0, 1), (4, 5)):
        sc.write(k.histogram_addr(slot, index), 0xFFFF_FFFF)
        for neighbour in (index - 1, index, index + 1):
            sc.read(k.histogram_addr(slot, neighbour))
    print_mix(sc.name, "one read", results[1])
    print_mix(sc.name, "three reads", results[3])


@test
def awgn_63(sc):
    awgn_counters(sc, 0, {(1, False): (2.5, 3.0), (1, True): (2.0, 2.5), (3, False): (2.0, 2.5), (3, True): (1.5, 2.0)})


AWGN_POINTS_255 = {(1, False): (3.5, 4.0), (1, True): (3.0, 3.5), (3, False): (3.0, 3.5), (3, True): (2.5, 3.0)}
AWGN_POINTS_1023 = {(1, False): (4.0, 4.5), (1, True): (4.0, 4.25), (3, False): (3.5, 4.0), (3, True): (3.5, 3.75)}


# The (255,191) and (1023,813) runs are sent in two halves, one test each
@test
def awgn_255_first_half(sc):
    awgn_counters(sc, 1, AWGN_POINTS_255, half=0)


@test
def awgn_255_second_half(sc):
    awgn_counters(sc, 1, AWGN_POINTS_255, half=1)


@test
def awgn_1023_first_half(sc):
    awgn_counters(sc, 2, AWGN_POINTS_1023, half=0)


@test
def awgn_1023_second_half(sc):
    awgn_counters(sc, 2, AWGN_POINTS_1023, half=1)


def iterative_run(sc, contexts, limit, count=200):
    """Back-to-back (1023,813) SOFT1 jobs at Kmax 5, each running all five iterations, with
    CONTEXTS at contexts."""
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    sc.contexts(contexts, expect=0)
    sc.profile(0, 2, 0, SOFT1, kmax=5)
    sc.wait_idle()
    jobs = []
    results = []
    for tag in range(count):
        image, result = sc.pick_awgn(0, 2, 0, 4.0, lambda r: r.soft and r.iterations == 5)
        jobs.append(sc.command(tag, 0, image=image))
        results.append(result)
    sc.wait_idle()
    sc.iterative_throughput(jobs[0], jobs[-1], 5, limit)
    print_mix(sc.name, "SOFT1", results)


@test
def iterative_throughput(sc):
    """The design's own figure, with all three contexts."""
    iterative_run(sc, 3, 340)


@test
def iterative_throughput_two(sc):
    """The requirement's figure for two interleaved codewords, with CONTEXTS at 2."""
    iterative_run(sc, 2, 400)


@test
def lone_latency(sc):
    """A lone (1023,813) word under each policy, running every iteration of its soft stage, at
    Kmax 5 (checked against 1,000 cycles) and Kmax 8 (reported)."""
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    policies = (HARD | SOFT1, SOFT1, HARD | SOFT3, SOFT3)
    runs = []
    for kmax, limit in ((5, 1000), (8, 0)):
        for policy in policies:
            slot = len(runs)
            sc.profile(slot, 2, 0, policy, kmax=kmax)
            runs.append((slot, policy, kmax, limit))
    sc.wait_idle()
    tags = Tags()
    results = []
    for slot, policy, kmax, limit in runs:
        reads = 3 if policy & SOFT3 else 1
        ebn0 = 4.0 if reads == 1 else 3.5
        image, result = sc.pick_awgn(slot, 2, 0, ebn0, lambda r, kmax=kmax: r.soft and r.iterations == kmax,
                                     reads=reads)
        job = sc.command(tags(), slot, reads=reads, image=image)
        sc.wait_idle()
        sc.latency(job, policy, kmax, limit)
        results.append(result)
    print_mix(sc.name, "lone", results)


@test
def soft_mixed_codes(sc):
    """Soft jobs of different codes and shortenings in flight together: every ordered pair of
    codes, soft first and after a failed HARD, then a random stream over all of them."""
    sc.knobs(in_gap=5, out_stall=10, cpl_stall=10)
    layout = []
    for code in (0, 1, 2):
        c = codes.CODES[code]
        for policy in (SOFT1, HARD | SOFT1 | SOFT3):
            slot = len(layout)
            shortening = 0 if policy == SOFT1 else int(sc.rng.integers(1, c.k // 2))
            if slot < k.NUM_SLOTS:
                sc.profile(slot, code, shortening, policy)
                layout.append((code, shortening, policy))
    sc.wait_idle()
    points = {0: 2.5, 1: 3.5, 2: 4.0}
    tags = Tags()

    def soft_job(slot, reads=1):
        code, shortening, _ = layout[slot]
        image = sc.awgn_image(code, shortening, points[code], reads)
        return sc.command(tags(), slot, reads=reads, image=image)

    for first in range(len(layout)):
        for second in range(len(layout)):
            if layout[first][0] != layout[second][0]:
                soft_job(first)
                soft_job(second, reads=int(sc.rng.choice([1, 3])))
                sc.wait_idle()
    for index in range(90):
        soft_job(int(sc.rng.integers(0, len(layout))), reads=int(sc.rng.choice([1, 3])))
        if index % 45 == 44:
            sc.wait_idle()
    sc.wait_idle()
    for slot in range(len(layout)):
        sc.read(k.uncorrectable_addr(slot))
        sc.read(k.corrected_addr(slot))


@test
def soft_parity(sc):
    """A parity flip on the bound bank after dispatch and before the last beat of the last pass.
    A job that reaches a soft stage ends there as PROFILE_ERROR in the soft path, and a job
    whose HARD stage succeeds, or that has no soft stage, is not affected."""
    sc.knobs(in_gap=5, out_stall=5, cpl_stall=5)
    sc.profile(0, 1, 0, SOFT1)
    sc.profile(1, 1, 0, HARD | SOFT1)
    sc.profile(2, 1, 11, HARD | SOFT3)
    sc.profile(3, 1, 0, HARD)
    sc.profile(4, 0, 0, SOFT1)
    sc.wait_idle()
    tags = Tags(0)
    cases = (
        (0, 1, None, 0),
        (1, 1, 40, 0),
        (1, 1, 2, 1),
        (2, 3, 40, 2),
        (2, 3, 3, 3),
        (3, 1, 40, 0),
        (0, 1, None, 2),
    )
    for slot, reads, weight, word in cases:
        code = 1
        shortening = 11 if slot == 2 else 0
        bank = sc.admission[slot]
        if weight is None:
            image = sc.awgn_image(code, shortening, 3.5, reads)
        else:
            image = sc.decode_image(code, shortening, [weight] + [int(sc.rng.integers(0, 30))] * (reads - 1))
        job = sc.command(tags(), slot, reads=reads, image=image, passes=False, send=False)
        # Half of pass 0 goes in, so the job is dispatched before the flip
        sc.item(job, 0, beats=4, tlast_at=0xFFFF)
        sc.send()
        sc.wait_input()
        sc.inject(slot, bank, word)
        sc.item(job, 0, beats=4, first=False, offset=4)
        for read in range(1, reads):
            sc.item(job, read)
        # A job on another slot goes through meanwhile
        sc.decode(tags(), 4, 0, 0, [2], send=False)
        sc.send()
        sc.wait_idle()
        sc.read(k.bank_addr(slot, bank, word))
        sc.inject(slot, bank, word)
        sc.decode(tags(), slot, code, shortening, [1], reads=reads)
        sc.wait_idle()
    for slot in range(5):
        sc.read(k.uncorrectable_addr(slot))
        for index in range(6):
            sc.read(k.histogram_addr(slot, index))
    sc.read(k.REG_IRQ_STATUS)


# Cover points each test must reach: bit 0 a tag reused in its completion handshake cycle,
# bit 1 an abort one cycle before the first presentation, bit 2 an abort in the cycle
# before that, bit 3 a commit in the cycle of an admission naming the slot, bit 4 a counter
# clear in the cycle of a counter update, bit 5 an IRQ_STATUS clear in the cycle of its event,
# bit 6 an abort in the cycle in which the command that owns its tag is admitted, bit 7 a
# DROP_COUNT clear in the cycle of a stray beat
COVER = {
    "tag_reuse_cycle": 0x01,
    "abort_sweep_ok": 0x46,
    "abort_sweep_invalid": 0x06,
    "abort_sweep_uncorrectable": 0x06,
    "abort_sweep_framing": 0x06,
    "profile_same_cycle": 0x08,
    "counters_irq": 0x30,
    "drop_count": 0xA0,
}


# Cover points of the bound checkers that a test must reach, handed to its run as +CHECKER_COVER.
# Streams of soft jobs keep a context ready for each unit, so phases follow each other with no gap.
CHECKER_COVER = {
    "iterative_throughput": "c_vnu_pack_next_job,acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,"
                            "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,acf_syn_chk.c_back_to_back",
    "iterative_throughput_two": "c_vnu_pack_next_job,acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,"
                                "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,"
                                "acf_syn_chk.c_back_to_back",
    "soft_mixed_codes": "c_vnu_pack_next_job,acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,"
                        "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,acf_syn_chk.c_back_to_back",
    # Held first beats, passes closed far behind the named one, and stray beats with no job
    "framing_stale_idle": "c_stray_no_job",
    "framing_lost_flight": "c_held_queue_empty,c_close_behind_far",
    "framing_stray_idle": "c_stray_no_job",
    "framing_random_loss": "c_held_queue_empty,c_close_behind_far,c_stray_no_job",
}

# Tests of corner_cases.py, coverage_cases.py, parity_cases.py, context_cases.py, tracking_cases.py and table_cases.py. Each defines CASES = {name: function(sc)} and may
# define COVER like ours; they import this module by name for the Builder and helpers.
sys.modules.setdefault("gen_cases", sys.modules[__name__])
sys.path.insert(0, HERE)
for _module_name in ("corner_cases", "coverage_cases", "parity_cases", "context_cases", "tracking_cases",
                     "table_cases"):
    _module = importlib.import_module(_module_name)
    for _name, _function in _module.CASES.items():
        if TESTS.get(_name, _function) is not _function:
            raise ValueError(f"{_module_name}.py defines test {_name} again")
        TESTS[_name] = _function
    COVER.update(getattr(_module, "COVER", {}))


def build(name, seed):
    scenario = Builder(name, seed)
    TESTS[name](scenario)
    scenario.finish(COVER.get(name, 0))
    return scenario


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", help="test name")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="folder for the case files")
    parser.add_argument("--list", action="store_true", help="print the test names")
    args = parser.parse_args()
    if args.list:
        print("\n".join(TESTS))
        return 0
    if args.test not in TESTS or not args.out:
        parser.error(f"--test must be one of: {', '.join(TESTS)}; --out is required")
    scenario = build(args.test, args.seed)
    sizes = acftxn.write(scenario, args.out)
    print(f"{args.test}: {sizes['jobs']} jobs, {sizes['items']} passes, {sizes['steps']} steps -> {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

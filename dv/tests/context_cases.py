"""Three codeword contexts of the iterative path, run by gen_cases.py."""

import itertools

import numpy as np

import acftxn
from acfmodel import codes
from acftxn import constants as k
from acftxn import parity
from acftxn.scenario import Image
from corner_cases import RESET_MAP1, RESET_MAP3, awgn_accept, require, reset_profile_image
from gen_cases import HARD, SOFT1, SOFT3, Tags, odd_shortening
from parity_cases import LARGE, MEDIUM, POINTS, SMALL, failing, in_turn, index_of, iterating, quiet

STALLS = dict(in_gap=0, out_stall=15, cpl_stall=15)


def long_running(kmax):
    return lambda r: r.soft and r.iterations >= kmax - 2 and r.iterations >= 1


def soft_word(sc, slot, code, accept, what, shortening=0, reads=1):
    image, result = awgn_accept(sc, slot, code, shortening, POINTS[code], accept, reads=reads)
    require(accept(result), f"{sc.name}: no word with {what}")
    return image


def heavy_word(sc, slot, code, kmax, shortening=0, reads=1):
    """A word with a quarter of its positions in error, the same in every read, which fails every one
    of kmax iterations."""
    length = codes.CODES[code].n - shortening
    for _ in range(50):
        codeword = sc.codeword(code, shortening)
        error = sc.pattern(length, length // 4)
        trial = Image(-1, codeword, [error] * reads + [np.zeros_like(error)] * (3 - reads))
        if failing(kmax)(sc.predict(slot, trial, reads)):
            return sc.image(codeword, [error] * reads)
    require(False, f"{sc.name}: no word that fails all {kmax} iterations")
    return None


def exact_word(sc, slot, code, iterations, kmax):
    """A word that stops after the given iterations, OK or at Kmax, or one close to it where the
    count is rare on the code."""
    if iterations == kmax and sc.rng.random() < 0.5:
        return heavy_word(sc, slot, code, kmax)
    for accept in (lambda r: r.soft and r.iterations == iterations,
                   lambda r: r.soft and abs(r.iterations - iterations) <= 1):
        try:
            return soft_word(sc, slot, code, accept, f"{iterations} iterations")
        except acftxn.ScenarioError:
            continue
    return soft_word(sc, slot, code, lambda r: r.soft and r.iterations >= 1, "one or more iterations")


def read_counters(sc, slots):
    for slot in slots:
        sc.read(k.corrected_addr(slot))
        sc.read(k.uncorrectable_addr(slot))
        sc.read(k.histogram_addr(slot, int(sc.rng.integers(0, k.HISTOGRAM_BINS))))


# Three codes iterating side by side, each job with its own code, Kmax, tau and lambda
def context_three_codes(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    layout = []
    for index, code in enumerate((LARGE, MEDIUM, SMALL) * 2):
        three = index >= 3
        shortening = odd_shortening(sc, code) if three else 0
        policy = (SOFT3, HARD | SOFT3, SOFT1 | SOFT3)[code] if three else SOFT1
        tau, lam = int(sc.rng.integers(2, 9)), int(sc.rng.integers(2, 9))
        sc.profile(index, code, shortening, policy, kmax=8, tau=tau, lam=lam, map1=RESET_MAP1, map3=RESET_MAP3)
        layout.append((code, shortening, 3 if three else 1))
    sc.wait_idle()

    def job(slot, accept, what):
        code, shortening, reads = layout[slot]
        image = soft_word(sc, slot, code, accept, what, shortening, reads)
        return sc.command(tags(), slot, reads=reads, image=image)

    # Every order of the three codes, with jobs that run most of their eight iterations
    for base in (0, 3):
        for order in itertools.permutations(range(3)):
            for slot in order:
                job(base + slot, long_running(8), "six or more iterations")
            sc.wait_idle()

    # A stream over all six profiles without gaps, so that phases of different codes follow each
    # other in both units
    for count in range(48):
        slot = int(sc.rng.integers(0, len(layout)))
        low = int(sc.rng.integers(1, 9))
        job(slot, lambda r, low=low: r.soft and r.iterations >= low, f"{low} or more iterations")
        if count == 23:
            sc.wait_idle()
    sc.wait_idle()
    read_counters(sc, range(len(layout)))


# Eb/N0 points at which many AWGN words run to Kmax, by code and reads
KMAX_POINTS = {
    (SMALL, 1): (3.0, 3.5), (MEDIUM, 1): (3.5, 3.0), (LARGE, 1): (4.0, 3.5),
    (SMALL, 3): (2.0, 1.5), (MEDIUM, 3): (2.0, 1.5), (LARGE, 3): (0.5, 1.0),
}


def kmax_word(sc, slot, code, shortening, reads, kmax):
    """A word that runs all kmax iterations or all but the last: half of them AWGN words, OK or
    UNCORRECTABLE, and the others heavy words."""
    if sc.rng.random() < 0.5:
        return heavy_word(sc, slot, code, kmax, shortening, reads)
    image, _ = awgn_accept(sc, slot, code, shortening, KMAX_POINTS[code, reads],
                           lambda r: r.soft and r.iterations >= kmax - 1, reads=reads)
    return image


def back_to_back(sc, contexts, rounds):
    """Rounds of one job of each code, in a random order, on six profiles that share no tau and no
    lambda. Every job runs to its Kmax or close to it and the rounds follow each other without a wait,
    so both units find a context of another code and job ready whenever a phase ends."""
    tags = Tags()
    if contexts != k.CONTEXTS_RESET:
        sc.contexts(contexts, expect=0)
    sc.read(k.REG_CONTEXTS)
    taus = [int(x) for x in sc.rng.permutation(np.arange(1, 9))]
    lams = [int(x) for x in sc.rng.permutation(np.arange(1, 9))]
    layout = []
    for index, code in enumerate((LARGE, MEDIUM, SMALL) * 2):
        three = index >= 3
        shortening = odd_shortening(sc, code) if three else 0
        kmax = int(sc.rng.integers(5, 8)) if three else 8
        policy = HARD | SOFT3 if three else SOFT1
        sc.profile(index, code, shortening, policy, kmax=kmax, tau=taus[index], lam=lams[index], map1=RESET_MAP1,
                   map3=RESET_MAP3)
        layout.append((code, shortening, 3 if three else 1, kmax))
    sc.wait_idle()

    # Backpressure drawn per round, and a wait from time to time so that streams also start from idle
    for count in range(rounds):
        stalls = [int(x) for x in sc.rng.choice([0, 10, 25, 50], 2)]
        sc.knobs(in_gap=0, out_stall=stalls[0], cpl_stall=stalls[1])
        for index in sc.rng.permutation(3):
            slot = int(index) + 3 * int(sc.rng.integers(0, 2))
            code, shortening, reads, kmax = layout[slot]
            image = kmax_word(sc, slot, code, shortening, reads, kmax)
            sc.command(tags(), slot, reads=reads, image=image)
        if count % 8 == 7:
            sc.wait_idle()
    sc.wait_idle()
    read_counters(sc, range(len(layout)))


# Phases of all three codes back to back in both units, three contexts
def context_back_to_back(sc):
    back_to_back(sc, 3, 24)


# The same with CONTEXTS at 2
def context_back_to_back_two(sc):
    back_to_back(sc, 2, 16)


# Four jobs in flight: three iterate, one waits loaded, and they stop at different times
def context_four_jobs(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    plan = ((0, LARGE, 8), (1, MEDIUM, 8), (2, LARGE, 1), (3, MEDIUM, 1))
    for slot, code, kmax in plan:
        sc.profile(slot, code, 0, SOFT1, kmax=kmax, tau=int(sc.rng.integers(3, 6)), map1=RESET_MAP1)
    sc.wait_idle()

    for slot, code, kmax in plan:
        for _ in range(4 if kmax == 8 else 3):
            if kmax == 8:
                stops = [int(x) for x in sc.rng.choice(np.arange(1, 8), 3, replace=False)] + [8]
            else:
                stops = [int(x) for x in sc.rng.choice([1, 1, 1, 0], 4, replace=False)]
            for stop in sc.rng.permutation(stops):
                stop = int(stop)
                if stop == 0:
                    image = sc.image(sc.codeword(code, 0))
                else:
                    image = exact_word(sc, slot, code, stop, kmax)
                sc.command(tags(), slot, image=image)
            sc.wait_idle()

    # A stream that keeps every context and the channel ring busy
    for count in range(32):
        slot, code, kmax = plan[int(sc.rng.integers(0, len(plan)))]
        stop = int(sc.rng.integers(1, kmax + 1))
        sc.command(tags(), slot, image=exact_word(sc, slot, code, stop, kmax))
    sc.wait_idle()
    read_counters(sc, range(len(plan)))


def abort_round(sc, tags, slot, code, victim_index, offset, images=None):
    """Four jobs on slot that fail all eight iterations: three iterate and the fourth waits in
    the channel ring. Completions are held, so nothing but the oldest job can be presented, and
    the abort of a younger one must land. Two jobs after the release check that the block goes
    on."""
    sc.wait_idle()
    sc.pin_completions(True)
    jobs = [sc.command(tags(), slot, image=heavy_word(sc, slot, code, 8)) for _ in range(4)]
    sc.wait_cmd(jobs[-1])
    sc.delay(offset)
    sc.abort(jobs[victim_index].tag)
    sc.delay(int(sc.rng.integers(20, 200)))
    sc.pin_completions(False)
    for _ in range(2):
        sc.command(tags(), slot, image=soft_word(sc, slot, code, iterating(1, 4), "one to four iterations"))
    return jobs


# Aborts of a job that iterates, of one parked between phases and of the job waiting loaded
def context_abort(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    sc.profile(0, LARGE, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.profile(1, MEDIUM, 0, SOFT1, kmax=8, map1=RESET_MAP1)

    # The second job iterates from about 250 cycles after the last command
    for offset in (350, 600, 900):
        abort_round(sc, tags, 0, LARGE, 1, offset)

    # The third job, at offsets over two of its iterations, parked at some of them
    for offset in range(420, 720, 23):
        abort_round(sc, tags, 0, LARGE, 2, offset)

    # The fourth job before its load, while it waits in the channel ring, and on a (255,191) slot
    for offset in (60, 350, 550, 750, 950, 1100):
        abort_round(sc, tags, 0, LARGE, 3, offset)
    for offset in (150, 250, 350):
        abort_round(sc, tags, 1, MEDIUM, 3, offset)
    sc.wait_idle()
    read_counters(sc, (0, 1))


# An abort of a job parked between phases while the other two contexts iterate and a fourth job
# waits loaded
def context_parked_abort(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    sc.profile(0, LARGE, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.profile(1, MEDIUM, 0, SOFT1, kmax=8, map1=RESET_MAP1)

    # (255,191) phases are short, so a dense sweep meets every point of an iteration of the
    # second and of the third job
    for victim_index in (1, 2):
        for offset in range(140, 260, 4):
            abort_round(sc, tags, 1, MEDIUM, victim_index, offset)
    for count, offset in enumerate(range(400, 700, 30)):
        abort_round(sc, tags, 0, LARGE, 1 + count % 2, offset)
    sc.wait_idle()
    read_counters(sc, (0, 1))


# A state parity error on a job parked between phases while the other two contexts iterate and a
# fourth job waits loaded. The message ring error is found by the first bit phase and the working
# LLR error by the second line phase, and either leaves the job's context with no phase to come. On
# (63,45) the second line phase is often speculative, and its error is held until the nonzero
# syndrome of the bit phase before it arrives after the line phase is done.
def context_parked_parity(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    sc.profile(0, LARGE, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.profile(1, MEDIUM, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.profile(2, SMALL, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    for limit in (1, 0):
        sc.wait_idle()
        sc.restart_limit(limit, expect=0)
        for slot, code in ((0, LARGE), (1, MEDIUM), (2, SMALL)):
            for store in (parity.MSG, parity.LLR):
                for context in range(k.CONTEXT_COUNT):
                    if limit == 0 and context != 1:
                        continue
                    quiet(sc)
                    injection = sc.state_inject(store, context, index_of(sc, store, code), parity.NEXT_WRITE)
                    jobs = [sc.command(tags(), slot, image=heavy_word(sc, slot, code, 8)) for _ in range(3)]
                    jobs.append(sc.command(tags(), slot, image=soft_word(sc, slot, code, iterating(2),
                                                                         "two or more iterations")))
                    sc.state_hit(in_turn(*jobs)[context], injection)
            quiet(sc)
            sc.read_state(slot)
    sc.restart_limit(1, expect=0)

    # Bundle totals flipped at once, swept over the phases of a (255,191) job in context 0, two
    # (63,45) jobs and a fourth that waits. The accumulator reports a total that the last group of a
    # line phase reads one cycle after that phase is done, so the attempt turns corrupt while its
    # job is parked whenever the bit unit is busy with another context. A launcher takes a context
    # in the cycle of its done whenever its unit can, so the sixteen groups of context 0's bit
    # phases are what keep the bit unit busy. Any of the four jobs may bind the flipped context.
    for offset in range(40, 160, 2):
        quiet(sc)
        context = 1 + offset // 2 % 2
        jobs = [sc.command(tags(), 1, image=heavy_word(sc, 1, MEDIUM, 8))]
        jobs += [sc.command(tags(), 2, image=heavy_word(sc, 2, SMALL, 8)) for _ in range(3)]
        injection = sc.state_inject_at(jobs[0], parity.AFTER_CLOSE, offset, parity.BUNDLE, context,
                                       index_of(sc, parity.BUNDLE, SMALL))
        sc.state_maybe(jobs, injection)
    quiet(sc)
    sc.read_state(2)


# Next-write injections into every store of context 2, and into the channel ring for jobs that
# bind each context
def context_inject_stores(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    sc.profile(0, LARGE, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.profile(1, MEDIUM, 0, SOFT1, kmax=8, map1=RESET_MAP1)

    # The third job binds context 2 while the first two iterate. A working LLR that only the line
    # phase after a zero syndrome reads is found only if the line unit takes that phase before the
    # syndrome arrives, which a non-speculative phase of another context may prevent.
    for store in (parity.LLR, parity.MSG, parity.BUNDLE):
        for slot, code in ((0, LARGE), (1, MEDIUM)):
            for accept, what in ((iterating(2), "two or more iterations"), (iterating(1, 1), "one iteration")):
                quiet(sc)
                injection = sc.state_inject(store, 2, index_of(sc, store, code), parity.NEXT_WRITE)
                jobs = [sc.command(tags(), slot, image=heavy_word(sc, slot, code, 8)) for _ in range(2)]
                jobs.append(sc.command(tags(), slot, image=soft_word(sc, slot, code, accept, what)))
                require(in_turn(*jobs)[2] is jobs[2], "the third job decodes in context 2")
                if store == parity.LLR and what == "one iteration":
                    sc.state_maybe([jobs[2]], injection)
                else:
                    sc.state_hit(jobs[2], injection)
            quiet(sc)
            sc.read_state(slot)

    # A lone job takes a channel ring injection whatever its context field, in context 0
    for context in (1, 2):
        quiet(sc)
        injection = sc.state_inject(parity.CHAN, context, index_of(sc, parity.CHAN, LARGE), parity.NEXT_WRITE)
        job = sc.command(tags(), 0, image=soft_word(sc, 0, LARGE, iterating(1), "one or more iterations"))
        sc.state_hit(job, injection, context=0)
        quiet(sc)
        sc.read_state(0)

    # The third job's load takes it when the two before it are (255,191) words, whose loads leave
    # the positions from 255 up alone, and its error is reported in context 2
    n = codes.CODES[MEDIUM].n
    for context in (0, 2):
        quiet(sc)
        index = n + int(sc.rng.integers(0, codes.CODES[LARGE].n - n))
        injection = sc.state_inject(parity.CHAN, context, index, parity.NEXT_WRITE)
        jobs = [sc.command(tags(), 1, image=heavy_word(sc, 1, MEDIUM, 8)) for _ in range(2)]
        jobs.append(sc.command(tags(), 0, image=soft_word(sc, 0, LARGE, iterating(2), "two or more iterations")))
        require(in_turn(*jobs)[2] is jobs[2], "the third job decodes in context 2")
        sc.state_hit(jobs[2], injection, context=2)
        quiet(sc)
        sc.read_state(0)

    # The fourth job waits loaded behind three (255,191) jobs. The first of them stops after a few
    # iterations and the others run eight, so the fourth binds context 0 when the first ends.
    for _ in range(2):
        quiet(sc)
        index = n + int(sc.rng.integers(0, codes.CODES[LARGE].n - n))
        injection = sc.state_inject(parity.CHAN, 1, index, parity.NEXT_WRITE)
        jobs = [sc.command(tags(), 1, image=soft_word(sc, 1, MEDIUM, iterating(4, 5), "four or five iterations"))]
        jobs += [sc.command(tags(), 1, image=heavy_word(sc, 1, MEDIUM, 8)) for _ in range(2)]
        fourth = sc.command(tags(), 0, image=soft_word(sc, 0, LARGE, iterating(2), "two or more iterations"))
        contexts = parity.SoftContexts()
        for job in jobs:
            contexts.load(job.index)
            contexts.first_line_phase_done(job.index)
        require(contexts.load(fourth.index) is None, "the fourth job waits for a context")
        require(contexts.end(jobs[0].index) == 0, "the fourth job binds context 0")
        sc.state_hit(fourth, injection, context=0)
        quiet(sc)
        sc.read_state(0)


def context_registers(sc):
    """Reset value, refused and partial writes of CONTEXTS."""
    sc.read(k.REG_CONTEXTS)
    for value, strb in ((2, 0xF), (3, 0xF), (2, 0x1), (0x0000_0103, 0x1), (0xFFFF_FF00, 0xE), (0, 0xE)):
        require(sc.contexts(value, strb=strb) == 0, f"CONTEXTS {value:#x} with strobes {strb:#x} is taken")
        sc.read(k.REG_CONTEXTS)
    for value, strb in ((0, 0xF), (1, 0xF), (1, 0x1), (0x7, 0xF), (0x6, 0x1), (0x0000_0102, 0x3),
                        (0x8000_0003, 0xF)):
        require(sc.contexts(value, strb=strb) == 1, f"CONTEXTS {value:#x} with strobes {strb:#x} is refused")
        sc.read(k.REG_CONTEXTS)
    sc.contexts(3, expect=0)


# CONTEXTS lowered and raised under traffic and written around a binding
def context_switch(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    context_registers(sc)
    sc.profile(0, LARGE, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.profile(1, MEDIUM, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.wait_idle()

    def stream(count):
        for _ in range(count):
            slot, code = ((0, LARGE), (1, MEDIUM))[int(sc.rng.integers(0, 2))]
            low = int(sc.rng.integers(1, 9))
            sc.command(tags(), slot, image=soft_word(sc, slot, code, lambda r, low=low: r.soft and r.iterations >= low,
                                                     f"{low} or more iterations"))

    # Lowered and raised in the middle of a stream
    for value in (2, 3, 2, 3):
        stream(8)
        sc.delay(int(sc.rng.integers(100, 900)))
        sc.contexts(value, expect=0)
        sc.read(k.REG_CONTEXTS)
    stream(8)
    sc.contexts(2, expect=0)

    # With CONTEXTS at 2 no job binds context 2, so an injection waiting there is never taken.
    # Four jobs in flight at a time keep a third job waiting for a context.
    quiet(sc)
    injection = sc.state_inject(parity.MSG, 2, index_of(sc, parity.MSG, LARGE), parity.NEXT_WRITE)
    for _ in range(3):
        for _ in range(4):
            sc.command(tags(), 0, image=heavy_word(sc, 0, LARGE, 8))
        stream(4)
        sc.wait_idle()
    quiet(sc)
    sc.read_state(0)

    # Raised while the third job waits loaded behind two that iterate: it binds context 2 and
    # takes the injection
    jobs = [sc.command(tags(), 0, image=heavy_word(sc, 0, LARGE, 8)) for _ in range(2)]
    jobs.append(sc.command(tags(), 0, image=soft_word(sc, 0, LARGE, iterating(2), "two or more iterations")))
    sc.wait_input()
    sc.delay(450)
    sc.contexts(3, expect=0)
    contexts = parity.SoftContexts(2)
    for job in jobs:
        contexts.load(job.index)
        if job is not jobs[-1]:
            contexts.first_line_phase_done(job.index)
    require(contexts.set_limit(3) == 2, "the third job binds context 2 at the write")
    sc.state_hit(jobs[2], injection)
    quiet(sc)
    sc.read_state(0)

    # Timed writes that land around the third job's binding, lowering and raising
    for value in (2, 3):
        for offset in range(240, 420, 12):
            sc.wait_idle()
            sc.contexts(5 - value, expect=0)
            jobs = [sc.command(tags(), 1, image=heavy_word(sc, 1, MEDIUM, 8)) for _ in range(2)]
            jobs.append(sc.command(tags(), 0, image=soft_word(sc, 0, LARGE, iterating(1), "one or more iterations")))
            jobs.append(sc.command(tags(), 1, image=soft_word(sc, 1, MEDIUM, iterating(1), "one or more iterations")))
            sc.contexts_at(jobs[0], parity.AFTER_CLOSE, offset - 200, value)
    sc.wait_idle()
    sc.contexts(3, expect=0)
    sc.read(k.REG_CONTEXTS)
    read_counters(sc, (0, 1))


# Reset while three contexts iterate and a fourth job loads into the channel ring or waits there.
# The third context starts its first bit phase about 450 cycles after the third job's last beat,
# and the fourth job's beats are held back until then, so its load of about 72 cycles starts a few
# cycles after its last beat. The resets sweep that load and the wait after it.
def context_reset(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    delays = [4 + 11 * count for count in range(6)] + [120, 260]
    for round_index, delay in enumerate(delays):
        sc.profile(0, LARGE, 0, SOFT1, kmax=8, map1=RESET_MAP1)
        sc.profile(1, MEDIUM, 0, SOFT1, kmax=8, map1=RESET_MAP1)
        sc.wait_idle()
        sc.write(k.REG_IRQ_ENABLE, k.IRQ_MASK)
        if round_index % 2:
            sc.restart_limit(3, expect=0)
        sc.state_inject(parity.MSG, round_index % 3, index_of(sc, parity.MSG, LARGE), parity.NEXT_WRITE)

        jobs = [sc.command(tags(), 0, image=heavy_word(sc, 0, LARGE, 8), send=False) for _ in range(4)]
        sc.send(jobs[2].items[-1])
        sc.wait_input()
        sc.delay(450)
        if round_index % 3 == 1:
            # Lowered while three contexts are bound, which unbinds none of them
            sc.contexts(2, expect=0)
        sc.send(jobs[3].items[-1])
        sc.wait_input()
        for _ in range(int(sc.rng.integers(1, 4))):
            sc.command(tags(), 1, image=soft_word(sc, 1, MEDIUM, iterating(1), "one or more iterations"))
        sc.delay(delay)

        reads = 1 if round_index % 2 == 0 else 3
        cycles = 1 if round_index % 3 == 0 else int(sc.rng.integers(2, 7))
        read_addr = (k.REG_CONTEXTS, k.REG_RESTART_LIMIT, k.REG_CONTEXTS)[round_index % 3]
        sc.reset(cycles=cycles, first_read=read_addr, first_beat=True,
                 first_job_args=dict(tag=tags(), slot=1, reads=reads, opcode=k.OP_DECODE,
                                     image=reset_profile_image(sc, reads)))
        sc.read(k.REG_CONTEXTS)
        sc.read(k.REG_RESTART_LIMIT)

        # Three contexts run clean after the reset, whatever injection waited before it
        sc.profile(2, LARGE, 0, SOFT1, kmax=8, map1=RESET_MAP1)
        sc.wait_idle()
        for _ in range(2):
            sc.command(tags(), 2, image=heavy_word(sc, 2, LARGE, 8))
        sc.command(tags(), 2, image=soft_word(sc, 2, LARGE, iterating(2), "two or more iterations"))
        quiet(sc)
        sc.read_state(2)
        sc.read(k.REG_STATUS)


# A commit under traffic with three contexts busy
def context_commit(sc):
    sc.knobs(**STALLS)
    tags = Tags()
    sc.profile(0, LARGE, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.profile(1, MEDIUM, 0, SOFT1 | SOFT3, kmax=8, map1=RESET_MAP1, map3=RESET_MAP3)
    for round_index in range(4):
        sc.wait_idle()
        slot, code = ((0, LARGE), (1, MEDIUM))[round_index % 2]
        sc.pin_completions(True)
        busy = [sc.command(tags(), slot, image=heavy_word(sc, slot, code, 8)) for _ in range(3)]
        busy.append(sc.command(tags(), slot, image=soft_word(sc, slot, code, iterating(1), "one or more iterations")))
        sc.wait_cmd(busy[-1])
        sc.delay(300 + 50 * round_index)

        # The other bank is free, so the commit flips at once. Jobs after it decode with the new
        # Kmax, tau and lambda, which changes their results.
        sc.wait_bank(slot, 1 - sc.admission[slot])
        sc.profile(slot, code, 0, SOFT1 | SOFT3, kmax=int(sc.rng.integers(2, 8)), tau=int(sc.rng.integers(2, 9)),
                   lam=int(sc.rng.integers(2, 9)), map1=RESET_MAP1, map3=RESET_MAP3)
        sc.check_pending(slot, False)
        for _ in range(2):
            reads = int(sc.rng.choice([1, 3]))
            image = soft_word(sc, slot, code, lambda r: r.soft, "a soft stage", reads=reads)
            sc.command(tags(), slot, reads=reads, image=image)

        # A second commit waits for the busy jobs on the old bank and holds the slot's commands
        sc.profile(slot, code, 0, SOFT1, kmax=8, map1=RESET_MAP1)
        sc.check_pending(slot, True)
        held = sc.command(tags(), slot, image=soft_word(sc, slot, code, iterating(1), "one or more iterations"))
        sc.delay(40)
        sc.check_admitted(held, False)
        sc.read(k.REG_COMMIT_STATUS)
        sc.pin_completions(False)
        sc.wait_idle()
        sc.read(k.REG_COMMIT_STATUS)
    read_counters(sc, (0, 1))


# A short three-context run for the synthesized netlist: three (63,45) jobs at once
def context_short(sc):
    sc.knobs(in_gap=0, out_stall=10, cpl_stall=10)
    tags = Tags()
    sc.profile(0, SMALL, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    sc.wait_idle()
    images = [heavy_word(sc, 0, SMALL, 8),
              soft_word(sc, 0, SMALL, iterating(4), "four or more iterations"),
              soft_word(sc, 0, SMALL, iterating(2), "two or more iterations")]
    in_turn(*[sc.command(tags(), 0, image=image) for image in images])
    sc.wait_idle()


CASES = {
    "context_three_codes": context_three_codes,
    "context_four_jobs": context_four_jobs,
    "context_abort": context_abort,
    "context_parked_abort": context_parked_abort,
    "context_parked_parity": context_parked_parity,
    "context_inject_stores": context_inject_stores,
    "context_switch": context_switch,
    "context_reset": context_reset,
    "context_commit": context_commit,
    "context_short": context_short,
    "context_back_to_back": context_back_to_back,
    "context_back_to_back_two": context_back_to_back_two,
}

# Timed flips must reach the outcome they aim at at least once
COVER = {
    "context_parked_parity": parity.COVER_STATE_RESTART,
}


# Cover points of the bound checkers that a test must reach, handed to its run as +CHECKER_COVER
CHECKER_COVER = {
    "context_three_codes": "three_iterating,line_pick_speculative,line_start_draining,bit_start_draining,"
                           "line_start_no_gap,bit_start_no_gap,"
                           "c_context_in_use,c_issue_while_draining,c_three_contexts,c_line_beside_bit,"
                           "c_vnu_pack_next_job,acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,"
                           "c_back_to_back_code,c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,"
                           "c_back_to_back_scale,acf_syn_chk.c_back_to_back",
    "context_four_jobs": "bind_freed_context,line_pick_plain,three_iterating,c_three_contexts,"
                         "c_vnu_pack_next_job,acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,"
                         "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,acf_syn_chk.c_back_to_back",
    "context_abort": "release_parked,bind_freed_context",
    "context_parked_abort": "release_parked",
    "context_parked_parity": "release_parked,restart_taken,state_error_done",
    "context_switch": "bind_contexts_lowered,bind_contexts_raised",
    "context_reset": "reset_iterate_load",
    "context_short": "three_iterating",
    "context_back_to_back": "three_iterating,line_start_no_gap,bit_start_no_gap,c_vnu_pack_next_job,"
                            "acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,c_back_to_back_code,"
                            "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,c_back_to_back_scale,"
                            "acf_syn_chk.c_back_to_back",
    "context_back_to_back_two": "line_start_no_gap,bit_start_no_gap,c_vnu_pack_next_job,"
                                "acf_mem_rings_chk.c_back_to_back,c_back_to_back_context,c_back_to_back_code,"
                                "c_line_back_to_back,c_bit_back_to_back,c_back_to_back_job,c_back_to_back_scale,"
                                "acf_syn_chk.c_back_to_back",
}

"""State parity of the iterative path, run by gen_cases.py."""

from acfmodel import codes
from acftxn import constants as k
from acftxn import parity
from corner_cases import RESET_MAP1, awgn_accept, require
from gen_cases import HARD, MINSUM, SOFT1, Tags

OK = k.OK
LARGE = 2
MEDIUM = 1
SMALL = 0
POINTS = {0: (4.0, 3.0, 5.0), 1: (4.0, 3.5, 4.5), 2: (4.5, 4.0, 3.5)}


def word(sc, slot, code, accept, what):
    image, result = awgn_accept(sc, slot, code, 0, POINTS[code], accept)
    require(accept(result), f"{sc.name}: no word with {what}")
    return image


def iterating(low, high=8):
    return lambda r: r.status == OK and low <= r.iterations <= high


def failing(kmax):
    return lambda r: r.status == k.UNCORRECTABLE and r.iterations == kmax


def index_of(sc, store, code):
    c = codes.CODES[code]
    return int(sc.rng.integers(0, c.q + 1 if store == parity.BUNDLE else c.n))


def in_turn(*jobs, limit=k.CONTEXTS_RESET):
    """Contexts of soft jobs that each load while the ones before them iterate."""
    contexts = parity.SoftContexts(limit)
    placed = {}
    for job in jobs:
        context = contexts.load(job.index)
        if context is None:
            break
        placed[context] = job
        contexts.first_line_phase_done(job.index)
    return placed


def pair_contexts(first, second):
    """Contexts of two soft jobs when the second loads while the first iterates."""
    return in_turn(first, second)


def lone_context(job):
    return parity.SoftContexts().load(job.index)


def quiet(sc):
    """Wait for the block to go idle and for a dropped speculative line phase to run out, since
    it still writes messages and bundle totals and would take a next-write injection."""
    sc.wait_idle()
    sc.delay(200)


def setup(sc, kmax=8):
    sc.knobs(in_gap=0, out_stall=5, cpl_stall=5)
    sc.profile(0, LARGE, 0, SOFT1, kmax=kmax, map1=RESET_MAP1)
    sc.profile(1, SMALL, 0, SOFT1, kmax=kmax, map1=RESET_MAP1)
    return Tags()


# Lone (1023,813) jobs, each with an at-once flip of one store of context 0 at a swept time after its
# last pass closed, every outcome that time allows accepted
def timed_sweep(sc, tags, store, offsets):
    image = word(sc, 0, LARGE, iterating(3, 5), "three to five iterations")
    for offset in offsets:
        quiet(sc)
        job = sc.command(tags(), 0, image=image)
        sc.state_maybe([job], sc.state_inject_at(job, parity.AFTER_CLOSE, offset, store, 0,
                                                 index_of(sc, store, LARGE)))
    quiet(sc)
    sc.read_state(0)


# Next-write injections, one store of each context, with the other context's job running on. The
# channel ring is one store whatever the context field says, so the first job's load takes it.
def store_case(sc, store):
    tags = setup(sc)
    for slot, code in ((0, LARGE), (1, SMALL)):
        for context in (0, 1):
            quiet(sc)
            first_image = word(sc, slot, code, iterating(4), "four or more iterations")
            second_image = word(sc, slot, code, iterating(2), "two or more iterations")
            injection = sc.state_inject(store, context, index_of(sc, store, code), parity.NEXT_WRITE)
            first = sc.command(tags(), slot, image=first_image)
            second = sc.command(tags(), slot, image=second_image)
            placed = pair_contexts(first, second)
            if store == parity.CHAN:
                sc.state_hit(first, injection, context=0)
            else:
                sc.state_hit(placed[context], injection)

            # The injection is used up, so the next pair runs clean in both contexts
            quiet(sc)
            sc.command(tags(), slot, image=first_image)
            sc.command(tags(), slot, image=second_image)
            quiet(sc)
            sc.read_state(slot)


def parity_store_chan(sc):
    store_case(sc, parity.CHAN)
    channel_second(sc, Tags(0x80))


# A channel ring error found by the second job of a pair is reported with context 1. The first job
# is a (255,191) word, whose load leaves the positions from 255 up alone.
def channel_second(sc, tags):
    sc.profile(2, MEDIUM, 0, SOFT1, kmax=8, map1=RESET_MAP1)
    n = codes.CODES[MEDIUM].n
    for _ in range(2):
        quiet(sc)
        first_image = word(sc, 2, MEDIUM, failing(8), "eight failed iterations")
        second_image = word(sc, 0, LARGE, iterating(2), "two or more iterations")
        index = n + int(sc.rng.integers(0, codes.CODES[LARGE].n - n))
        injection = sc.state_inject(parity.CHAN, 2, index, parity.NEXT_WRITE)
        first = sc.command(tags(), 2, image=first_image)
        second = sc.command(tags(), 0, image=second_image)
        require(pair_contexts(first, second)[1] is second, "the second job decodes in context 1")
        sc.state_hit(second, injection, context=1)
    quiet(sc)
    sc.read_state(0)


def parity_store_llr(sc):
    store_case(sc, parity.LLR)


def parity_store_msg(sc):
    store_case(sc, parity.MSG)


def parity_store_bundle(sc):
    store_case(sc, parity.BUNDLE)


# One channel ring word read by q taps of the first line phase
def parity_many_taps(sc):
    tags = setup(sc)
    for slot, code in ((0, LARGE), (1, SMALL)):
        for position in (0, codes.CODES[code].n - 1, index_of(sc, parity.CHAN, code)):
            quiet(sc)
            image = word(sc, slot, code, iterating(1), "one or more iterations")
            injection = sc.state_inject(parity.CHAN, 0, position, parity.NEXT_WRITE)
            job = sc.command(tags(), slot, image=image)
            require(lone_context(job) == 0, "a lone job decodes in context 0")
            sc.state_hit(job, injection, context=0)
        quiet(sc)
        sc.read_state(slot)


# A working LLR read only by the line phase after a bit phase with a zero syndrome
def speculative(sc, slot, code):
    tags = setup(sc, kmax=5)
    for _ in range(3):
        quiet(sc)
        image = word(sc, slot, code, iterating(1, 1), "exactly one iteration")
        injection = sc.state_inject(parity.LLR, 0, index_of(sc, parity.LLR, code), parity.NEXT_WRITE)
        sc.state_hit(sc.command(tags(), slot, image=image), injection)
    quiet(sc)
    sc.read_state(slot)


def parity_speculative_63(sc):
    speculative(sc, 1, SMALL)


def parity_speculative_1023(sc):
    speculative(sc, 0, LARGE)


# A message read by the final bit phase, whose syndrome is zero
def parity_final_bit_zero(sc):
    tags = setup(sc)
    for limit in (1, 0):
        quiet(sc)
        sc.restart_limit(limit, expect=0)
        for slot, code in ((0, LARGE), (1, SMALL)):
            for _ in range(2):
                quiet(sc)
                image = word(sc, slot, code, iterating(1, 1), "exactly one iteration")
                injection = sc.state_inject(parity.MSG, 0, index_of(sc, parity.MSG, code), parity.NEXT_WRITE)
                sc.state_hit(sc.command(tags(), slot, image=image), injection)
            quiet(sc)
            sc.read_state(slot)
    sc.restart_limit(1, expect=0)


def rearm_until(sc, job, slot, store, index, count):
    """Arm the next write again each time STATE_ERRORS[slot] reaches the next count. The line
    n - 1 is read by the first bit group, so the bit phase that found the error writes no
    message and the re-armed word lands in the restart."""
    for seen in range(1, count + 1):
        sc.poll(k.state_errors_addr(slot), seen)
        sc.state_hit(job, sc.state_inject(store, 0, index, parity.NEXT_WRITE))


# RESTART_LIMIT 0 and 3
def parity_limits(sc):
    tags = setup(sc)
    for slot, code in ((0, LARGE), (1, SMALL)):
        n = codes.CODES[code].n
        image = word(sc, slot, code, iterating(2), "two or more iterations")
        quiet(sc)
        sc.write(k.state_errors_addr(slot), 0)
        sc.restart_limit(0, expect=0)
        injection = sc.state_inject(parity.CHAN, 0, index_of(sc, parity.CHAN, code), parity.NEXT_WRITE)
        sc.state_hit(sc.command(tags(), slot, image=image), injection, context=0)
        quiet(sc)
        sc.read_state(slot)

        sc.write(k.state_errors_addr(slot), 0)
        sc.restart_limit(3, expect=0)
        injection = sc.state_inject(parity.MSG, 0, n - 1, parity.NEXT_WRITE)
        job = sc.command(tags(), slot, image=image)
        sc.state_hit(job, injection)
        rearm_until(sc, job, slot, parity.MSG, n - 1, 3)
        quiet(sc)
        sc.read_state(slot)
        sc.read(k.REG_RESTART_LIMIT)
    sc.restart_limit(1, expect=0)


# RESTART_LIMIT lowered to 0 while a job with the latched limit 1 restarts
def parity_limit_lowered(sc):
    tags = setup(sc)
    for slot, code in ((0, LARGE), (1, SMALL)):
        n = codes.CODES[code].n
        quiet(sc)
        sc.restart_limit(1, expect=0)
        sc.write(k.state_errors_addr(slot), 0)
        image = word(sc, slot, code, iterating(2), "two or more iterations")
        injection = sc.state_inject(parity.MSG, 0, n - 1, parity.NEXT_WRITE)
        job = sc.command(tags(), slot, image=image)
        sc.state_hit(job, injection)
        sc.wait_input()
        sc.poll(k.state_errors_addr(slot), 1)
        sc.restart_limit(0, expect=0)
        quiet(sc)
        sc.read_state(slot)

        # A job dispatched after the write has no restart left
        injection = sc.state_inject(parity.MSG, 0, n - 1, parity.NEXT_WRITE)
        sc.state_hit(sc.command(tags(), slot, image=image), injection)
        quiet(sc)
        sc.read_state(slot)
        sc.read(k.REG_RESTART_LIMIT)

        # Lowered below the restarts already made, then a second error: the latched 1 is used up
        sc.restart_limit(1, expect=0)
        injection = sc.state_inject(parity.MSG, 0, n - 1, parity.NEXT_WRITE)
        job = sc.command(tags(), slot, image=image)
        sc.state_hit(job, injection)
        sc.wait_input()
        sc.poll(k.state_errors_addr(slot), 3)
        sc.restart_limit(0, expect=0)
        sc.state_hit(job, sc.state_inject(parity.MSG, 0, n - 1, parity.NEXT_WRITE))
        quiet(sc)
        sc.read_state(slot)
    sc.restart_limit(1, expect=0)


# An abort meeting an error, at several points of the job
def parity_abort(sc):
    tags = setup(sc)
    image = word(sc, 0, LARGE, iterating(3), "three or more iterations")
    for delay in (0, 40, 80, 120, 160, 240, 320, 480, 640, 900):
        quiet(sc)
        injection = sc.state_inject(parity.MSG, 0, index_of(sc, parity.MSG, LARGE), parity.NEXT_WRITE)
        job = sc.command(tags(), 0, image=image)
        sc.state_hit(job, injection)
        sc.wait_input()
        sc.delay(delay)
        sc.abort(job.tag)
    quiet(sc)
    sc.read_state(0)


# An error, then reset in mid-traffic, and a waiting injection that reset discards
def parity_reset(sc):
    tags = setup(sc)
    long_image = word(sc, 0, LARGE, iterating(4), "four or more iterations")
    image = word(sc, 0, LARGE, iterating(2), "two or more iterations")
    sc.state_inject(parity.LLR, 1, index_of(sc, parity.LLR, LARGE), parity.NEXT_WRITE)
    injection = sc.state_inject(parity.CHAN, 0, index_of(sc, parity.CHAN, LARGE), parity.NEXT_WRITE)
    job = sc.command(tags(), 0, image=long_image)
    sc.state_hit(job, injection, context=0)
    sc.poll(k.state_errors_addr(0), 1)
    for _ in range(3):
        sc.command(tags(), 0, image=image)
    sc.delay(100)
    sc.reset(first_job_args=dict(tag=tags(), slot=0, image=long_image), first_read=k.REG_RESTART_LIMIT,
             first_beat=True)

    # Both contexts run clean, although context 1 had an injection waiting before the reset
    sc.command(tags(), 0, image=image)
    quiet(sc)
    sc.read_state(0)
    sc.read(k.REG_RESTART_LIMIT)
    first = sc.command(tags(), 0, image=long_image)
    second = sc.command(tags(), 0, image=image)
    require(pair_contexts(first, second)[1] is second, "the second job decodes in context 1")
    quiet(sc)
    sc.read_state(0)


# Commits to the slot of a job that restarts: the first flips at once, the second waits
def parity_commit_restart(sc):
    tags = setup(sc)
    n = codes.CODES[LARGE].n
    image = word(sc, 0, LARGE, iterating(2), "two or more iterations")
    quiet(sc)
    injection = sc.state_inject(parity.MSG, 0, n - 1, parity.NEXT_WRITE)
    sc.pin_completions(True)
    job = sc.command(tags(), 0, image=image)
    sc.state_hit(job, injection)
    sc.wait_cmd(job)
    sc.poll(k.state_errors_addr(0), 1)
    sc.profile(0, LARGE, 0, SOFT1, kmax=6, map1=RESET_MAP1)
    sc.check_pending(0, False)
    sc.profile(0, LARGE, 0, SOFT1, kmax=7, map1=RESET_MAP1)
    sc.check_pending(0, True)
    held = sc.command(tags(), 0, image=image)
    sc.delay(50)
    sc.check_admitted(held, False)
    sc.read(k.REG_COMMIT_STATUS)
    sc.pin_completions(False)
    quiet(sc)
    sc.read(k.REG_COMMIT_STATUS)
    sc.read_state(0)


# A parity flip on the bound bank while its job waits to restart
def parity_profile_flip(sc):
    tags = setup(sc)
    n = codes.CODES[LARGE].n
    image = word(sc, 0, LARGE, iterating(2), "two or more iterations")
    quiet(sc)
    injection = sc.state_inject(parity.CHAN, 0, n - 1, parity.NEXT_WRITE)
    job = sc.command(tags(), 0, image=image)
    sc.state_hit(job, injection, context=0)
    sc.wait_input()
    sc.poll(k.state_errors_addr(0), 1)
    sc.restart_flip(job, sc.admission[0], 0)
    quiet(sc)
    sc.read_state(0)

    # The flip stays, so the next job on that bank fails at dispatch
    sc.command(tags(), 0, image=image)
    quiet(sc)
    sc.read(k.bank_addr(0, sc.admission[0], 0))


# Flips at once into free contexts and the empty channel ring are healed by the next jobs
def parity_idle_heal(sc):
    tags = setup(sc)
    for slot, code in ((0, LARGE), (1, SMALL)):
        c = codes.CODES[code]
        images = [word(sc, slot, code, iterating(4), "four or more iterations") for _ in range(2)]
        images.append(word(sc, slot, code, iterating(2), "two or more iterations"))
        for round_index in range(2):
            quiet(sc)
            for store in parity.STORES:
                for context in range(k.CONTEXT_COUNT):
                    limit = c.q + 1 if store == parity.BUNDLE else c.n
                    index = (0, limit - 1)[round_index] if context else index_of(sc, store, code)
                    sc.state_inject(store, context, index, parity.AT_ONCE)
            in_turn(*[sc.command(tags(), slot, image=image) for image in images])
        quiet(sc)
        sc.read_state(slot)


# A working LLR flipped after the last line phase of its job, then flips swept over a lone job.
# Table mode runs the same scenario with its own map.
def llr_after_taps(sc, algorithm, map1):
    sc.knobs(in_gap=0, out_stall=5, cpl_stall=5)
    tags = Tags()
    sc.profile(0, LARGE, 0, SOFT1, kmax=3, map1=map1, algorithm=algorithm)
    sc.profile(1, LARGE, 0, SOFT1, kmax=8, map1=map1, algorithm=algorithm)
    ending = word(sc, 0, LARGE, lambda r: r.iterations == 3, "three iterations")
    heavy = word(sc, 1, LARGE, failing(8), "eight failed iterations")
    later = word(sc, 0, LARGE, iterating(2, 3), "two or three iterations")
    for _ in range(3):
        quiet(sc)
        first = sc.command(tags(), 0, image=ending)
        second = sc.command(tags(), 1, image=heavy)
        placed = pair_contexts(first, second)
        require(placed[0] is first, "the first job decodes in context 0")
        sc.state_inject_at(first, parity.AFTER_OUTPUT, 1, parity.LLR, 0, index_of(sc, parity.LLR, LARGE))
        sc.command(tags(), 0, image=later)
    quiet(sc)
    sc.read_state(0)

    sc.profile(0, LARGE, 0, SOFT1, kmax=8, map1=map1, algorithm=algorithm)
    timed_sweep(sc, tags, parity.LLR, range(60, 700, 40))


def parity_llr_after_taps(sc):
    llr_after_taps(sc, MINSUM, RESET_MAP1)


# Bundle totals flipped at once while a line phase adds to them
def parity_bundle_mid_line(sc):
    tags = setup(sc)
    timed_sweep(sc, tags, parity.BUNDLE, range(70, 560, 30))


# Younger soft jobs finish while the oldest restarts, and hold their results
def parity_four_in_flight(sc):
    tags = setup(sc)
    images = [word(sc, 0, LARGE, iterating(2), "two or more iterations") for _ in range(4)]
    for store in (parity.CHAN, parity.MSG):
        quiet(sc)
        injection = sc.state_inject(store, 0, index_of(sc, store, LARGE), parity.NEXT_WRITE)
        jobs = [sc.command(tags(), 0, image=image) for image in images]
        sc.state_hit(jobs[0], injection, context=0)
        for _ in range(3):
            sc.command(tags(), 1, image=word(sc, 1, SMALL, iterating(1), "one or more iterations"))
        quiet(sc)
        sc.read_state(0)


# Registers of state parity
def parity_registers(sc):
    tags = setup(sc)
    sc.read(k.REG_RESTART_LIMIT)
    sc.read(k.REG_STATE_ERROR_LAST)
    sc.read(k.REG_STATE_INJECT)
    for slot in range(k.NUM_SLOTS):
        sc.read(k.state_errors_addr(slot))

    # RESTART_LIMIT
    for value in (0, 3, 2, 1):
        sc.restart_limit(value, expect=0)
        sc.read(k.REG_RESTART_LIMIT)
    for value in (0x4, 0x7, 0x8000_0001, 0x100):
        sc.restart_limit(value, expect=1)
        sc.read(k.REG_RESTART_LIMIT)
    sc.restart_limit(0xFFFF_FFFF, strb=0xE, expect=0)
    sc.read(k.REG_RESTART_LIMIT)
    sc.restart_limit(0x0000_0002, strb=0x1, expect=0)
    sc.read(k.REG_RESTART_LIMIT)
    sc.restart_limit(1, expect=0)

    # STATE_INJECT refusals
    refused = (
        dict(store=parity.CHAN, index=1023),
        dict(store=parity.LLR, index=1023),
        dict(store=parity.MSG, index=1023),
        dict(store=parity.BUNDLE, index=33),
        dict(store=parity.BUNDLE, index=1022),
        dict(store=parity.CHAN, index=5, reserved=1 << 10),
        dict(store=parity.CHAN, index=5, reserved=1 << 18),
        dict(store=parity.BUNDLE, index=5, reserved=1 << 19),
        dict(store=parity.CHAN, index=5, context=3),
        dict(store=parity.LLR, index=5, context=3),
        dict(store=parity.BUNDLE, index=32, context=3),
        dict(store=parity.MSG, index=5, reserved=1 << 21),
        dict(store=parity.LLR, index=5, reserved=1 << 31),
        dict(store=parity.LLR, index=5, strb=0x7),
        dict(store=parity.BUNDLE, index=5, strb=0x1),
    )
    for case in refused:
        reserved = case.get("reserved", 0)
        strb = case.get("strb", 0xF)
        result = sc.state_inject(case["store"], case.get("context", 1), case["index"], parity.NEXT_WRITE, strb=strb,
                                 reserved=reserved)
        require(result is None, f"STATE_INJECT {case} must be refused")
    sc.read(k.REG_STATE_INJECT)

    # Accepted at the range limits, at once into idle contexts
    for store, index in ((parity.CHAN, 1022), (parity.BUNDLE, 32), (parity.MSG, 0)):
        for context in (1, 2):
            require(sc.state_inject(store, context, index, parity.AT_ONCE) is not None,
                    "an index in range is accepted")

    # STATE_ERROR_LAST is read-only, STATE_ERRORS is cleared by any write
    sc.write(k.REG_STATE_ERROR_LAST, 0xFFFF_FFFF, expect=1)
    sc.write(k.state_errors_addr(3), 0x1234, expect=0)
    sc.read(k.state_errors_addr(3))

    # A counted error sets the counter, the record and IRQ_STATUS.STATE, which drives irq
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_STATE)
    sc.read(k.REG_IRQ_ENABLE)
    image = word(sc, 1, SMALL, iterating(2), "two or more iterations")
    for slot, context in ((1, 0), (1, 1)):
        quiet(sc)
        injection = sc.state_inject(parity.BUNDLE, context, 3, parity.NEXT_WRITE)
        first = sc.command(tags(), slot, image=word(sc, slot, SMALL, iterating(4), "four or more iterations"))
        second = sc.command(tags(), slot, image=image)
        sc.state_hit(pair_contexts(first, second)[context], injection)
        quiet(sc)
        sc.read_state(slot)
        sc.check_irq()
    sc.write(k.REG_IRQ_STATUS, k.IRQ_STATE)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    sc.write(k.state_errors_addr(1), 0)
    sc.read(k.state_errors_addr(1))
    sc.read(k.REG_STATE_ERROR_LAST)
    sc.write(k.REG_IRQ_ENABLE, 0)

    # A HARD job never reaches a soft stage, so a waiting injection stays for the next soft job
    sc.profile(2, SMALL, 0, HARD)
    quiet(sc)
    injection = sc.state_inject(parity.CHAN, 0, 7, parity.NEXT_WRITE)
    sc.decode(tags(), 2, SMALL, 0, [1])
    quiet(sc)
    sc.state_hit(sc.command(tags(), 1, image=image), injection, context=0)
    quiet(sc)
    sc.read_state(1)



# The cost of one restart on a lone (1023,813) codeword at Kmax 5 that runs every iteration, beside
# the same word without an error. The channel ring word is read by the first line phase, so the
# first attempt ends after one line phase and the restart runs the whole stage again.
def parity_restart_latency(sc):
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    sc.profile(0, LARGE, 0, SOFT1, kmax=5, map1=RESET_MAP1)
    tags = Tags()
    quiet(sc)
    image, _ = sc.pick_awgn(0, LARGE, 0, 4.0, lambda r: r.soft and r.iterations == 5)
    for inject in (False, True):
        quiet(sc)
        injection = None
        if inject:
            injection = sc.state_inject(parity.CHAN, 0, index_of(sc, parity.CHAN, LARGE), parity.NEXT_WRITE)
        job = sc.command(tags(), 0, image=image)
        if injection is not None:
            require(lone_context(job) == 0, "a lone job decodes in context 0")
            sc.state_hit(job, injection, context=0)
        sc.wait_idle()
        sc.latency(job, SOFT1, 5)
    quiet(sc)
    sc.read_state(0)


# Phases of an attempt, as restart_cost counts them
def line_phase(iteration):
    return 2 * iteration - 1


def bit_phase(iteration):
    return 2 * iteration


# Offsets from the last beat of a lone (1023,813) job of the next-write injections that later phases
# take. Positions and lines 0 to 15 form the last group of a phase, so the bit phase of iteration i
# writes such a working LLR, and its line phase such a message, one iteration (144 cycles) after
# iteration i - 1 did. Each offset sits near the middle of its window, which runs from about 205 to
# 355 cycles for the second bit phase and from about 565 to 715 for the fifth line phase.
LLR_BY_SECOND_BIT_PHASE = 290
MESSAGE_BY_FIFTH_LINE_PHASE = 650


# The cost of one restart on a lone (1023,813) codeword at Kmax 5 that decodes OK at its fifth
# iteration, beside the same word without an error. The channel ring error is found by the first
# line phase. A working LLR that the second bit phase writes is found by the line phase of
# iteration 3, and a message that the fifth line phase writes by the bit phase of iteration 5,
# whose syndrome is zero.
def parity_restart_cost(sc):
    sc.knobs(in_gap=0, out_stall=0, cpl_stall=0, cmd_gap=0)
    sc.profile(0, LARGE, 0, SOFT1, kmax=5, map1=RESET_MAP1)
    tags = Tags()
    quiet(sc)
    image, _ = sc.pick_awgn(0, LARGE, 0, 4.0, lambda r: r.status == OK and r.iterations == 5)
    clean = sc.command(tags(), 0, image=image)
    sc.wait_idle()
    sc.latency(clean, SOFT1, 5, 1000)

    quiet(sc)
    injection = sc.state_inject(parity.CHAN, 0, index_of(sc, parity.CHAN, LARGE), parity.NEXT_WRITE)
    first = sc.command(tags(), 0, image=image)
    require(lone_context(first) == 0, "a lone job decodes in context 0")
    sc.state_hit(first, injection, context=0)
    sc.wait_idle()
    sc.latency(first, SOFT1, 5)
    sc.restart_cost(clean, first, line_phase(1))

    for store, offset, phase in ((parity.LLR, LLR_BY_SECOND_BIT_PHASE, line_phase(3)),
                                 (parity.MSG, MESSAGE_BY_FIFTH_LINE_PHASE, bit_phase(5))):
        quiet(sc)
        job = sc.command(tags(), 0, image=image)
        injection = sc.state_inject_at(job, parity.AFTER_CLOSE, offset, store, 0, int(sc.rng.integers(0, 16)),
                                       mode=parity.NEXT_WRITE)
        sc.state_hit(job, injection)
        sc.wait_idle()
        sc.latency(job, SOFT1, 5)
        sc.restart_cost(clean, job, phase, first)
    quiet(sc)
    sc.read_state(0)


# A short restart for the synthesized netlist: one (63,45) word whose channel ring word is flipped
def parity_restart_short(sc):
    tags = setup(sc)
    image = word(sc, 1, SMALL, iterating(1), "one or more iterations")
    injection = sc.state_inject(parity.CHAN, 0, index_of(sc, parity.CHAN, SMALL), parity.NEXT_WRITE)
    job = sc.command(tags(), 1, image=image)
    require(lone_context(job) == 0, "a lone job decodes in context 0")
    sc.state_hit(job, injection, context=0)
    quiet(sc)
    sc.read_state(1)


CASES = {
    "parity_store_chan": parity_store_chan,
    "parity_store_llr": parity_store_llr,
    "parity_store_msg": parity_store_msg,
    "parity_store_bundle": parity_store_bundle,
    "parity_many_taps": parity_many_taps,
    "parity_speculative_63": parity_speculative_63,
    "parity_speculative_1023": parity_speculative_1023,
    "parity_final_bit_zero": parity_final_bit_zero,
    "parity_limits": parity_limits,
    "parity_limit_lowered": parity_limit_lowered,
    "parity_abort": parity_abort,
    "parity_reset": parity_reset,
    "parity_commit_restart": parity_commit_restart,
    "parity_profile_flip": parity_profile_flip,
    "parity_idle_heal": parity_idle_heal,
    "parity_llr_after_taps": parity_llr_after_taps,
    "parity_bundle_mid_line": parity_bundle_mid_line,
    "parity_four_in_flight": parity_four_in_flight,
    "parity_registers": parity_registers,
    "parity_restart_latency": parity_restart_latency,
    "parity_restart_cost": parity_restart_cost,
    "parity_restart_short": parity_restart_short,
}

# Flips timed against a job must reach the outcome they aim at at least once
COVER = {
    "parity_llr_after_taps": parity.COVER_STATE_HEALED,
    "parity_bundle_mid_line": parity.COVER_STATE_RESTART,
}


# A second next-write injection replaces the waiting one of its store and context. The second
# index lies past the (63,45) ring, so the small job runs clean and the large job after it takes it.
# The channel ring is one store, so there the second write replaces the first whatever their
# context fields.
def parity_inject_replaced(sc):
    tags = setup(sc)
    small_image = word(sc, 1, SMALL, iterating(2), "two or more iterations")
    large_image = word(sc, 0, LARGE, iterating(2), "two or more iterations")
    far = codes.CODES[SMALL].n + int(sc.rng.integers(0, codes.CODES[LARGE].n - codes.CODES[SMALL].n))
    for store, first_context in ((parity.CHAN, 0), (parity.MSG, 0), (parity.CHAN, 2)):
        quiet(sc)
        sc.state_inject(store, first_context, index_of(sc, store, SMALL), parity.NEXT_WRITE)
        injection = sc.state_inject(store, 0, far, parity.NEXT_WRITE)
        job = sc.command(tags(), 1, image=small_image)
        require(lone_context(job) == 0, "a lone job decodes in context 0")
        quiet(sc)
        sc.read_state(1)

        job = sc.command(tags(), 0, image=large_image)
        sc.state_hit(job, injection, context=0)
        quiet(sc)
        sc.read_state(0)


CASES["parity_inject_replaced"] = parity_inject_replaced


# STATE_INJECT and CONTEXTS writes timed a few cycles after each event of a lone (63,45) job. The
# testbench checks that every write lands in the cycle its step names. The flips go into context 2,
# which a lone job never binds, and CONTEXTS is written with the value it holds.
def parity_timed_steps(sc):
    tags = setup(sc)
    image = word(sc, 1, SMALL, iterating(2), "two or more iterations")
    for event in (parity.AFTER_CLOSE, parity.AFTER_OUTPUT, parity.AFTER_COMPLETION):
        for offset in (1, 2, 3, 7):
            quiet(sc)
            job = sc.command(tags(), 1, image=image)
            require(lone_context(job) == 0, "a lone job decodes in context 0")
            sc.state_maybe([job], sc.state_inject_at(job, event, offset, parity.BUNDLE, 2,
                                                     index_of(sc, parity.BUNDLE, SMALL)))
            quiet(sc)
            job = sc.command(tags(), 1, image=image)
            sc.contexts_at(job, event, offset, k.CONTEXTS_RESET)
    quiet(sc)
    sc.read_state(1)


CASES["parity_timed_steps"] = parity_timed_steps


# Bundle injections past q. Slot s holds code s, so a job's slot is its code.
def past_q_setup(sc):
    sc.knobs(in_gap=0, out_stall=5, cpl_stall=5)
    for code in (SMALL, MEDIUM, LARGE):
        sc.profile(code, code, 0, SOFT1, kmax=5, map1=RESET_MAP1)
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_STATE)
    images = {code: word(sc, code, code, iterating(2), "two or more iterations") for code in (SMALL, MEDIUM, LARGE)}
    return Tags(), images


def bundle_hit(sc, tags, images, code, index, follow=None):
    """A lone job of code takes a next-write injection of bundle index in context 0. A job of
    code follow after it runs in the same context with nothing armed."""
    quiet(sc)
    injection = sc.state_inject(parity.BUNDLE, 0, index, parity.NEXT_WRITE)
    job = sc.command(tags(), code, image=images[code])
    require(lone_context(job) == 0, "a lone job decodes in context 0")
    sc.state_hit(job, injection)
    if follow is not None:
        quiet(sc)
        sc.command(tags(), follow, image=images[follow])
    quiet(sc)
    sc.read_state(code)
    sc.check_irq()


def clear_state(sc, code):
    sc.write(k.state_errors_addr(code), 0)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_STATE)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()


def in_range(sc, code):
    q = codes.CODES[code].q
    return (0, q, int(sc.rng.integers(1, q)))


# Every bundle index from q + 1 to 32 of (63,45) and (255,191) in context 0, each followed there by
# a job of a larger code that has that bundle and must not take it, four of them in contexts 1 and 2,
# then flips in range on all three codes
def parity_inject_past_q(sc):
    tags, images = past_q_setup(sc)
    for code in (SMALL, MEDIUM):
        for index in range(codes.CODES[code].q + 1, parity.BUNDLE_SLOTS):
            follow = MEDIUM if index <= codes.CODES[MEDIUM].q else LARGE
            bundle_hit(sc, tags, images, code, index, follow=follow)

    # Contexts 1 and 2, behind (1023,813) jobs that iterate while the hit job loads
    leads = [word(sc, LARGE, LARGE, iterating(4), "four or more iterations") for _ in range(2)]
    for code in (SMALL, MEDIUM):
        q = codes.CODES[code].q
        for context in (1, 2):
            for index in (q + 1, q + 2, q + 3, parity.BUNDLE_SLOTS - 1):
                quiet(sc)
                injection = sc.state_inject(parity.BUNDLE, context, index, parity.NEXT_WRITE)
                jobs = [sc.command(tags(), LARGE, image=image) for image in leads[:context]]
                jobs.append(sc.command(tags(), code, image=images[code]))
                require(in_turn(*jobs)[context] is jobs[-1], f"the last job decodes in context {context}")
                sc.state_hit(jobs[-1], injection)
                quiet(sc)
                sc.read_state(code)
                sc.check_irq()

    # Controls
    for code in (SMALL, MEDIUM, LARGE):
        for index in in_range(sc, code):
            bundle_hit(sc, tags, images, code, index)
        clear_state(sc, code)


# RESTART_LIMIT 0: past q the job still completes OK, in range it ends as STATE_ERROR
def parity_inject_past_q_limit(sc):
    tags, images = past_q_setup(sc)
    sc.restart_limit(0, expect=0)
    for code in (SMALL, MEDIUM):
        q = codes.CODES[code].q
        for index in (q + 1, q + 2, q + 3, int(sc.rng.integers(q + 4, parity.BUNDLE_SLOTS)), parity.BUNDLE_SLOTS - 1):
            bundle_hit(sc, tags, images, code, index)
    for code in (SMALL, MEDIUM, LARGE):
        bundle_hit(sc, tags, images, code, int(sc.rng.integers(0, codes.CODES[code].q + 1)))
        clear_state(sc, code)
    sc.read(k.REG_RESTART_LIMIT)
    sc.restart_limit(1, expect=0)


CASES["parity_inject_past_q"] = parity_inject_past_q
CASES["parity_inject_past_q_limit"] = parity_inject_past_q_limit


# Cover points of the bound checkers that a test must reach, handed to its run as +CHECKER_COVER
CHECKER_COVER = {
    "parity_store_chan": "restart_taken,c_report_chan,c_next_write,c_line_clean_read,c_bit_clean_read",
    "parity_store_llr": "c_report_llr,c_next_write",
    "parity_store_msg": "c_bit_report_msg,c_next_write",
    "parity_store_bundle": "c_acc_report,c_inject_write",
    "parity_limits": "state_error_done",
    "parity_limit_lowered": "restart_limit_lowered",
    "parity_abort": "abort_meets_error",
    "parity_profile_flip": "restart_profile_error",
    "parity_idle_heal": "c_at_once,c_inject_now",
    "parity_llr_after_taps": "c_at_once,c_at_once_moving",
    "parity_bundle_mid_line": "c_bit_report_bundle",
    "parity_inject_replaced": "c_next_write_replaced",
    "parity_inject_past_q": "restart_taken",
    "parity_inject_past_q_limit": "state_error_done",
}

"""Read-threshold tracking at the top level, run by gen_cases.py."""

from dataclasses import dataclass

import numpy as np

import acftxn
from acfmodel import bits, codes, tracking
from acftxn import constants as k
from acftxn import parity
from acftxn.channel import DriftChannel
from acftxn.scenario import Image
from corner_cases import RESET_MAP1, RESET_MAP3, require
from gen_cases import HARD, SOFT1, SOFT3, Tags
from parity_cases import iterating, word

SMALL = 0
MEDIUM = 1
LARGE = 2
STALLS = dict(in_gap=10, out_stall=20, cpl_stall=20, cmd_gap=10)

# One offset step is a tenth of either state's spread
SIGMA = 10.0

# Completions that may still be outstanding when a job's first beat is presented. The tests
# accept a drawn stimulus only when the model's own loop meets their demands at every one of
# these lags, so that the demands hold whatever the testbench's stalls do to the timing.
LAGS = (0, 2, 5, 10, 20, 30)
ATTEMPTS = 6

# Three-read map whose sign follows read 1 alone: negative exactly where read 1 gave 1. Along the
# walk 0, 4, 5, 7 of reads placed low first, index 5 (read 0 and read 2 gave 1, read 1 gave 0) is
# a weak 0, so read 0 is not where the hard decisions change.
READ1_MAP3 = (12, 2, -4, -8, 8, 3, -3, -12)


def bound(sc, value):
    sc.write(k.REG_TRACK_BOUND, value, expect=0)


def track_registers(sc, slot):
    for addr in (k.track_offset_addr(slot), k.track_accumulator_addr(slot), k.up_addr(slot),
                 k.corrected_addr(slot)):
        sc.read(addr)


def crafted(sc, code, up, down, reach, shortening=0):
    """Images, the same at every offset, whose read 0 has up cells storing 1 read as 0 and down
    cells storing 0 read as 1."""
    codeword = sc.codeword(code, shortening)
    error = np.zeros_like(codeword)
    ones = np.flatnonzero(codeword == 1)
    zeros = np.flatnonzero(codeword == 0)
    error[sc.rng.choice(ones, up, replace=False)] = 1
    error[sc.rng.choice(zeros, down, replace=False)] = 1
    return sc.same_at_every_offset(sc.image(codeword, [error]), reach)


def heavy(sc, code, reach):
    """Images that no stage corrects at any offset: a quarter of the cells wrong."""
    codeword = sc.codeword(code, 0)
    error = sc.pattern(codeword.size, codeword.size // 4)
    return sc.same_at_every_offset(sc.image(codeword, [error]), reach)


# Drifting channel, closed loop
@dataclass
class DriftSlot:
    slot: int
    code: int
    separation: float
    limit: int
    policy: int = HARD
    three_reads: float = 0.0
    map3: tuple = None
    algorithm: int = k.ALGORITHM_MINSUM


@dataclass
class Demand:
    """At least up and down steps since reset, and the offset within low..high, after job."""

    job: int
    up: int
    down: int
    low: int
    high: int


def drift_points(jobs, separation, swing):
    """The best threshold rises by swing steps over the first 30 % of the jobs, falls to -swing by
    80 % and stays there."""
    return [(0, separation), (0.3 * (jobs - 1), separation + 2 * swing), (0.8 * (jobs - 1), separation - 2 * swing),
            (jobs - 1, separation - 2 * swing)]


def drawn_images(sc, channel, position, code, reads, reach):
    """Unregistered images of one job, one per offset, from cells drawn once."""
    codeword = sc.codeword(code, 0)
    voltages = channel.voltages(codeword, position, sc.rng.standard_normal(codeword.size))
    images = {}
    for offset in range(-reach, reach + 1):
        errors = [read ^ codeword for read in channel.reads(voltages, offset, reads)]
        images[offset] = Image(-1, codeword, errors + [np.zeros_like(codeword)] * (3 - reads))
    return images


def loop_counts(predicted, limit, reach, lag, checkpoints):
    """Steps up and down and the offset after each job of the model's loop, with each job read at
    the offset left by all but the last lag completions, or by all of them after a checkpoint."""
    tracker = tracking.Tracker(slots=1, bound=reach)
    after = []
    history = []
    up = down = 0
    idle = 0
    for index, results in enumerate(predicted):
        if index in checkpoints:
            idle = index
        source = max(index - lag - 1, idle - 1)
        offset = after[source] if source >= 0 else 0
        result = results[offset]
        if result.status == k.OK and result.stage != k.STAGE_NONE:
            total = tracker.accumulators[0] + 2 * result.up - result.corrected
            up += total >= limit
            down += total <= -limit
            tracker.complete(tracker.admit(0), limit, result.corrected, result.up)
        after.append(tracker.offsets[0])
        history.append((up, down, tracker.offsets[0]))
    return history


def drift_stimulus(sc, spec, jobs, reach, swing, demands, checkpoints):
    """Draw a job stream for one slot whose model loop meets the demands at every lag."""
    channel = DriftChannel(SIGMA, drift_points(jobs, spec.separation, swing))
    for _ in range(ATTEMPTS):
        stream = []
        for position in range(jobs):
            reads = 3 if sc.rng.random() < spec.three_reads else 1
            images = drawn_images(sc, channel, position, spec.code, reads, reach)
            predicted = {offset: sc.predict(spec.slot, image, reads) for offset, image in images.items()}
            stream.append((reads, images, predicted))
        met = True
        for lag in LAGS:
            history = loop_counts([entry[2] for entry in stream], spec.limit, reach, lag, checkpoints)
            for demand in demands:
                up, down, offset = history[demand.job]
                if up < demand.up or down < demand.down or not demand.low <= offset <= demand.high:
                    met = False
        if met:
            return stream
    raise acftxn.ScenarioError(f"{sc.name}: no stream in {ATTEMPTS} draws meets the step demands on slot {spec.slot}")


def register(sc, images):
    return {offset: sc.image(image.codeword, image.errors) for offset, image in images.items()}


def drift_run(sc, specs, jobs, reach, swing, demands):
    """Closed-loop drift on several slots at once, jobs of the slots interleaved at random, with a
    quiet checkpoint after each demand. Returns the streams by slot."""
    sc.knobs(**STALLS)
    tags = Tags()
    bound(sc, reach)
    for spec in specs:
        sc.profile(spec.slot, spec.code, 0, spec.policy, map1=RESET_MAP1, map3=spec.map3 or RESET_MAP3,
                   limit=spec.limit, algorithm=spec.algorithm)
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_TRACK | k.IRQ_UNCORRECTABLE)
    sc.wait_idle()
    checkpoints = {demand.job + 1 for demand in demands[:-1]}
    streams = {spec.slot: drift_stimulus(sc, spec, jobs, reach, swing, demands, checkpoints) for spec in specs}
    ends = [demand.job + 1 for demand in demands]
    for start, end, demand in zip([0] + ends, ends, demands):
        order = [spec.slot for spec in specs for _ in range(start, end)]
        sc.rng.shuffle(order)
        position = {spec.slot: start for spec in specs}
        for slot in order:
            reads, images, _ = streams[slot][position[slot]]
            sc.command(tags(), slot, reads=reads, image=register(sc, images))
            position[slot] += 1
            if sc.rng.random() < 0.04:
                track_registers(sc, slot)
        sc.wait_idle()
        for spec in specs:
            sc.check_steps(spec.slot, demand.up, demand.down, demand.low, demand.high)
            track_registers(sc, spec.slot)
        sc.check_offset()
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    return streams


def drift_demands(jobs, down, highest):
    """The offsets follow the best threshold up to near +3.5 steps at the peak, then down towards
    -3.5 steps, under a bound of 4."""
    return [Demand(int(0.3 * (jobs - 1)), 2, 0, 1, 4), Demand(jobs - 1, 2, down, -4, highest)]


def track_drift_hard(sc):
    jobs = 150
    specs = [DriftSlot(1, MEDIUM, 46.0, 6), DriftSlot(2, LARGE, 52.0, 12)]
    drift_run(sc, specs, jobs, 4, 3.5, drift_demands(jobs, 4, -2))


def track_drift_soft(sc):
    jobs = 100
    policy = HARD | SOFT1 | SOFT3
    specs = [DriftSlot(1, MEDIUM, 40.0, 6, policy, 0.4), DriftSlot(2, LARGE, 44.0, 12, policy, 0.4)]
    drift_run(sc, specs, jobs, 4, 3.5, drift_demands(jobs, 3, -1))


def track_soft3_read1(sc):
    """SOFT3 alone, with a map whose sign boundary sits at read 1. The up counts must be those
    against read 0, so the test also checks that they differ from those against read 1 in most
    OK jobs, or a decoder counting against the LLR signs would pass."""
    jobs = 60
    specs = [DriftSlot(1, MEDIUM, 40.0, 6, SOFT3, 1.0, READ1_MAP3),
             DriftSlot(2, LARGE, 44.0, 12, SOFT3, 1.0, READ1_MAP3)]
    streams = drift_run(sc, specs, jobs, 4, 3.5, drift_demands(jobs, 3, -1))
    differing = total = 0
    for spec in specs:
        info = codes.CODES[spec.code].k
        for _, images, predicted in streams[spec.slot]:
            for offset, result in predicted.items():
                codeword = images[offset].codeword
                if result.status != k.OK or result.words != bits.pack(codeword[:info]):
                    continue
                read1 = images[offset].reads[1]
                total += 1
                differing += int(np.count_nonzero((codeword == 1) & (read1 == 0))) != result.up
    require(total and differing * 2 > total, f"{sc.name}: only {differing} of {total} OK results count differently "
                                             "against read 1")


def track_offset_upset(sc):
    """Single stored bits of an offset flipped, at quiet points with a known offset and timed
    into the update cycles of a drifting slot, held for one cycle and for many."""
    sc.knobs(**STALLS)
    tags = Tags(0x40)
    reach = 4
    bound(sc, reach)
    spec = DriftSlot(3, MEDIUM, 46.0, 4)
    sc.profile(spec.slot, spec.code, 0, HARD, limit=spec.limit)
    sc.profile(4, SMALL, 0, HARD, limit=1)
    sc.wait_idle()

    # Known offsets: every bit of the codeword, one at a time, with the next steps after it
    for value in (3, -4, 1):
        sc.write(k.track_offset_addr(4), value, expect=0)
        for bit in range(k.OFFSET_CODE_BITS):
            sc.force_offset(4, bit, cycles=1 + bit % 3)
            sc.check_offset(4, value)
            sc.read(k.track_offset_addr(4))
        sc.force_offset(4, int(sc.rng.integers(0, k.OFFSET_CODE_BITS)), cycles=200)
        sc.read(k.track_offset_addr(4))
        sc.delay(220)
        sc.check_offset(4, value)
        sc.read(k.track_accumulator_addr(4))

    # Upsets timed into the update cycle of a step, and held across later steps
    for direction in (1, -1):
        for bit in range(k.OFFSET_CODE_BITS):
            up, down = (2, 0) if direction > 0 else (0, 2)
            job = sc.command(tags(), 4, image=crafted(sc, SMALL, up, down, reach))
            sc.force_offset(4, bit, cycles=1 + 4 * (bit % 2), job=job, offset=1 + bit % 3)
            sc.wait_cpl(job)
            sc.check_offset(4)
        sc.wait_idle()
        sc.check_steps(4, k.OFFSET_CODE_BITS, k.OFFSET_CODE_BITS * (direction < 0), direction * reach,
                       direction * reach)
        sc.read(k.track_offset_addr(4))

    # A drifting slot with long upsets under traffic
    demands = [Demand(59, 1, 2, -4, -1)]
    stream = drift_stimulus(sc, spec, 60, reach, 3.5, demands, set())
    for position, (reads, images, _) in enumerate(stream):
        job = sc.command(tags(), spec.slot, reads=reads, image=register(sc, images))
        if position % 6 == 3:
            sc.force_offset(spec.slot, int(sc.rng.integers(0, k.OFFSET_CODE_BITS)), cycles=int(sc.rng.integers(1, 300)),
                            job=job, offset=int(sc.rng.integers(1, 4)))
    sc.wait_idle()
    sc.check_steps(spec.slot, 1, 2, -4, -1)
    sc.check_offset()
    track_registers(sc, spec.slot)


def track_bounds(sc):
    """Steps onto both bounds and clamped beyond them, writes beyond the bound, the bound lowered
    below the offsets, a bound write meeting a step, and TRACK_BOUND's reserved bits."""
    sc.knobs(**STALLS)
    tags = Tags(0x60)
    slot = 0
    other = 1
    reach = 4
    bound(sc, 3)
    sc.read(k.REG_TRACK_BOUND)
    sc.profile(slot, SMALL, 0, HARD, limit=1)
    sc.profile(other, MEDIUM, 0, HARD, limit=2)
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_TRACK)
    sc.wait_idle()

    # Up to +3 and clamped there, then down to -3 and clamped there
    for _ in range(5):
        sc.command(tags(), slot, image=crafted(sc, SMALL, 2, 0, reach))
    sc.wait_idle()
    sc.check_steps(slot, 5, 0, 3, 3)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()
    sc.write(k.REG_IRQ_STATUS, k.IRQ_TRACK)
    sc.read(k.REG_IRQ_STATUS)
    for _ in range(8):
        sc.command(tags(), slot, image=crafted(sc, SMALL, 0, 3, reach))
    for _ in range(4):
        sc.command(tags(), other, image=crafted(sc, MEDIUM, 1, 3, reach))
    sc.wait_idle()
    sc.check_steps(slot, 5, 8, -3, -3)
    sc.check_steps(other, 0, 4, -3, -3)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()

    # Writes beyond the bound, with a partial strobe, and to the accumulator
    for value, strb in ((4, 0xF), (-4, 0xF), (0x7FFF_FFFF, 0xF), (0x8000_0000, 0xF), (0x100, 0xF), (2, 0x7),
                        (2, 0x1), (2, 0x0)):
        sc.write(k.track_offset_addr(slot), value & 0xFFFF_FFFF, strb=strb, expect=1)
    sc.write(k.track_accumulator_addr(slot), 0, expect=1)
    sc.read(k.track_offset_addr(slot))
    sc.check_offset(slot)
    sc.write(k.track_offset_addr(slot), 3, expect=0)
    sc.write(k.track_offset_addr(2), -3 & 0xFFFF_FFFF, expect=0)
    sc.check_offset(slot, 3)
    sc.read(k.track_offset_addr(slot))
    sc.read(k.track_offset_addr(2))
    sc.read(k.track_accumulator_addr(slot))

    # The bound lowered below offsets that the script knows and that the tracker set
    bound(sc, 1)
    sc.check_offset(slot, 1)
    sc.check_offset(2, -1)
    sc.check_steps(other, 0, 4, -1, -1)
    for each in (slot, other, 2):
        sc.read(k.track_offset_addr(each))
    sc.write(k.track_offset_addr(slot), 2, expect=1)
    sc.write(k.track_offset_addr(slot), -1 & 0xFFFF_FFFF, expect=0)
    sc.check_offset(slot, -1)

    # Reserved bits of TRACK_BOUND, strobes of byte 0
    for value, strb, error in ((0x80, 0xF, 1), (0x105, 0x3, 1), (0x0100_0002, 0xF, 1), (0x0000_0100, 0x2, 0),
                               (0x7F, 0x0, 0), (0xFFFF_FF02, 0x1, 0)):
        sc.write(k.REG_TRACK_BOUND, value, strb=strb, expect=error)
        sc.read(k.REG_TRACK_BOUND)
    sc.check_offset(slot, -1)

    # Bound 0: every step lands on the bound
    bound(sc, 0)
    sc.check_offset(value=0)
    sc.write(k.REG_IRQ_STATUS, k.IRQ_TRACK)
    for _ in range(3):
        sc.command(tags(), slot, image=crafted(sc, SMALL, 2, 0, reach))
    sc.wait_idle()
    sc.check_steps(slot, 8, 8, 0, 0)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()

    # A bound write in the update cycle of a step, so the step is clamped to the new bound
    bound(sc, 4)
    sc.write(k.track_offset_addr(slot), 2, expect=0)
    sc.hold_completions(True)
    job = sc.command(tags(), slot, image=crafted(sc, SMALL, 2, 0, reach))
    sc.timed_bound_write(2, job, offset=1)
    sc.hold_completions(False)
    sc.wait_idle()
    sc.check_steps(slot, 9, 8, 2, 2)
    sc.read(k.track_offset_addr(slot))
    sc.read(k.REG_TRACK_BOUND)
    bound(sc, 4)
    sc.read(k.REG_IRQ_STATUS)


def track_seed_in_flight(sc):
    """An offset written while jobs of its slot are pending and in flight: they carry the old
    stamp, so their completions leave the seeded offset and accumulator alone."""
    sc.knobs(**STALLS)
    tags = Tags(0x80)
    slot = 2
    reach = 4
    bound(sc, reach)
    sc.profile(slot, MEDIUM, 0, HARD, limit=2)
    sc.profile(5, MEDIUM, 0, HARD, limit=2)
    sc.wait_idle()
    for seed in (-2, 3):
        sc.hold_completions(True)
        jobs = [sc.command(tags(), slot, image=crafted(sc, MEDIUM, 3, 0, reach), send=False) for _ in range(8)]
        # Another slot's jobs keep the tracker busy meanwhile
        others = [sc.command(tags(), 5, image=crafted(sc, MEDIUM, 0, 2, reach), send=False) for _ in range(2)]
        sc.send(through=jobs[4].items[-1])
        sc.wait_cmd(others[-1])
        sc.write(k.track_offset_addr(slot), seed & 0xFFFF_FFFF, expect=0)
        sc.send()
        sc.hold_completions(False)
        sc.wait_idle()
        sc.check_offset(slot, seed)
        sc.read(k.track_offset_addr(slot))
        sc.read(k.track_accumulator_addr(slot))
        sc.read(k.up_addr(slot))

    # Jobs admitted after the seed move it
    for _ in range(2):
        sc.command(tags(), slot, image=crafted(sc, MEDIUM, 3, 0, reach))
    sc.wait_idle()
    sc.check_steps(slot, 2, 0, 4, 4)
    sc.check_offset()
    track_registers(sc, slot)
    track_registers(sc, 5)


def track_rewrite_live(sc):
    """Two offset writes while jobs of the slot are pending and in flight, a write in the cycle of
    an admission of the slot and one in the cycle of a completion handshake of the slot, each
    with more jobs of the slot live. Every job live at a write leaves the seed alone."""
    sc.knobs(**STALLS)
    tags = Tags(0x20)
    slot = 2
    other = 5
    reach = 4
    bound(sc, reach)
    sc.profile(slot, MEDIUM, 0, HARD, limit=2)
    sc.profile(other, MEDIUM, 0, HARD, limit=2)
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_TRACK)
    sc.wait_idle()
    live_field = 8 * sc.admission[slot]

    def rising():
        return crafted(sc, MEDIUM, 3, 0, reach)

    def seeded(jobs, value):
        """After each completion's update, the seed and a zero accumulator."""
        for job in jobs:
            sc.wait_cpl(job)
            sc.delay(2)
            sc.check_offset(slot, value)
            sc.read(k.track_offset_addr(slot))
            sc.read(k.track_accumulator_addr(slot))

    def resume(steps_down, value):
        for _ in range(2):
            sc.command(tags(), slot, image=crafted(sc, MEDIUM, 0, 3, reach))
        sc.wait_idle()
        sc.check_steps(slot, 0, steps_down, value, value)
        sc.check_offset(slot)
        track_registers(sc, slot)

    # Eight jobs of the slot and two of another slot are admitted with completions held. Four can
    # be in flight and the rest wait in the queue, and only the first four have their passes. A
    # ninth job of the slot is admitted between the two writes.
    sc.hold_completions(True)
    held = [sc.command(tags(), slot, image=rising(), send=False) for _ in range(8)]
    others = [sc.command(tags(), other, image=crafted(sc, MEDIUM, 0, 3, reach), send=False) for _ in range(2)]
    sc.send(through=held[3].items[-1])
    sc.wait_cmd(others[-1])
    sc.poll(k.live_addr(slot), 8 << live_field, 0x1F << live_field, timeout=50)
    sc.write(k.track_offset_addr(slot), -2 & 0xFFFF_FFFF, expect=0)
    sc.check_offset(slot, -2)
    between = sc.command(tags(), slot, image=rising(), send=False)
    sc.wait_cmd(between)
    sc.write(k.track_offset_addr(slot), 1, expect=0)
    sc.poll(k.live_addr(slot), 9 << live_field, 0x1F << live_field, timeout=50)
    sc.check_offset(slot, 1)
    sc.read(k.track_accumulator_addr(slot))
    sc.send()
    sc.hold_completions(False)
    seeded(held + [between], 1)
    sc.wait_idle()
    sc.read(k.up_addr(slot))
    resume(2, -1)

    # A write in the cycle of an admission of the slot, with three older jobs of the slot held
    sc.hold_completions(True)
    older = [sc.command(tags(), slot, image=rising(), send=False) for _ in range(3)]
    sc.wait_cmd(older[-1])
    admitted = sc.offset_write_at_admission(slot, 3, tags(), rising(), offset=0)
    sc.check_offset(slot, 3)
    sc.hold_completions(False)
    seeded(older + [admitted], 3)
    sc.wait_idle()
    resume(4, 1)

    # A write in the cycle of the completion handshake of one job, with two more of the slot behind it
    sc.hold_completions(True)
    target = sc.command(tags(), slot, image=rising())
    behind = [sc.command(tags(), slot, image=rising()) for _ in range(2)]
    sc.wait_cmd(behind[-1])
    sc.timed_offset_write(slot, -1, target, offset=0)
    sc.hold_completions(False)
    seeded([target] + behind, -1)
    sc.wait_idle()
    resume(6, -3)
    track_registers(sc, other)
    sc.read(k.REG_IRQ_STATUS)
    sc.check_irq()


def track_write_meets_step(sc):
    """Offset writes in the update cycle of a step of their slot and around it, lost updates that
    would have set TRACK or left an accumulator, one write meeting another slot's step, and writes
    in the cycle of an admission naming the slot."""
    sc.knobs(in_gap=0, out_stall=10, cpl_stall=0, cmd_gap=0)
    tags = Tags(0xA0)
    slot = 3
    other = 4
    high_limit = 5
    reach = 8
    bound(sc, reach)
    sc.profile(slot, SMALL, 0, HARD, limit=1)
    sc.profile(other, SMALL, 0, HARD, limit=1)
    sc.profile(high_limit, SMALL, 0, HARD, limit=4)
    sc.wait_idle()

    def meeting(target, value, image):
        sc.hold_completions(True)
        job = sc.command(tags(), target, image=image)
        sc.timed_offset_write(target, value, job, offset=1)
        sc.hold_completions(False)
        sc.wait_cpl(job)
        sc.wait_idle()
        sc.check_offset(target, value)

    # The write lands one cycle before, in, and one cycle after the update of the step
    values = iter((5, -6, 2, -1, 7, -3, 4, 0, -8))
    for lag in (0, 1, 2, 1, 1, 0, 2, 1):
        sc.hold_completions(True)
        direction = (2, 0) if sc.rng.random() < 0.5 else (0, 2)
        job = sc.command(tags(), slot, image=crafted(sc, SMALL, *direction, reach))
        value = next(values)
        sc.timed_offset_write(slot, value, job, offset=lag)
        sc.hold_completions(False)
        sc.wait_cpl(job)
        sc.wait_idle()
        sc.check_offset(slot, value)
        sc.read(k.track_offset_addr(slot))
        sc.read(k.track_accumulator_addr(slot))

    # Lost steps that would have ended on the bound, one onto +8 and one clamped at -8. TRACK is
    # cleared before each so that IRQ_STATUS shows whether the step was taken.
    for start, direction, value in ((7, (2, 0), 3), (-8, (0, 2), -5)):
        sc.write(k.track_offset_addr(slot), start & 0xFFFF_FFFF, expect=0)
        sc.write(k.REG_IRQ_STATUS, k.IRQ_TRACK)
        sc.read(k.REG_IRQ_STATUS)
        meeting(slot, value, crafted(sc, SMALL, *direction, reach))
        sc.read(k.REG_IRQ_STATUS)
        sc.read(k.track_offset_addr(slot))
        sc.read(k.track_accumulator_addr(slot))

    # Lost updates below the limit, which would have left the accumulator at +3 and at -1
    sc.command(tags(), high_limit, image=crafted(sc, SMALL, 1, 0, reach))
    sc.wait_idle()
    sc.read(k.track_accumulator_addr(high_limit))
    for direction, value in (((2, 0), 2), ((0, 1), -3)):
        meeting(high_limit, value, crafted(sc, SMALL, *direction, reach))
        sc.read(k.track_offset_addr(high_limit))
        sc.read(k.track_accumulator_addr(high_limit))

    # A write to one slot in the update cycle of another slot's step: both take effect
    for value in (3, -2):
        sc.hold_completions(True)
        job = sc.command(tags(), other, image=crafted(sc, SMALL, 2, 0, reach))
        sc.timed_offset_write(slot, value, job, offset=1)
        sc.hold_completions(False)
        sc.wait_idle()
        sc.check_offset(slot, value)
        sc.check_offset(other)
        sc.read(k.track_offset_addr(other))

    # A write in the cycle of an admission naming the slot leaves that job with the old stamp;
    # one cycle later or earlier, with the new one or the old one, as the testbench sees
    for lag, value in ((0, 1), (0, -4), (-1, 2), (1, 6), (0, -2)):
        job = sc.offset_write_at_admission(slot, value, tags(), crafted(sc, SMALL, 2, 0, reach), offset=lag)
        sc.wait_cpl(job)
        sc.wait_idle()
        sc.check_offset(slot)
        sc.read(k.track_offset_addr(slot))
        sc.read(k.track_accumulator_addr(slot))
    sc.read(k.up_addr(slot))


def track_limit_commit(sc):
    """Commits changing L while jobs of the old bank are live, and L = 0."""
    sc.knobs(**STALLS)
    tags = Tags(0xC0)
    slot = 5
    reach = 4
    bound(sc, reach)
    sc.profile(slot, MEDIUM, 0, HARD, limit=2)
    sc.wait_idle()

    # Six jobs under L = 2 still live when L = 4 is committed, then six under L = 4. Each adds
    # +2 under the old bank and -2 under the new one, so only the right L per job gives the
    # tracker's steps.
    old = [sc.command(tags(), slot, image=crafted(sc, MEDIUM, 2, 0, reach), send=False) for _ in range(6)]
    sc.wait_cmd(old[-1])
    sc.profile(slot, MEDIUM, 0, HARD, limit=4)
    for _ in range(6):
        sc.command(tags(), slot, image=crafted(sc, MEDIUM, 0, 2, reach), send=False)
    sc.send()
    sc.wait_idle()
    sc.check_steps(slot, 6, 3, 1, 1)
    track_registers(sc, slot)

    # L = 0: nothing moves, whatever the counts
    sc.profile(slot, MEDIUM, 0, HARD, limit=0)
    sc.wait_idle()
    sc.write(k.track_offset_addr(slot), 1, expect=0)
    for _ in range(6):
        sc.command(tags(), slot, image=crafted(sc, MEDIUM, 3, 0, reach))
    sc.wait_idle()
    sc.check_offset(slot, 1)
    track_registers(sc, slot)

    # L = 3 committed behind live L = 0 jobs: only the new bank's jobs count
    zero = [sc.command(tags(), slot, image=crafted(sc, MEDIUM, 3, 0, reach), send=False) for _ in range(4)]
    sc.wait_cmd(zero[-1])
    sc.profile(slot, MEDIUM, 0, HARD, limit=3)
    for _ in range(3):
        sc.command(tags(), slot, image=crafted(sc, MEDIUM, 3, 0, reach), send=False)
    sc.send()
    sc.wait_idle()
    sc.check_steps(slot, 9, 3, 4, 4)
    track_registers(sc, slot)
    sc.read(k.bank_addr(slot, 0, 1))
    sc.read(k.bank_addr(slot, 1, 1))


def track_no_feed(sc):
    """UNCORRECTABLE, ABORTED, STATE_ERROR, PROFILE_ERROR, FRAMING_ERROR, INVALID and encode
    completions on tracked slots with L = 1 change neither offset nor accumulator."""
    sc.knobs(**STALLS)
    tags = Tags(0xE0)
    slot = 6
    soft = 7
    reach = 4
    bound(sc, reach)
    sc.profile(slot, MEDIUM, 0, HARD | SOFT1, limit=1)
    sc.profile(soft, MEDIUM, 0, SOFT1, kmax=8, map1=RESET_MAP1, limit=1)
    sc.profile(0, SMALL, 0, HARD)
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_TRACK)
    sc.wait_idle()
    sc.write(k.track_offset_addr(slot), 2, expect=0)
    sc.write(k.track_offset_addr(soft), -2 & 0xFFFF_FFFF, expect=0)

    def unchanged():
        sc.wait_idle()
        sc.check_offset(slot, 2)
        sc.check_offset(soft, -2)
        for each in (slot, soft):
            sc.read(k.track_offset_addr(each))
            sc.read(k.track_accumulator_addr(each))
            sc.read(k.up_addr(each))
        sc.read(k.REG_IRQ_STATUS)
        sc.check_irq()

    # UNCORRECTABLE after both stages
    for _ in range(3):
        sc.command(tags(), slot, image=heavy(sc, MEDIUM, reach))
    unchanged()

    # Aborted while waiting for their passes and while pending behind four such jobs
    held = [sc.command(tags(), slot, image=crafted(sc, MEDIUM, 3, 0, reach), send=False) for _ in range(5)]
    sc.wait_cmd(held[-1])
    for job in held[::-1]:
        sc.abort(job.tag)
    sc.send()
    unchanged()

    # Encodes on the slot
    for _ in range(3):
        sc.encode(tags(), slot, MEDIUM, 0)
    unchanged()

    # INVALID commands
    sc.command(tags(), slot, reads=2, image=crafted(sc, MEDIUM, 3, 0, reach)[0])
    sc.command(tags(), slot, opcode=3, image=crafted(sc, MEDIUM, 3, 0, reach)[0], passes=False)
    unchanged()

    # FRAMING_ERROR from a short pass, followed by a good job of another slot that takes the tail
    job = sc.command(tags(), slot, image=crafted(sc, MEDIUM, 3, 0, reach), passes=False, send=False)
    sc.item(job, 0, tlast_at=3)
    sc.send()
    sc.decode(tags(), 0, SMALL, 0, [1])
    unchanged()

    # FRAMING_ERROR of a three-read job whose pass 0 is left out, read at the offset of its pass 1
    image = sc.same_at_every_offset(sc.decode_image(MEDIUM, 0, [2, 1, 1]), reach)
    job = sc.command(tags(), slot, reads=3, image=image, passes=False, send=False)
    sc.item(job, 1)
    sc.item(job, 2)
    sc.send()
    unchanged()

    # PROFILE_ERROR: the bound bank's parity flipped before the job dispatches
    bank = sc.admission[slot]
    sc.inject(slot, bank, 1)
    for _ in range(2):
        sc.command(tags(), slot, image=crafted(sc, MEDIUM, 3, 0, reach))
    unchanged()
    sc.profile(slot, MEDIUM, 0, HARD | SOFT1, limit=1)
    sc.wait_idle()

    # STATE_ERROR: a channel ring error found with no restart left
    sc.restart_limit(0, expect=0)
    image = word(sc, soft, MEDIUM, iterating(2), "two or more iterations")
    injection = sc.state_inject(parity.CHAN, 0, int(sc.rng.integers(0, codes.CODES[MEDIUM].n)), parity.NEXT_WRITE)
    job = sc.command(tags(), soft, image=sc.same_at_every_offset(image, reach))
    sc.state_hit(job, injection, context=0)
    sc.wait_idle()
    sc.delay(200)
    unchanged()
    sc.restart_limit(1, expect=0)

    # A job that feeds still moves them, so the slot is live
    sc.command(tags(), slot, image=crafted(sc, MEDIUM, 2, 0, reach))
    sc.wait_idle()
    sc.check_steps(slot, 1, 0, 3, 3)


def track_reset(sc):
    """Reset in mid-traffic with offsets away from zero, then an APB read, a command and a first
    beat in the first cycle after reset."""
    sc.knobs(**STALLS)
    reach = 4
    reads = (k.track_offset_addr(0), k.REG_TRACK_BOUND, k.track_accumulator_addr(1))
    for round_index, (cycles, first_read) in enumerate(zip((1, 3, 2), reads)):
        tags = Tags(0x10 + 0x30 * round_index)
        bound(sc, reach)
        sc.profile(0, MEDIUM, 0, HARD, limit=1)
        sc.profile(1, SMALL, 0, HARD, limit=2)
        sc.wait_idle()
        sc.write(k.track_offset_addr(0), 3, expect=0)
        sc.write(k.track_offset_addr(1), -2 & 0xFFFF_FFFF, expect=0)
        sc.check_offset(0, 3)
        for _ in range(6):
            sc.command(tags(), 0, image=crafted(sc, MEDIUM, 0, 1, reach))
            sc.command(tags(), 1, image=crafted(sc, SMALL, 2, 0, reach))
        sc.delay(int(sc.rng.integers(50, 400)))
        first = dict(tag=tags(), slot=0, reads=1, opcode=k.OP_DECODE, image=sc.decode_image(2, 0, [3]))
        sc.reset(cycles=cycles, first_read=first_read, first_beat=True, first_job_args=first)
        sc.wait_idle()
        sc.check_offset(value=0)
        sc.read(k.REG_TRACK_BOUND)
        for slot in range(k.NUM_SLOTS):
            sc.read(k.track_offset_addr(slot))
            sc.read(k.track_accumulator_addr(slot))
            sc.read(k.up_addr(slot))
        sc.read(k.REG_IRQ_STATUS)


def leveled(sc, code, levels, reach):
    """Images per offset of one codeword with a few cells a whole number of steps off the
    threshold. A cell storing 1 at level l > 0 reads 0 at every offset below l, and one storing 0
    at level l < 0 reads 1 at every offset above l, so each step towards the levels removes errors."""
    codeword = sc.codeword(code, 0)
    ones = sc.rng.permutation(np.flatnonzero(codeword == 1))
    zeros = sc.rng.permutation(np.flatnonzero(codeword == 0))
    cells = [(ones if level > 0 else zeros)[index] for index, level in enumerate(levels)]
    images = {}
    for offset in range(-reach, reach + 1):
        error = np.zeros_like(codeword)
        for cell, level in zip(cells, levels):
            error[cell] = offset < level if level > 0 else offset > level
        images[offset] = sc.image(codeword, [error])
    return images


# A short closed loop for the synthesized netlist: (63,45) jobs whose best threshold sits at +2
# and then at -2, under bound 2 with L = 2 and stalls on every port
def track_short(sc):
    sc.knobs(in_gap=10, out_stall=20, cpl_stall=20, cmd_gap=10)
    tags = Tags()
    slot = 1
    reach = 2
    limit = 2
    bound(sc, reach)
    sc.profile(slot, SMALL, 0, HARD, limit=limit)
    sc.write(k.REG_IRQ_ENABLE, k.IRQ_TRACK)
    sc.wait_idle()

    # The model's own loop must meet both demands at every lag
    phases = [((1, 2), 3, Demand(2, 2, 0, reach, reach)), ((-1, -2), 5, Demand(7, 2, 4, -reach, -reach))]
    streams = []
    for levels, jobs, _ in phases:
        streams.append([leveled(sc, SMALL, levels, reach) for _ in range(jobs)])
    predicted = [{offset: sc.predict(slot, image) for offset, image in images.items()}
                 for stream in streams for images in stream]
    require(all(result.status == k.OK for results in predicted for result in results.values()),
            f"{sc.name}: every job must decode OK at every offset")
    for lag in LAGS:
        history = loop_counts(predicted, limit, reach, lag, {len(streams[0])})
        for _, _, demand in phases:
            up, down, offset = history[demand.job]
            require(up >= demand.up and down >= demand.down and demand.low <= offset <= demand.high,
                    f"{sc.name}: the model's loop misses a demand at lag {lag}")

    for stream, (_, _, demand) in zip(streams, phases):
        for images in stream:
            sc.command(tags(), slot, image=images)
        sc.wait_idle()
        sc.check_steps(slot, demand.up, demand.down, demand.low, demand.high)
        sc.check_offset(slot)
        track_registers(sc, slot)
        sc.read(k.REG_IRQ_STATUS)
        sc.check_irq()
        sc.write(k.REG_IRQ_STATUS, k.IRQ_TRACK)


CASES = {
    "track_drift_hard": track_drift_hard,
    "track_drift_soft": track_drift_soft,
    "track_soft3_read1": track_soft3_read1,
    "track_offset_upset": track_offset_upset,
    "track_bounds": track_bounds,
    "track_seed_in_flight": track_seed_in_flight,
    "track_write_meets_step": track_write_meets_step,
    "track_rewrite_live": track_rewrite_live,
    "track_limit_commit": track_limit_commit,
    "track_no_feed": track_no_feed,
    "track_reset": track_reset,
    "track_short": track_short,
}

# Marks that the scoreboard's tracker must make: bit 10 a job admitted in the write's first access
# cycle, bit 11 a job whose completion handshake is in that cycle, bit 12 a job already stale
COVER = {"track_rewrite_live": 0x1C00}

# Cover points of the tracker's checker that a test must reach, handed to its run as +CHECKER_COVER
CHECKER_COVER = {
    "track_drift_hard": "c_step_up,c_step_down",
    "track_drift_soft": "c_step_up,c_step_down",
    "track_bounds": "c_step_up,c_step_down,c_clamp_high,c_clamp_low,c_bound_lowered_clamp",
    "track_seed_in_flight": "c_stale_dropped",
    "track_write_meets_step": "c_write_meets_update,c_stale_dropped",
    "track_rewrite_live": "c_stale_dropped,c_stale_two_writes,c_stale_write_at_completion,"
                          "c_stale_write_at_admission,c_stale_by_handshake_write",
    "track_limit_commit": "c_limit_zero",
    "track_short": "c_step_up,c_step_down",
}

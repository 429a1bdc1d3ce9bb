#!/usr/bin/env python3
"""Phase schedule and per-iteration expected values for the iterative core bench."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import bits, codes, encoder, minsum  # noqa: E402

KMAX = 5
CHANNEL_SCALE = 8.0
LANES = 16
WORST_EBN0_DB = 1.5
BEST_EBN0_DB = 4.5
FRAMES_PER_DRAW = 40

# Jobs of each context in queue order: (code, shortening, outcome, speculative line phase). The
# first plan keeps both contexts on one code at a time, the second mixes codes and ends with a lone job.
PLANS = {
    "same": [
        [(0, 0, "fail", False), (1, 0, "fail", False), (2, 0, "fail", False)],
        [(0, 19, "fail", False), (1, 97, "fail", False), (2, 401, "fail", False)],
    ],
    "mixed": [
        [(2, 0, "converge", True), (0, 44, "converge", False), (1, 190, "fail", False), (2, 812, "converge", True),
         (1, 0, "fail", False)],
        [(1, 33, "converge", False), (2, 137, "fail", False), (0, 0, "converge", True)],
    ],
}


class Job:
    def __init__(self, number, context, code_id, shortening, tau8, lambda8, speculative, chan, read0):
        self.number = number
        self.context = context
        self.code = codes.CODES[code_id]
        self.shortening = shortening
        self.tau8 = tau8
        self.lambda8 = lambda8
        self.chan_wire = chan
        self.read0_wire = read0
        self.slot_job = None
        self.trace = []
        bits_out, self.iterations, self.ok, final = minsum.decode_fixed_batch(
            code_id, shortening, chan[None, :], KMAX, tau8, lambda8, trace=self.trace)
        self.iterations = int(self.iterations[0])
        self.ok = bool(self.ok[0])
        self.final_llr = final[0]
        self.speculative = speculative and self.ok
        self.check_trace()

    def check_trace(self):
        # The trace must chain, or the expected values would be built on a misread model
        assert len(self.trace) == self.iterations
        for earlier, later in zip(self.trace, self.trace[1:]):
            assert np.array_equal(earlier["llr_out"][0], later["llr_in"][0])
        if self.trace:
            assert np.array_equal(self.trace[-1]["llr_out"][0], self.final_llr)

    @property
    def line_phases(self):
        return self.iterations + (1 if self.speculative else 0)

    def phase_record(self, phase):
        """Line phase inputs and outputs, and the bit phase result when the phase has one."""
        code = self.code
        if phase < self.iterations:
            entry = self.trace[phase]
            llr_in = entry["llr_in"][0]
            lines = {key: entry[key][0] for key in ("sign_product", "min1", "min2", "min_index", "line_value",
                                                     "bundle_total")}
            llr_out = entry["llr_out"][0]
        else:
            llr_in = self.final_llr
            lines = minsum.fixed_line_phase(code, llr_in, self.tau8)
            llr_out = None
        fixed = minsum.DEFAULT_FIXED
        line_index = np.arange(code.n)
        total = lines["bundle_total"][line_index % code.bundles]
        super_value = np.clip(total - lines["line_value"], -fixed.svn_max, fixed.svn_max)
        own_sign = (llr_in < 0).astype(int)
        table = np.stack([own_sign, lines["sign_product"].astype(int), lines["min1"], lines["min2"],
                          lines["min_index"], super_value], axis=1)
        count = None
        if llr_out is not None:
            read0 = bits.wire_to_degree(self.read0_wire, code.n, self.shortening, fill=0)
            count = int(((llr_out < 0).astype(int) != read0).sum())
        return llr_in, table, llr_out, count


def draw_word(rng, code_id, shortening, outcome, tau8, lambda8):
    """Noisy codewords until one decodes as the plan asks, with Kmax iterations or at least one."""
    code = codes.CODES[code_id]
    # Noise set by the unshortened rate, so a heavily shortened word sees the same channel
    rate = code.k / code.n
    for attempt in range(400):
        if outcome == "fail":
            ebn0 = WORST_EBN0_DB - 0.25 * attempt
        else:
            ebn0 = rng.uniform(2.5, BEST_EBN0_DB)
        info = rng.integers(0, 2, (FRAMES_PER_DRAW, code.k - shortening), dtype=np.uint8)
        words = encoder.encode_batch(code_id, shortening, info)
        sigma = np.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0 / 10.0)))
        received = 1.0 - 2.0 * words + sigma * rng.standard_normal(words.shape)
        chan = minsum.quantize_channel(received, CHANNEL_SCALE)
        _, iterations, ok, _ = minsum.decode_fixed_batch(code_id, shortening, chan, KMAX, tau8, lambda8)
        if outcome == "fail":
            chosen = np.flatnonzero(~ok)
        else:
            chosen = np.flatnonzero(ok & (iterations >= 2))
            if chosen.size == 0:
                chosen = np.flatnonzero(ok & (iterations >= 1))
        if chosen.size:
            index = int(chosen[0])
            # Read 0 disagrees with the LLR sign where the sample sat near zero
            read0 = (received[index] < 0).astype(np.uint8)
            return chan[index], read0
    raise RuntimeError(f"no {outcome} word for code {code_id} shortening {shortening}")


def schedule(jobs_by_context, rng):
    """Slot list and load list of a two-context scheduler: line and bit units on different contexts."""
    queues = [list(queue) for queue in jobs_by_context]
    current = [None, None]
    next_phase = [0, 0]
    next_unit = [None, None]
    loaded = [None, None]
    ready_at = {}
    ring_busy_until = [-1, -1]
    free_slots = [0, 1, 2, 3]
    slots = []
    loads = []
    last_line_context = 1
    slot = 0

    def issue_load(context, after_slot):
        job = queues[context].pop(0)
        job.slot_job = free_slots.pop(0)
        loaded[context] = job
        ready_at[job.number] = after_slot + 1
        loads.append((job, after_slot, int(rng.integers(0, 4))))

    issue_load(0, -1)
    while True:
        for context in (0, 1):
            if loaded[context] is None and queues[context] and ring_busy_until[context] < slot:
                if slot == 0 and context == 0:
                    continue
                issue_load(context, slot)

        wants_line = []
        for context in (0, 1):
            if current[context] is not None and next_unit[context] == "line":
                wants_line.append(context)
            elif current[context] is None and loaded[context] is not None and ready_at[loaded[context].number] <= slot:
                wants_line.append(context)
        wants_bit = [context for context in (0, 1) if current[context] is not None and next_unit[context] == "bit"]
        line_context = None
        if wants_line:
            line_context = wants_line[0] if len(wants_line) == 1 else 1 - last_line_context
        bit_context = None
        for context in wants_bit:
            if context != line_context:
                bit_context = context
        if line_context is None and bit_context is None:
            if all(job is None for job in current) and all(job is None for job in loaded) and not any(queues):
                break
            raise RuntimeError("scheduler stalled")

        record = {"gap": int(rng.choice([0, 0, 0, 1, 2, 5]))}
        if line_context is not None:
            last_line_context = line_context
            if current[line_context] is None:
                current[line_context] = loaded[line_context]
                loaded[line_context] = None
                next_phase[line_context] = 0
                ring_busy_until[line_context] = slot
                first = True
            else:
                first = False
            job = current[line_context]
            record["line"] = (job, next_phase[line_context], first)
            if next_phase[line_context] < job.iterations:
                next_unit[line_context] = "bit"
            else:
                # Speculative line phase after a zero syndrome: the job ends without its bit phase
                current[line_context] = None
                free_slots.append(job.slot_job)
        if bit_context is not None:
            job = current[bit_context]
            record["bit"] = (job, next_phase[bit_context])
            next_phase[bit_context] += 1
            if next_phase[bit_context] < job.iterations or job.speculative:
                next_unit[bit_context] = "line"
            else:
                current[bit_context] = None
                free_slots.append(job.slot_job)
        slots.append(record)
        slot += 1
    return slots, loads


def write_values(handle, key, values):
    handle.write(key + " " + " ".join(str(int(value)) for value in np.ravel(values)) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plan", choices=sorted(PLANS) + ["all"], default="all")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    jobs_by_context = [[], []]
    number = 0
    plans = list(PLANS) if args.plan == "all" else [args.plan]
    for context in (0, 1):
        for code_id, shortening, outcome, speculative in [job for name in plans for job in PLANS[name][context]]:
            tau8, lambda8 = (4, 4) if number % 3 == 0 else (int(rng.integers(3, 9)), int(rng.integers(3, 9)))
            chan, read0 = draw_word(rng, code_id, shortening, outcome, tau8, lambda8)
            job = Job(number, context, code_id, shortening, tau8, lambda8, speculative, chan, read0)
            jobs_by_context[context].append(job)
            number += 1
    slots, loads = schedule(jobs_by_context, rng)

    args.out.mkdir(parents=True, exist_ok=True)
    path = args.out / "core_vectors.txt"
    with path.open("w") as handle:
        for code in codes.CODES.values():
            write_values(handle, "code", [code.code_id, code.n, code.q] + list(code.base_line))
        for queue in jobs_by_context:
            for job in queue:
                code = job.code
                handle.write(f"job {job.number} {job.slot_job} {job.context} {code.code_id} {job.shortening} "
                             f"{job.tau8} {job.lambda8} {job.line_phases} {job.iterations}\n")
                write_values(handle, "chan", bits.wire_to_degree(job.chan_wire, code.n, job.shortening,
                                                                  fill=minsum.DEFAULT_FIXED.chan_max))
                write_values(handle, "read0", bits.wire_to_degree(job.read0_wire, code.n, job.shortening, fill=0))
                for phase in range(job.line_phases):
                    llr_in, table, llr_out, count = job.phase_record(phase)
                    write_values(handle, "llrin", llr_in)
                    write_values(handle, "lines", table)
                    if llr_out is not None:
                        write_values(handle, "llrout", llr_out)
                        handle.write(f"count {count}\n")
        for job, after_slot, delay in loads:
            handle.write(f"load {job.number} {after_slot} {delay}\n")
        for record in slots:
            line = record.get("line")
            bit = record.get("bit")
            fields = [1, line[0].number, line[1], int(line[2])] if line else [0, 0, 0, 0]
            fields += [1, bit[0].number, bit[1]] if bit else [0, 0, 0]
            write_values(handle, "slot", fields + [record["gap"]])
        handle.write("end 0\n")

    summary = ", ".join(f"job {job.number} ctx {job.context} ({job.code.n},{job.code.k}) s={job.shortening} "
                        f"it={job.iterations}{'+spec' if job.speculative else ''}"
                        for queue in jobs_by_context for job in queue)
    print(f"{len(slots)} slots, {len(loads)} loads: {summary}")


if __name__ == "__main__":
    main()

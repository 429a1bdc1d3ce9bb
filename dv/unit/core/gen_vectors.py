#!/usr/bin/env python3
"""Jobs in soft order with the model's per-iteration values for the iterative core bench."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from acfmodel import bits, codes, encoder, minsum, tracking  # noqa: E402

KMAX = 5
CHANNEL_SCALE = 8.0
LANES = 16
WORST_EBN0_DB = 1.5
BEST_EBN0_DB = 4.5
FRAMES_PER_DRAW = 40

# Jobs in soft order: (code, shortening, outcome, speculative line phase). The bench binds each job to
# the lowest free of three contexts at its first line phase, as the scheduler does. The first plan
# runs three jobs of each code together, so that both units have a ready context at every phase end
# and the phase lengths can be measured; the second mixes codes, shortenings and outcomes so that
# back-to-back phases differ in context, code, tau and lambda.
PLANS = {
    "same": [
        (0, 0, "fail", False), (0, 19, "fail", False), (0, 7, "fail", False),
        (1, 0, "fail", False), (1, 97, "fail", False), (1, 33, "fail", False),
        (2, 0, "fail", False), (2, 401, "fail", False), (2, 137, "fail", False),
    ],
    "mixed": [
        (2, 0, "converge", True), (1, 33, "converge", False), (0, 44, "converge", False),
        (2, 137, "fail", False), (1, 190, "fail", False), (0, 0, "converge", True),
        (2, 812, "converge", True), (0, 21, "fail", False), (1, 0, "fail", False),
        (2, 64, "converge", False),
    ],
}


class Job:
    def __init__(self, number, code_id, shortening, tau8, lambda8, speculative, chan, read0):
        self.number = number
        self.code = codes.CODES[code_id]
        self.shortening = shortening
        self.tau8 = tau8
        self.lambda8 = lambda8
        self.chan_wire = chan
        self.read0_wire = read0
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
        count = up = None
        if llr_out is not None:
            read0 = bits.wire_to_degree(self.read0_wire, code.n, self.shortening, fill=0)
            count = int(((llr_out < 0).astype(int) != read0).sum())
            corrected, up = tracking.llr_error_counts(code.n, self.shortening, llr_out, self.read0_wire)
            if corrected != count:
                raise RuntimeError(f"tracking model's count {corrected} differs from the bit phase's {count}")
        return llr_in, table, llr_out, count, up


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


def write_values(handle, key, values):
    handle.write(key + " " + " ".join(str(int(value)) for value in np.ravel(values)) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plan", choices=sorted(PLANS) + ["all"], default="all")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    jobs = []
    plans = ["same", "mixed"] if args.plan == "all" else [args.plan]
    for code_id, shortening, outcome, speculative in [job for name in plans for job in PLANS[name]]:
        number = len(jobs)
        tau8, lambda8 = (4, 4) if number % 3 == 0 else (int(rng.integers(3, 9)), int(rng.integers(3, 9)))
        chan, read0 = draw_word(rng, code_id, shortening, outcome, tau8, lambda8)
        # Read 0 steers no decision, only the counts. Some jobs get a read 0 of all zeros (every
        # difference an up error) or all ones (none), so that up and down counts differ widely.
        if number % 5 == 1:
            read0 = np.zeros_like(read0)
        elif number % 5 == 3:
            read0 = np.ones_like(read0)
        jobs.append(Job(number, code_id, shortening, tau8, lambda8, speculative, chan, read0))

    args.out.mkdir(parents=True, exist_ok=True)
    path = args.out / "core_vectors.txt"
    with path.open("w") as handle:
        for code in codes.CODES.values():
            write_values(handle, "code", [code.code_id, code.n, code.q] + list(code.base_line))
        for job in jobs:
            code = job.code
            handle.write(f"job {job.number} {code.code_id} {job.shortening} {job.tau8} {job.lambda8} "
                         f"{job.line_phases} {job.iterations}\n")
            write_values(handle, "chan", bits.wire_to_degree(job.chan_wire, code.n, job.shortening,
                                                              fill=minsum.DEFAULT_FIXED.chan_max))
            write_values(handle, "read0", bits.wire_to_degree(job.read0_wire, code.n, job.shortening, fill=0))
            for phase in range(job.line_phases):
                llr_in, table, llr_out, count, up = job.phase_record(phase)
                write_values(handle, "llrin", llr_in)
                write_values(handle, "lines", table)
                if llr_out is not None:
                    write_values(handle, "llrout", llr_out)
                    handle.write(f"count {count}\n")
                    handle.write(f"up {up}\n")
        handle.write("end 0\n")

    summary = ", ".join(f"job {job.number} ({job.code.n},{job.code.k}) s={job.shortening} "
                        f"tau={job.tau8} lambda={job.lambda8} it={job.iterations}{'+spec' if job.speculative else ''}"
                        for job in jobs)
    print(f"{len(jobs)} jobs: {summary}")


if __name__ == "__main__":
    main()

"""Completion record and output data of one job under one bound profile."""

from dataclasses import dataclass, field

import numpy as np
from acfmodel import bits, codes, encoder, minsum, mlgd, table, tracking

from . import constants as k


@dataclass
class Result:
    status: int
    stage: int = k.STAGE_NONE
    retry: int = 0
    iterations: int = 0
    corrected: int = 0
    words: list = field(default_factory=list)
    path: int = k.PATH_HARD
    restarts: int = 0
    state_errors: int = 0
    state_last: int = 0
    cover: int = 0
    up: int = 0

    @property
    def has_data(self):
        return self.status in k.DATA_STATUSES

    @property
    def soft(self):
        return self.stage in (k.STAGE_SOFT1, k.STAGE_SOFT3)


def applicable_stages(policy, reads):
    stages = []
    if policy & k.POLICY_HARD:
        stages.append(k.STAGE_HARD)
    if policy & k.POLICY_SOFT3 and reads == 3:
        stages.append(k.STAGE_SOFT3)
    elif policy & k.POLICY_SOFT1:
        stages.append(k.STAGE_SOFT1)
    return stages


def no_data(status, path=k.PATH_HARD):
    """Completions without data name no stage and report zero counts."""
    return Result(status=status, stage=k.STAGE_NONE, path=path)


def channel_llrs(stage, profile, reads, length):
    """Channel LLRs of the wire positions; the decoders give shortened positions +15."""
    if stage == k.STAGE_SOFT3:
        return minsum.map_three(reads[0][:length], reads[1][:length], reads[2][:length], profile.map3)
    return minsum.map_one(reads[0][:length], profile.map1)


def soft_stage(stage, profile, reads):
    """Run one soft stage in the profile's algorithm; returns (decoded wire bits, iterations, ok).
    Table mode ignores tau."""
    code = codes.CODES[profile.code]
    length = code.n - profile.shortening
    chan = channel_llrs(stage, profile, reads, length)
    if profile.algorithm == k.ALGORITHM_TABLE:
        decoded, iterations, ok = table.decode_table(profile.code, profile.shortening, chan, profile.kmax, profile.lam)
    else:
        decoded, iterations, ok = minsum.decode_fixed(
            profile.code, profile.shortening, chan, profile.kmax, profile.tau, profile.lam
        )
    return np.asarray(decoded, dtype=np.uint8), iterations, ok


def job_stages(job, profile):
    """Stages the job tries, and the path it completes in once a soft stage has started."""
    stages = applicable_stages(profile.policy, job.reads) if job.op == k.OP_DECODE else []
    if stages and stages[0] != k.STAGE_HARD:
        return stages, k.PATH_SOFT
    if any(stage != k.STAGE_HARD for stage in stages):
        return stages, k.PATH_SOFT_AFTER_HARD
    return stages, k.PATH_HARD


def hard_stage(profile, read0):
    """Run the majority-logic decoder on read 0; returns (decoded wire bits, ok)."""
    decoded, _ = mlgd.decode(profile.code, profile.shortening, read0)
    decoded = np.asarray(decoded, dtype=np.uint8)
    return decoded, encoder.syndrome_is_zero(profile.code, profile.shortening, decoded)


def completion_path(job, profile, framing_error, image):
    """The path of job_result's result, found without running a soft stage."""
    stages, soft_path = job_stages(job, profile)
    if framing_error:
        return k.PATH_EITHER if soft_path == k.PATH_SOFT_AFTER_HARD else soft_path
    if not profile.parity_ok or soft_path == k.PATH_HARD:
        return k.PATH_HARD
    if soft_path == k.PATH_SOFT:
        return k.PATH_SOFT
    length = codes.CODES[profile.code].n - profile.shortening
    _, ok = hard_stage(profile, image.reads[0][:length])
    return k.PATH_HARD if ok else k.PATH_SOFT_AFTER_HARD


def job_result(job, profile, framing_error, image, late_flip=False):
    """Follow the statuses, escalation policy and data rules for one job.

    late_flip says that the bound bank's parity was flipped after dispatch and before the last
    beat of the job's last pass, so a soft stage start sees it.
    """
    stages, soft_path = job_stages(job, profile)
    if framing_error:
        # A HARD stage may or may not have run on a broken pass 0, so such a job may end in
        # either path
        return no_data(k.FRAMING_ERROR, k.PATH_EITHER if soft_path == k.PATH_SOFT_AFTER_HARD else soft_path)
    if not profile.parity_ok:
        return no_data(k.PROFILE_ERROR)
    code = codes.CODES[profile.code]
    shortening = profile.shortening
    if job.op == k.OP_ENCODE:
        info = image.reads[0][: code.k - shortening]
        codeword = encoder.encode(profile.code, shortening, info)
        return Result(status=k.OK, words=bits.pack(codeword))

    if not stages:
        return no_data(k.INVALID)
    length = code.n - shortening
    reads = [read[:length] for read in image.reads]
    read0 = reads[0]
    info_bits = code.k - shortening
    retry = int(bool(profile.policy & k.POLICY_SOFT3) and job.reads == 1)
    last_stage = k.STAGE_NONE
    iterations = 0
    path = k.PATH_HARD
    for stage in stages:
        if stage == k.STAGE_HARD:
            decoded, ok = hard_stage(profile, read0)
        else:
            path = soft_path
            if late_flip:
                return no_data(k.PROFILE_ERROR, path)
            decoded, iterations, ok = soft_stage(stage, profile, reads)
        last_stage = stage
        if ok:
            check_codeword(profile.code, shortening, decoded)
            corrected, up = tracking.error_counts(decoded, read0)
            return Result(
                status=k.OK,
                stage=stage,
                iterations=iterations,
                corrected=corrected,
                words=bits.pack(decoded[:info_bits]),
                path=path,
                up=up,
            )
    return Result(
        status=k.UNCORRECTABLE,
        stage=last_stage,
        retry=retry,
        iterations=iterations,
        words=bits.pack(read0[:info_bits]),
        path=path,
    )


def tracking_counts(job, result):
    """(corrected, up) that a completion feeds the read-threshold tracker, or None when it feeds
    nothing. Only OK decodes count."""
    if job.op != k.OP_DECODE or result.status != k.OK:
        return None
    return result.corrected, result.up


def check_codeword(code_id, shortening, word):
    """Re-encode the information part and compare, as a second opinion on the syndrome."""
    code = codes.CODES[code_id]
    info = word[: code.k - shortening]
    again = encoder.encode(code_id, shortening, info)
    if not np.array_equal(np.asarray(again, dtype=np.uint8), word):
        raise AssertionError("decoder result has a zero syndrome but is not a codeword")

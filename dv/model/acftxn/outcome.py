"""Completion record and output data of one job under one bound profile."""

from dataclasses import dataclass, field

import numpy as np
from acfmodel import bits, codes, encoder, mlgd

from . import constants as k


@dataclass
class Result:
    status: int
    stage: int = k.STAGE_NONE
    retry: int = 0
    iterations: int = 0
    corrected: int = 0
    words: list = field(default_factory=list)
    path: str = "hard"

    @property
    def has_data(self):
        return self.status in k.DATA_STATUSES


def applicable_stages(policy, reads):
    stages = []
    if policy & k.POLICY_HARD:
        stages.append(k.STAGE_HARD)
    if policy & k.POLICY_SOFT3 and reads == 3:
        stages.append(k.STAGE_SOFT3)
    elif policy & k.POLICY_SOFT1:
        stages.append(k.STAGE_SOFT1)
    return stages


def no_data(status):
    """Completions without data name no stage and report zero counts."""
    return Result(status=status, stage=k.STAGE_NONE)


def job_result(job, profile, framing_error, image):
    """Follow the statuses, escalation policy and data rules for one job.

    The iterative path is not built yet, so a job whose next stage is soft ends in the hard path
    as UNCORRECTABLE with read 0, naming the last stage that actually ran.
    """
    if framing_error:
        return no_data(k.FRAMING_ERROR)
    if not profile.parity_ok:
        return no_data(k.PROFILE_ERROR)
    code = codes.CODES[profile.code]
    shortening = profile.shortening
    if job.op == k.OP_ENCODE:
        info = image.reads[0][: code.k - shortening]
        codeword = encoder.encode(profile.code, shortening, info)
        return Result(status=k.OK, words=bits.pack(codeword))

    stages = applicable_stages(profile.policy, job.reads)
    if not stages:
        return no_data(k.INVALID)
    read0 = image.reads[0][: code.n - shortening]
    info_bits = code.k - shortening
    retry = int(bool(profile.policy & k.POLICY_SOFT3) and job.reads == 1)
    last_stage = k.STAGE_NONE
    for stage in stages:
        if stage != k.STAGE_HARD:
            break
        decoded, _ = mlgd.decode(profile.code, shortening, read0)
        decoded = np.asarray(decoded, dtype=np.uint8)
        last_stage = k.STAGE_HARD
        if encoder.syndrome_is_zero(profile.code, shortening, decoded):
            check_codeword(profile.code, shortening, decoded)
            corrected = int(np.count_nonzero(decoded != read0))
            return Result(
                status=k.OK,
                stage=k.STAGE_HARD,
                corrected=corrected,
                words=bits.pack(decoded[:info_bits]),
            )
    return Result(
        status=k.UNCORRECTABLE,
        stage=last_stage,
        retry=retry,
        words=bits.pack(read0[:info_bits]),
    )


def check_codeword(code_id, shortening, word):
    """Re-encode the information part and compare, as a second opinion on the syndrome."""
    code = codes.CODES[code_id]
    info = word[: code.k - shortening]
    again = encoder.encode(code_id, shortening, info)
    if not np.array_equal(np.asarray(again, dtype=np.uint8), word):
        raise AssertionError("decoder result has a zero syndrome but is not a codeword")

import numpy as np
import pytest

from acfmodel import bits, codes, encoder, minsum
from acftxn import constants as k
from acftxn.outcome import applicable_stages, job_result
from acftxn.profile import RESET, Profile, cfg_word, map1_word, map3_words
from acftxn.scenario import Image, Job


def profile(code, shortening, policy, kmax=5, tau=4, lam=4, map1=(6, -6), map3=(12, 4, 4, -4, 4, -4, -4, -12)):
    return Profile((cfg_word(code, shortening, kmax, tau, lam, policy), map1_word(map1), *map3_words(map3)))


def job(reads):
    return Job(0, 0, 0, 0, reads, k.OP_DECODE, None)


def image(code, shortening, errors, rng):
    c = codes.CODES[code]
    info = rng.integers(0, 2, c.k - shortening, dtype=np.uint8)
    word = np.asarray(encoder.encode(code, shortening, info), dtype=np.uint8)
    return Image(0, word, [np.asarray(e, dtype=np.uint8) for e in errors])


def weight(length, count, rng):
    error = np.zeros(length, dtype=np.uint8)
    error[rng.choice(length, count, replace=False)] = 1
    return error


def test_reset_profile_fields():
    assert RESET.map1 == [6, -6]
    assert RESET.map3 == [12, 4, 4, -4, 4, -4, -4, -12]
    assert (RESET.kmax, RESET.tau, RESET.lam) == (5, 4, 4)
    assert map1_word(RESET.map1) == k.RESET_PROFILE[1]
    assert map3_words(RESET.map3) == k.RESET_PROFILE[2:]


@pytest.mark.parametrize(
    "policy, reads, stages",
    [
        (k.POLICY_HARD | k.POLICY_SOFT1 | k.POLICY_SOFT3, 3, [k.STAGE_HARD, k.STAGE_SOFT3]),
        (k.POLICY_HARD | k.POLICY_SOFT1 | k.POLICY_SOFT3, 1, [k.STAGE_HARD, k.STAGE_SOFT1]),
        (k.POLICY_SOFT3, 1, []),
        (k.POLICY_HARD | k.POLICY_SOFT3, 1, [k.STAGE_HARD]),
        (k.POLICY_SOFT1, 3, [k.STAGE_SOFT1]),
    ],
)
def test_stages(policy, reads, stages):
    assert applicable_stages(policy, reads) == stages


def test_soft_stage_after_failed_hard():
    rng = np.random.default_rng(3)
    code, shortening = 1, 20
    length = codes.CODES[code].n - shortening
    for _ in range(40):
        img = image(code, shortening, [weight(length, 12, rng)] + [np.zeros(length)] * 2, rng)
        result = job_result(job(1), profile(code, shortening, k.POLICY_HARD | k.POLICY_SOFT1), False, img)
        if result.stage == k.STAGE_SOFT1:
            break
    else:
        pytest.fail("no word reached the soft stage")
    read0 = img.reads[0][:length]
    decoded, iterations, ok = minsum.decode_fixed(code, shortening, minsum.map_one(read0, [6, -6]), 5, 4, 4)
    assert result.path == k.PATH_SOFT_AFTER_HARD
    assert result.iterations == iterations
    if ok:
        assert result.status == k.OK
        assert result.corrected == int(np.count_nonzero(decoded != read0))
        assert result.words == bits.pack(decoded[: codes.CODES[code].k - shortening])
    else:
        assert result.status == k.UNCORRECTABLE and result.iterations == 5
        assert result.words == bits.pack(read0[: codes.CODES[code].k - shortening])


def test_three_reads_fix_read0_at_iteration_zero():
    rng = np.random.default_rng(5)
    code = 0
    length = codes.CODES[code].n
    error = weight(length, 1, rng)
    img = image(code, 0, [error, np.zeros(length), np.zeros(length)], rng)
    # The majority of three reads overrules read 0, so the initial decisions are the codeword
    result = job_result(job(3), profile(code, 0, k.POLICY_SOFT3), False, img)
    assert (result.status, result.stage, result.iterations, result.corrected) == (k.OK, k.STAGE_SOFT3, 0, 1)
    assert result.path == k.PATH_SOFT


def test_failed_soft_stage_asks_for_retry():
    rng = np.random.default_rng(8)
    code = 1
    length = codes.CODES[code].n
    img = image(code, 0, [weight(length, 60, rng)] + [np.zeros(length)] * 2, rng)
    result = job_result(job(1), profile(code, 0, k.POLICY_SOFT1 | k.POLICY_SOFT3, kmax=3), False, img)
    assert (result.status, result.stage, result.iterations, result.retry) == (k.UNCORRECTABLE, k.STAGE_SOFT1, 3, 1)
    result = job_result(job(1), profile(code, 0, k.POLICY_SOFT1, kmax=3), False, img)
    assert result.retry == 0


def test_late_flip():
    rng = np.random.default_rng(9)
    code = 1
    length = codes.CODES[code].n
    light = image(code, 0, [weight(length, 2, rng)] + [np.zeros(length)] * 2, rng)
    heavy = image(code, 0, [weight(length, 60, rng)] + [np.zeros(length)] * 2, rng)
    both = profile(code, 0, k.POLICY_HARD | k.POLICY_SOFT1)
    result = job_result(job(1), both, False, light, late_flip=True)
    assert (result.status, result.stage, result.path) == (k.OK, k.STAGE_HARD, k.PATH_HARD)
    result = job_result(job(1), both, False, heavy, late_flip=True)
    assert (result.status, result.stage, result.path) == (k.PROFILE_ERROR, k.STAGE_NONE, k.PATH_SOFT_AFTER_HARD)
    result = job_result(job(1), profile(code, 0, k.POLICY_SOFT1), False, light, late_flip=True)
    assert (result.status, result.path) == (k.PROFILE_ERROR, k.PATH_SOFT)
    result = job_result(job(1), profile(code, 0, k.POLICY_HARD), False, heavy, late_flip=True)
    assert (result.status, result.path) == (k.UNCORRECTABLE, k.PATH_HARD)

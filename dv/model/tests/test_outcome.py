import numpy as np
import pytest

from acfmodel import bits, codes, encoder, minsum, tracking
from acftxn import constants as k
from acftxn import parity
from acftxn.outcome import applicable_stages, job_result, no_data, tracking_counts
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


# Up counts


def directed_errors(word, up, down, rng, exclude=()):
    """An error pattern with `up` flips of ones (read 0 gives 0) and `down` flips of zeros."""
    error = np.zeros(word.size, dtype=np.uint8)
    ones = np.setdiff1d(np.flatnonzero(word == 1), exclude)
    zeros = np.setdiff1d(np.flatnonzero(word == 0), exclude)
    error[rng.choice(ones, up, replace=False)] = 1
    error[rng.choice(zeros, down, replace=False)] = 1
    return error


def test_error_count_convention():
    decoded = np.array([1, 1, 0, 0, 1, 0, 0], dtype=np.uint8)
    read0 = np.array([0, 1, 1, 0, 1, 1, 1], dtype=np.uint8)
    assert tracking.error_counts(decoded, read0) == (4, 1)
    corrected, up = tracking.error_counts(np.stack([decoded, read0]), np.stack([read0, read0]))
    assert list(corrected) == [4, 0] and list(up) == [1, 0]


@pytest.mark.parametrize("code, shortening, up, down", [(0, 0, 2, 1), (1, 37, 1, 6), (2, 700, 5, 10), (2, 0, 15, 0)])
def test_up_count_of_a_hard_decode(code, shortening, up, down):
    rng = np.random.default_rng(20 + code)
    img = image(code, shortening, [np.zeros(codes.CODES[code].n - shortening, dtype=np.uint8)], rng)
    img.errors[0] = directed_errors(img.codeword, up, down, rng)
    result = job_result(job(1), profile(code, shortening, k.POLICY_HARD | k.POLICY_SOFT1), False, img)
    assert (result.status, result.stage) == (k.OK, k.STAGE_HARD)
    assert (result.corrected, result.up) == (up + down, up)
    read0 = img.reads[0]
    assert result.up == int(np.count_nonzero((img.codeword == 1) & (read0 == 0)))
    assert result.corrected - result.up == int(np.count_nonzero((img.codeword == 0) & (read0 == 1)))


def test_up_count_of_a_soft_job_ending_at_load():
    rng = np.random.default_rng(31)
    code = 1
    length = codes.CODES[code].n
    img = image(code, 0, [np.zeros(length, dtype=np.uint8)] * 3, rng)
    img.errors[0] = directed_errors(img.codeword, 9, 4, rng)
    result = job_result(job(3), profile(code, 0, k.POLICY_SOFT3), False, img)
    assert (result.status, result.stage, result.iterations) == (k.OK, k.STAGE_SOFT3, 0)
    assert (result.corrected, result.up) == (13, 9)


def test_up_count_after_iterations():
    rng = np.random.default_rng(32)
    code, shortening = 1, 20
    length = codes.CODES[code].n - shortening
    for _ in range(40):
        img = image(code, shortening, [np.zeros(length, dtype=np.uint8)], rng)
        up = int(rng.integers(2, 8))
        img.errors[0] = directed_errors(img.codeword, up, 9 - up, rng)
        result = job_result(job(1), profile(code, shortening, k.POLICY_HARD | k.POLICY_SOFT1), False, img)
        sent = bits.pack(img.codeword[: codes.CODES[code].k - shortening])
        if result.stage == k.STAGE_SOFT1 and result.status == k.OK and result.words == sent:
            break
    else:
        pytest.fail("no word was corrected by the soft stage")
    assert result.iterations >= 1
    assert (result.corrected, result.up) == (9, up)


# A three-read map whose sign follows read 1 alone, so it puts the sign boundary at read 1
READ1_MAP = (8, 8, -8, -8, 8, 8, -8, -8)


def test_up_count_against_read0_when_the_map_follows_read1():
    rng = np.random.default_rng(33)
    code = 1
    length = codes.CODES[code].n
    img = image(code, 0, [np.zeros(length, dtype=np.uint8)] * 3, rng)
    img.errors[1] = directed_errors(img.codeword, 2, 1, rng)
    img.errors[0] = directed_errors(img.codeword, 11, 3, rng, exclude=np.flatnonzero(img.errors[1]))
    result = job_result(job(3), profile(code, 0, k.POLICY_SOFT3, map3=READ1_MAP), False, img)
    assert (result.status, result.stage) == (k.OK, k.STAGE_SOFT3)
    assert result.iterations >= 1
    assert result.words == bits.pack(img.codeword[: codes.CODES[code].k])
    assert (result.corrected, result.up) == (14, 11)

    # Counting against the channel LLR's sign would give read 1's errors instead
    reads = img.reads
    chan = minsum.map_three(reads[0], reads[1], reads[2], READ1_MAP)
    assert tracking.error_counts(img.codeword, (chan < 0).astype(np.uint8)) == (3, 2)

    # The loader's count and every bit phase's count, each against read 0
    trace = []
    decoded, iterations, ok = minsum.decode_fixed(code, 0, chan, 5, 4, 4, trace=trace)
    assert ok and iterations == result.iterations == len(trace)
    chan_by_degree = bits.wire_to_degree(chan, length, 0)
    at_load = tracking.llr_error_counts(length, 0, chan_by_degree, reads[0])
    assert at_load == tracking.error_counts((chan < 0).astype(np.uint8), reads[0])
    phases = [tracking.llr_error_counts(length, 0, entry["llr_out"][0], reads[0]) for entry in trace]
    assert phases[-1] == (result.corrected, result.up)


def test_shortened_positions_are_not_counted():
    code = codes.CODES[2]
    shortening = 500
    llr = np.full(code.n, 5, dtype=np.int64)
    llr[code.n - shortening :] = -5
    llr[[0, 3]] = -5
    read0 = np.zeros(code.n - shortening, dtype=np.uint8)
    read0[[-1, -2, -3]] = 1
    # Degree 0 agrees, degree 3 is an up error and degrees 1 and 2 are down errors
    assert tracking.llr_error_counts(code.n, shortening, llr, read0) == (3, 1)


def test_only_ok_decodes_feed_the_tracker():
    rng = np.random.default_rng(34)
    code = 1
    length = codes.CODES[code].n
    light = image(code, 0, [np.zeros(length, dtype=np.uint8)], rng)
    light.errors[0] = directed_errors(light.codeword, 4, 0, rng)
    heavy = image(code, 0, [weight(length, 90, rng)], rng)
    hard = profile(code, 0, k.POLICY_HARD)
    decode = job(1)
    encode = Job(1, 0, 0, 0, 1, k.OP_ENCODE, None)
    light_result = job_result(decode, hard, False, light)
    assert tracking_counts(decode, light_result) == (4, 4)

    state_error = parity.run_attempts(light_result, 0, 0, [(parity.MSG, 1, parity.Read(parity.BIT))])
    ignored = [
        (decode, job_result(decode, hard, False, heavy)),
        (encode, job_result(encode, hard, False, light)),
        (decode, job_result(decode, hard, True, light)),
        (decode, job_result(decode, profile(code, 0, 0), False, light)),
        (decode, no_data(k.ABORTED)),
        (decode, no_data(k.PROFILE_ERROR)),
        (decode, state_error),
    ]
    statuses = {result.status for _, result in ignored}
    assert statuses == {k.UNCORRECTABLE, k.OK, k.FRAMING_ERROR, k.INVALID, k.ABORTED, k.PROFILE_ERROR, k.STATE_ERROR}
    assert state_error.up == 0 and state_error.corrected == 0

    tracker = tracking.Tracker()
    for source, result in ignored:
        assert tracking_counts(source, result) is None
    tracker.complete(tracker.admit(0), 3, *tracking_counts(decode, light_result))
    assert tracker.offsets[0] == 1

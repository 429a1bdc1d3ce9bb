import dataclasses

import numpy as np
import pytest

from acfmodel import codes, encoder, minsum, table
from acftxn import constants as k
from acftxn import parity
from acftxn.outcome import job_result
from acftxn.profile import CFG_FIELDS_MASK, RESET, Profile, cfg_word, map1_word, map3_words, word_is_legal
from acftxn.scenario import Image, Job, Scenario

SOFT1 = k.POLICY_SOFT1
MAP1 = (6, -6)

# Error counts at which the two algorithms often end differently under MAP1
FLIPS = {1: 10, 2: 20}


def profile(code, algorithm, tau=4, lam=4, kmax=5, policy=SOFT1):
    words = (cfg_word(code, 0, kmax, tau, lam, policy, algorithm), map1_word(MAP1), *map3_words(RESET.map3))
    return Profile(words)


def noisy_image(code, rng, flips):
    c = codes.CODES[code]
    word = np.asarray(encoder.encode(code, 0, rng.integers(0, 2, c.k, dtype=np.uint8)), dtype=np.uint8)
    error = np.zeros(c.n, dtype=np.uint8)
    error[rng.choice(c.n, flips, replace=False)] = 1
    return Image(0, word, [error, np.zeros(c.n, np.uint8), np.zeros(c.n, np.uint8)])


def outcome(result):
    return (result.status, result.iterations, result.corrected, result.up, tuple(result.words))


def differing_image(code, rng, flips):
    """A one-read image that the two algorithms decode differently under the test profiles."""
    for _ in range(200):
        image = noisy_image(code, rng, flips)
        job = Job(0, 0, 0, 0, 1, k.OP_DECODE, image)
        minsum_result = job_result(job, profile(code, k.ALGORITHM_MINSUM), False, image)
        table_result = job_result(job, profile(code, k.ALGORITHM_TABLE), False, image)
        if outcome(minsum_result) != outcome(table_result):
            return image
    pytest.fail("no image tells the algorithms apart")


# CFG word


def test_algorithm_field():
    assert CFG_FIELDS_MASK == 0xFFFF_3FF3
    assert RESET.algorithm == k.ALGORITHM_MINSUM
    word = cfg_word(1, 0, algorithm=k.ALGORITHM_TABLE)
    assert word >> 31 == 1 and Profile((word,) + RESET.words[1:]).algorithm == k.ALGORITHM_TABLE
    assert word_is_legal(0, word) and word_is_legal(0, cfg_word(1, 0) | 1 << 31)
    with pytest.raises(ValueError):
        cfg_word(1, 0, algorithm=2)


def test_tau_range_is_checked_in_table_mode():
    for tau in (0, 9, 15):
        assert not word_is_legal(0, cfg_word(1, 0, tau=tau, algorithm=k.ALGORITHM_TABLE))
    assert not word_is_legal(0, cfg_word(1, 0, lam=0, algorithm=k.ALGORITHM_TABLE))


def test_staging_write_with_bit_31():
    sc = Scenario("t", 1)
    assert sc.write(k.staging_addr(3, 0), cfg_word(2, 5, algorithm=k.ALGORITHM_TABLE)) == 0
    assert sc.staging[3].algorithm == k.ALGORITHM_TABLE
    assert sc.write(k.staging_addr(3, 0), 0x0000_0000, strb=0x8) == 1
    assert sc.write(k.staging_addr(3, 0), 0x0400_0000, strb=0x8) == 0
    assert sc.staging[3].algorithm == k.ALGORITHM_MINSUM and sc.staging[3].lam == 4


# Soft stages


@pytest.mark.parametrize("code", [1, 2])
def test_table_profile_decodes_with_the_table_decoder(code):
    rng = np.random.default_rng(70 + code)
    image = differing_image(code, rng, FLIPS[code])
    job = Job(0, 0, 0, 0, 1, k.OP_DECODE, image)
    for lam in (3, 6):
        result = job_result(job, profile(code, k.ALGORITHM_TABLE, lam=lam), False, image)
        chan = minsum.map_one(image.reads[0], MAP1)
        decoded, iterations, ok = table.decode_table(code, 0, chan, 5, lam)
        assert result.stage == k.STAGE_SOFT1 and result.iterations == iterations
        assert (result.status == k.OK) == ok
        if ok:
            assert result.corrected == int(np.count_nonzero(decoded != image.reads[0]))


def test_table_mode_ignores_tau():
    rng = np.random.default_rng(80)
    minsum_moved = 0
    for flips in (6, 8, 10) * 4:
        image = noisy_image(1, rng, flips)
        job = Job(0, 0, 0, 0, 1, k.OP_DECODE, image)
        table_results = {outcome(job_result(job, profile(1, k.ALGORITHM_TABLE, tau=tau), False, image))
                         for tau in (1, 4, 8)}
        assert len(table_results) == 1
        minsum_results = {outcome(job_result(job, profile(1, k.ALGORITHM_MINSUM, tau=tau), False, image))
                          for tau in (1, 8)}
        minsum_moved += len(minsum_results) > 1
    assert minsum_moved


# Bank switches


def test_jobs_keep_the_algorithm_of_their_bank():
    """A job admitted under a min-sum bank decodes in min-sum after a commit to table mode, and the
    job admitted after the commit decodes in table mode, on the same image."""
    rng = np.random.default_rng(90)
    image = differing_image(1, rng, FLIPS[1])
    sc = Scenario("t", 1)
    sc.write(k.staging_addr(0, 0), cfg_word(1, 0, policy=SOFT1))
    sc.commit(0)
    sc.wait_idle()
    first = sc.command(1, 0, image=sc.image(image.codeword, [image.errors[0]]), send=False)
    sc.wait_cmd(first)
    sc.write(k.staging_addr(0, 0), cfg_word(1, 0, policy=SOFT1, algorithm=k.ALGORITHM_TABLE))
    sc.commit(0)
    second = sc.command(2, 0, image=sc.image(image.codeword, [image.errors[0]]), send=False)
    sc.wait_cmd(second)
    sc.send()
    sc.wait_idle()
    sc.finish()

    expected = {}
    for algorithm in (k.ALGORITHM_MINSUM, k.ALGORITHM_TABLE):
        job = Job(0, 0, 0, 0, 1, k.OP_DECODE, image)
        expected[algorithm] = outcome(job_result(job, profile(1, algorithm), False, image))
    for job, algorithm in ((first, k.ALGORITHM_MINSUM), (second, k.ALGORITHM_TABLE)):
        assert [sc.gens[gen].algorithm for gen in job.candidates] == [algorithm]
        assert [outcome(result) for result in job.results.values()] == [expected[algorithm]]


def test_restart_keeps_the_result_of_the_bank():
    rng = np.random.default_rng(91)
    image = differing_image(1, rng, FLIPS[1])
    job = Job(0, 0, 0, 0, 1, k.OP_DECODE, image)
    result = job_result(job, profile(1, k.ALGORITHM_TABLE), False, image)
    again = parity.run_attempts(result, 5, 1, [(parity.MSG, 0, parity.Read(parity.BIT))])
    assert again.restarts == 1 and outcome(again) == outcome(result)
    assert dataclasses.replace(again, restarts=0, state_errors=0, state_last=0) == result

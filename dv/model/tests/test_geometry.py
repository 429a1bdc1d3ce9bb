import dataclasses

import numpy as np
import pytest

from acfmodel import checks, codes

CODE_IDS = sorted(codes.CODES)


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_parameters(code_id):
    code = codes.CODES[code_id]
    assert code.n == code.q**2 - 1
    assert (code.j1, code.j2) == (code.q - 2, code.q)
    assert len(code.base_line) == code.q
    assert code.base_line[0] == 0 and code.base_line == sorted(code.base_line)
    assert len(code.gen_poly) - 1 == code.n - code.k
    assert codes.code_by_n(code.n) is code


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_lines_are_shifts_of_base_line(code_id):
    assert checks.check_lines(codes.CODES[code_id]) == []


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_generator_polynomial(code_id):
    assert checks.check_generator(codes.CODES[code_id]) == []


@pytest.mark.parametrize("code_id", CODE_IDS)
def test_frame_matrix_rank(code_id):
    problems, rank = checks.check_frame_matrix(codes.CODES[code_id])
    assert problems == []
    assert rank == codes.CODES[code_id].n - codes.CODES[code_id].k


def test_generator_63_is_bch():
    import galois

    code = codes.CODES[0]
    bch = galois.BCH(63, 45, extension_field=code.gf)
    assert [int(c) for c in bch.generator_poly.coeffs[::-1]] == code.gen_poly


def test_line_check_catches_a_wrong_base_line():
    code = codes.CODES[0]
    wrong = list(code.base_line)
    wrong[-1] = (wrong[-1] + 1) % code.n
    offsets = np.array(wrong)
    broken = dataclasses.replace(
        code,
        base_line=wrong,
        line_points=(np.arange(code.n)[:, None] + offsets[None, :]) % code.n,
    )
    assert checks.check_lines(broken) != []


def test_generator_check_catches_a_wrong_polynomial():
    code = codes.CODES[0]
    wrong = list(code.gen_poly)
    wrong[3] ^= 1
    broken = dataclasses.replace(code, gen_poly=wrong, remainder_table=codes.remainder_table_for(wrong, code.n))
    assert checks.check_generator(broken) != []
    assert checks.check_frame_matrix(broken)[0] != []

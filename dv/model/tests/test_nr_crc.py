import random

import numpy as np
import pytest
from py3gpp import nrCRCDecode, nrCRCEncode

from fslmodel import crc as crcmod

PY3GPP_NAME = {6: "6", 11: "11", 24: "24C"}


def py3gpp_parity(bits, length, mask=0):
    out = nrCRCEncode(np.array(bits, dtype=int), PY3GPP_NAME[length], mask)[:, 0].tolist()
    return out[len(bits):]


@pytest.mark.parametrize("length", [6, 11, 24])
def test_attach_matches_py3gpp(length):
    rng = random.Random(length)
    for A in (1, 5, 12, 19, 20, 32, 64, 140, 189):
        for _ in range(5):
            a = [rng.randint(0, 1) for _ in range(A)]
            assert crcmod.attach(a, length)[A:] == py3gpp_parity(a, length)


def test_dci_ones_and_rnti_match_py3gpp():
    rng = random.Random(3)
    for A in (12, 13, 39, 40, 64, 100, 140):
        for rnti in (0, 1, 0x8000, 0xFFFF, rng.randrange(1 << 16)):
            a = [rng.randint(0, 1) for _ in range(A)]
            expected = py3gpp_parity([1] * 24 + a, 24, rnti)
            assert crcmod.attach_dci(a, rnti)[A:] == expected


def test_rnti_mask_position():
    mask = crcmod.rnti_mask(0x8001)
    assert mask == (1 << 8) | (1 << 23)
    assert crcmod.mask_to_rnti(mask) == 0x8001
    with pytest.raises(ValueError):
        crcmod.rnti_mask(0x10000)


@pytest.mark.parametrize("length", [6, 11, 24])
def test_linear_form_equals_lfsr(length):
    rng = random.Random(100 + length)
    for A in (1, 2, 12, 33, 77, 140, 189):
        for ones in (0, 24):
            for _ in range(6):
                a = [rng.randint(0, 1) for _ in range(A)]
                assert crcmod.linear_parity(a, length, ones) == crcmod.lfsr_parity(a, length, ones)


def test_rows_are_single_bit_lfsr():
    for length in (6, 11, 24):
        for A in (12, 50):
            for j in range(A):
                bits = [0] * A
                bits[j] = 1
                assert crcmod.payload_row(A, j, length) == crcmod.lfsr_parity(bits, length)


def test_residual_and_py3gpp_decode():
    rng = random.Random(5)
    for length in (6, 11, 24):
        a = [rng.randint(0, 1) for _ in range(40)]
        c = crcmod.attach(a, length)
        assert crcmod.residual(c, length) == 0
        _, syndrome = nrCRCDecode(np.array(c), PY3GPP_NAME[length])
        assert syndrome == 0
        c[3] ^= 1
        assert crcmod.residual(c, length) != 0
    a = [rng.randint(0, 1) for _ in range(40)]
    c = crcmod.attach_dci(a, 0x1234)
    assert crcmod.mask_to_rnti(crcmod.residual(c, 24, crcmod.DCI_ONES)) == 0x1234


def test_polynomials_match_py3gpp_single_bit():
    # a lone one in the first bit gives D^L mod g(D) = g(D) - D^L
    for length in (6, 11, 24):
        parity = crcmod.lfsr_parity([1], length)
        register = crcmod.parity_to_register(parity, length)
        assert register == crcmod.POLY_BY_LEN[length] ^ (1 << length)
        assert crcmod.parity_to_bits(parity, length) == py3gpp_parity([1], length)


def test_unknown_length_refused():
    with pytest.raises(ValueError):
        crcmod.attach([1, 0], 16)

import os

import numpy as np
import pytest

from fslmodel import batch, channel, construct, floatscl, ratematch, scl
from fslmodel import schedule as sch

POINTS = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "fer_points.txt")
RNTI = 0x4601
C_INIT = 0x2A5
FIXED_FRAMES = 300
FLOAT_FRAMES = 60


def configs():
    found = []
    with open(POINTS) as handle:
        for line in handle:
            words = line.split("#")[0].split()
            if words:
                found.append((words[0], words[1], int(words[2]), int(words[3]), float(words[4])))
    return found


def setup(mode, a, e):
    code = construct(mode, a, e)
    dci = mode == "DCI"
    job = scl.job_from_code(code, [RNTI] if dci else [])
    link = batch.Link(code, RNTI if dci else None, C_INIT if dci else None)
    return code, job, link


def soft_frames(link, count, snr, seed):
    """Frames at the operating point, 1.5 dB below it, and pure noise."""
    rng = np.random.default_rng(seed)
    third = count // 3
    parts = [link.frames(third, snr, rng)[2], link.frames(third, snr - 1.5, rng)[2],
             rng.standard_normal((count - 2 * third, link.code.E))]
    snrs = [snr] * third + [snr - 1.5] * third + [0.0] * (count - 2 * third)
    return np.concatenate(parts), snrs


@pytest.mark.parametrize("name,mode,a,e,snr", configs())
def test_link_matches_scalar_chain(name, mode, a, e, snr):
    code, job, link = setup(mode, a, e)
    rng = np.random.default_rng(7)
    payload, bits, soft = link.frames(20, snr, rng)
    dci = mode == "DCI"
    received = channel.quantize(soft)
    buffers = link.recover_fixed(received)
    llr = link.recover_float(channel.soft_to_llr(soft, snr))
    for frame in range(20):
        sent = channel.transmit(code, [int(b) for b in payload[frame]], None, rng,
                                rnti=RNTI if dci else None, c_init=C_INIT if dci else None)
        assert list(sent["bits"]) == list(bits[frame])
        expected = ratematch.rate_recover(code, [int(v) for v in received[frame]],
                                          C_INIT if dci else None)
        assert list(buffers[frame]) == list(expected)
        reference = channel.recover_float(code, channel.soft_to_llr(soft[frame], snr),
                                          C_INIT if dci else None)
        assert np.array_equal(llr[frame], reference)


@pytest.mark.parametrize("name,mode,a,e,snr", configs())
def test_fixed_batch_equals_scalar(name, mode, a, e, snr):
    code, job, link = setup(mode, a, e)
    program = sch.decompose(code.leafmap)
    soft, _ = soft_frames(link, FIXED_FRAMES, snr, 11)
    buffers = link.recover_fixed(channel.quantize(soft))
    outcome = batch.FixedBatch(job, 8, program).run(buffers)
    kinds = {"found": 0, "not_found": 0, "all_failed": 0}
    for frame in range(FIXED_FRAMES):
        decoder = scl.Decoder(job, 8)
        expected = decoder.run(buffers[frame], program)
        observed = (int(outcome.status[frame]), batch.words_to_int(outcome.payload[frame]),
                    int(outcome.metric[frame]), int(outcome.rnti_index[frame]),
                    int(outcome.winner[frame]))
        winner = -1 if expected.winner is None else expected.winner
        assert observed == (expected.status, expected.payload, expected.metric,
                            expected.rnti_index, winner), "frame %d" % frame
        if expected.status == scl.STATUS_FOUND:
            kinds["found"] += 1
        elif all(slot is None or slot.failed for slot in decoder.slots):
            kinds["all_failed"] += 1
        else:
            kinds["not_found"] += 1
    assert kinds["found"] > 0 and kinds["not_found"] + kinds["all_failed"] > 0, kinds


@pytest.mark.parametrize("exact", [True, False], ids=["exact", "minsum"])
@pytest.mark.parametrize("name,mode,a,e,snr", configs())
def test_float_batch_equals_scalar(name, mode, a, e, snr, exact):
    code, job, link = setup(mode, a, e)
    soft, snrs = soft_frames(link, FLOAT_FRAMES, snr, 12)
    llr = link.recover_float(soft * (2.0 / 10.0 ** (-np.array(snrs)[:, None] / 10.0)))
    outcome = batch.FloatBatch(job, 8, exact).run(llr)
    statuses = set()
    for frame in range(FLOAT_FRAMES):
        expected = floatscl.decode(job, llr[frame], 8, exact)
        winner = -1 if expected.winner is None else expected.winner
        observed = (int(outcome.status[frame]), batch.words_to_int(outcome.payload[frame]),
                    int(outcome.rnti_index[frame]), int(outcome.winner[frame]))
        assert observed == (expected.status, expected.payload, expected.rnti_index, winner), \
            "frame %d" % frame
        assert outcome.metric[frame] == pytest.approx(expected.metric, rel=1e-12, abs=1e-12)
        statuses.add(expected.status)
    assert statuses == {scl.STATUS_FOUND, scl.STATUS_NOT_FOUND}


# py3gpp 0.6.0 takes a list size in nrPolarDecode but runs plain min-sum SC decoding at
# N = 2^nmax, so it is compared with the project's floating-point decoder at L = 1
@pytest.mark.parametrize("name,nmax,interleave", [("dci", 9, True), ("uci", 10, False)])
def test_py3gpp_sc_decoder_equals_float_list_of_one(name, nmax, interleave):
    from py3gpp.nrPolarDecode import nrPolarDecode

    _, mode, a, e, snr = next(c for c in configs() if c[0] == name)
    code, job, link = setup(mode, a, e)
    assert code.N == 1 << nmax and not code.pc and not code.prefrozen
    payload, _, soft = link.frames(40, snr, np.random.default_rng(13))
    llr = link.recover_float(channel.soft_to_llr(soft, snr))
    info = [(t, c) for t, (kind, c) in enumerate(code.leafmap) if kind in sch.INFO_TYPES]
    wrong = 0
    for frame in range(len(llr)):
        decoder = floatscl.FloatListDecoder(job, 1, exact=False)
        decoder.run(llr[frame])
        expected = [0] * code.K
        for t, c in info:
            expected[c] = int(decoder.u[0, t])
        observed = nrPolarDecode(llr[frame], code.K, code.E, 8, nmax=nmax, iil=interleave,
                                 CRClen=code.crc_len)
        assert [int(v) for v in observed] == expected, "frame %d" % frame
        wrong += expected[:a] != [int(v) for v in payload[frame]]
    assert 0 < wrong < len(llr)

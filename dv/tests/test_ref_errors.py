"""Checks of the error-manager reference model."""

import random

import pytest

from mdc_tb import ecc
from mdc_tb.refmodel import (
    AUTO_RETIRE_DELAY,
    LOG_DEPTH,
    RESP_OKAY,
    RESP_SLVERR,
    SOURCE_READ,
    SOURCE_RMW,
    SOURCE_SCRUB,
    ErrorModel,
    decode_line,
)

SEED = 20261221
WHERE = (1, 5, 2, 0x1234, 0x3F)


@pytest.fixture
def rng():
    return random.Random(SEED)


def device_fault(burst, device, rng):
    return ecc.corrupt_device(burst, device, [rng.randrange(1, 256) for _ in range(8)])


def two_devices(burst, rng, first=2, second=6):
    """Corrupt two devices until the normal decoder calls the line uncorrectable."""
    while True:
        bad = device_fault(device_fault(burst, first, rng), second, rng)
        if ecc.decode_burst(bad)[1] == ecc.UNCORRECTABLE:
            return bad


def test_clean_line_is_freed_unlogged(rng):
    model = ErrorModel()
    data = ecc.random_line(rng)
    read = model.decode(0, 1, ecc.encode_line(data), 100)
    outcome = model.finish(SOURCE_READ, 0, WHERE, 0x4000, [read])
    assert (outcome.response, outcome.data, outcome.write_back, outcome.entry) == (RESP_OKAY, data, False, None)
    assert model.log == [] and model.interrupts == set()
    assert model.counters[0]["CORRECTED"] == 0


def test_corrected_read_is_written_back_and_logged(rng):
    model = ErrorModel()
    data = ecc.random_line(rng)
    read = model.decode(1, 1, device_fault(ecc.encode_line(data), 7, rng), 100)
    outcome = model.finish(SOURCE_READ, 1, WHERE, 0x12_3456_7840, [read])
    assert outcome.response == RESP_OKAY and outcome.data == data and outcome.write_back
    assert model.counters[1]["CORRECTED"] == 1 and model.interrupts == {"CORR"}
    assert model.device_count(1, 1, 7) == 1
    fields = outcome.entry.fields()
    assert fields["LOG_INFO"] == {
        "VALID": 1, "SOURCE": 0, "VERDICT": 1, "RETRIED": 0, "LOCALIZED": 1, "ADDR_VALID": 1,
        "SUBCH": 1, "RANK": 1, "DEVICE": 7, "CODEWORD": 0,
    }
    assert fields["LOG_LOC"] == {"COL": 0x3F, "BANK": 2, "BG": 5, "ROW": 0x1234}
    assert fields["LOG_ADDR_LO"]["ADDR"] == (0x12_3456_7840 >> 6) & ((1 << 26) - 1)
    assert fields["LOG_ADDR_HI"]["ADDR"] == 0x12
    codeword = ecc.burst_to_codewords(device_fault(ecc.encode_line(data), 7, random.Random(SEED + 1)))[0]
    assert ecc.syndromes(codeword) != (0, 0)


def test_syndromes_of_reported_codeword(rng):
    data = ecc.random_line(rng)
    burst = ecc.corrupt_symbol(ecc.encode_line(data), 3, 4, 0x5A)
    burst = ecc.corrupt_symbol(burst, 6, 1, 0x11)
    result = decode_line(burst)
    assert (result.verdict, result.codeword, result.located, result.localized) == ("corrected", 3, 4, None)
    assert (result.s1, result.s2) == ecc.syndromes(ecc.burst_to_codewords(burst)[3])
    x = ecc._position(4)
    assert result.s1 == ecc._mul(0x5A, x) and result.s2 == ecc._mul(result.s1, x)


def test_transient_double_fault_reread_succeeds(rng):
    model = ErrorModel()
    data = ecc.random_line(rng)
    clean = ecc.encode_line(data)
    first = model.decode(0, 0, two_devices(clean, rng), 10)
    second = model.decode(0, 0, clean, 30)
    outcome = model.finish(SOURCE_READ, 0, WHERE, 0x8000, [first, second])
    assert outcome.response == RESP_OKAY and outcome.data == data and not outcome.write_back
    assert model.counters[0] == {"CORRECTED": 0, "UNCORR": 0, "RETRY_GOOD": 1, "SCRUB_CORRECTED": 0}
    info = outcome.entry.fields()["LOG_INFO"]
    assert (info["VERDICT"], info["RETRIED"], info["DEVICE"], info["CODEWORD"]) == (0, 1, 0, 0)
    assert outcome.entry.s1 == outcome.entry.s2 == 0
    assert model.interrupts == set()


def test_failed_reread_returns_slverr(rng):
    model = ErrorModel()
    bad = two_devices(ecc.encode_line(ecc.random_line(rng)), rng)
    reads = [model.decode(0, 0, bad, 10), model.decode(0, 0, bad, 30)]
    outcome = model.finish(SOURCE_READ, 0, WHERE, 0x8000, reads)
    assert outcome.response == RESP_SLVERR and outcome.data == bytes(64)
    assert model.interrupts == {"UNCORR", "POISON"}
    assert outcome.entry.verdict == 2 and outcome.entry.retried


def test_rmw_and_scrub_sources(rng):
    model = ErrorModel()
    bad = two_devices(ecc.encode_line(ecc.random_line(rng)), rng)
    rmw = model.finish(SOURCE_RMW, 1, WHERE, 0x8000, [model.decode(1, 0, bad, 1), model.decode(1, 0, bad, 2)])
    assert rmw.poisoned and rmw.response == RESP_OKAY and "POISON" not in model.interrupts
    assert not rmw.entry.addr_valid and rmw.entry.fields()["LOG_ADDR_LO"]["ADDR"] == 0
    scrub = model.finish(SOURCE_SCRUB, 1, WHERE, 0, [model.decode(1, 0, bad, 3), model.decode(1, 0, bad, 4)])
    assert not scrub.poisoned and not scrub.write_back and scrub.entry.source == SOURCE_SCRUB
    corrected = device_fault(ecc.encode_line(ecc.random_line(rng)), 0, rng)
    scrub = model.finish(SOURCE_SCRUB, 1, WHERE, 0, [model.decode(1, 0, corrected, 5)])
    assert scrub.write_back
    assert model.counters[1] == {"CORRECTED": 1, "UNCORR": 2, "RETRY_GOOD": 0, "SCRUB_CORRECTED": 1}


def test_poisoned_line_stays_uncorrectable(rng):
    burst = ecc.encode_line(ecc.random_line(rng), poison=True)
    assert decode_line(burst).verdict == "uncorrectable"
    assert decode_line(device_fault(burst, 3, rng), retired=3).verdict == "uncorrectable"


def test_mark_and_auto_retire_timing(rng):
    model = ErrorModel(mark_count=3, auto_retire=True)
    clean = ecc.encode_line(ecc.random_line(rng))
    for edge in (10, 20):
        model.decode(0, 1, device_fault(clean, 5, rng), edge)
    assert not model.slots[(0, 1)].marked
    model.decode(0, 1, device_fault(clean, 5, rng), 30)
    slot = model.slots[(0, 1)]
    assert slot.marked and slot.retired and slot.device == 5
    assert model.interrupts == {"DEV_MARKED", "DEV_RETIRED"}
    assert model.erased_device(0, 1, 30 + AUTO_RETIRE_DELAY - 1) is None
    assert model.erased_device(0, 1, 30 + AUTO_RETIRE_DELAY) == 5
    assert model.erased_device(0, 0, 100) is None and model.erased_device(1, 1, 100) is None

    # A line read after retirement is clean and not counted
    result = model.decode(0, 1, device_fault(clean, 5, rng), 40)
    assert result.verdict == "clean" and model.device_count(0, 1, 5) == 3
    outcome = model.finish(SOURCE_READ, 0, WHERE, 0, [result])
    assert outcome.entry is None and not outcome.write_back


def test_line_before_auto_retirement_decodes_normally(rng):
    model = ErrorModel(mark_count=1, auto_retire=True)
    clean = ecc.encode_line(ecc.random_line(rng))
    model.decode(1, 0, device_fault(clean, 2, rng), 50)
    result = model.decode(1, 0, device_fault(clean, 2, rng), 54)
    assert result.verdict == "corrected" and result.erasure is None
    assert model.device_count(1, 0, 2) == 1


def test_second_device_after_retirement(rng):
    model = ErrorModel(mark_count=4, auto_retire=False)
    assert model.software_retire(1, 0, 3, 100)
    assert not model.software_retire(1, 0, 4, 101)
    assert not model.software_retire(0, 0, 10, 101)
    clean = ecc.encode_line(ecc.random_line(rng))

    # Another device beside the retired one is uncorrectable, and alone it is also localized
    bad = device_fault(device_fault(clean, 3, rng), 8, rng)
    reads = [model.decode(1, 0, bad, 150), model.decode(1, 0, bad, 170)]
    outcome = model.finish(SOURCE_READ, 1, WHERE, 0x40, reads)
    assert outcome.response == RESP_SLVERR and not outcome.entry.localized
    for edge in (200, 300):
        bad = device_fault(clean, 8, rng)
        reads = [model.decode(1, 0, bad, edge), model.decode(1, 0, bad, edge + 20)]
        outcome = model.finish(SOURCE_READ, 1, WHERE, 0x40, reads)
        assert outcome.response == RESP_SLVERR
        assert outcome.entry.localized and outcome.entry.device == 8
    assert model.device_count(1, 0, 8) == 4
    slot = model.slots[(1, 0)]
    assert slot.candidate and slot.candidate_device == 8 and slot.device == 3 and slot.retired
    assert "DEV_CANDIDATE" in model.interrupts and "DEV_MARKED" not in model.interrupts


def test_software_retire_replaces_marked_device(rng):
    model = ErrorModel(mark_count=1)
    clean = ecc.encode_line(ecc.random_line(rng))
    model.decode(0, 0, device_fault(clean, 1, rng), 5)
    assert model.slots[(0, 0)].marked and not model.slots[(0, 0)].retired
    model.decode(0, 0, device_fault(clean, 6, rng), 6)
    assert model.slots[(0, 0)].candidate_device == 6
    assert model.software_retire(0, 0, 6, 10)
    assert model.slots[(0, 0)].device == 6 and model.slots[(0, 0)].retired


def test_log_overflow_and_pop(rng):
    model = ErrorModel(mark_count=0)
    clean = ecc.encode_line(ecc.random_line(rng))
    for index in range(LOG_DEPTH + 2):
        read = model.decode(0, 0, device_fault(clean, index % 10, rng), index)
        model.finish(SOURCE_SCRUB, 0, (0, 0, 0, index, 0), 0, [read])
    assert len(model.log) == LOG_DEPTH and model.overflow and "LOG_OVF" in model.interrupts
    assert [entry.row for entry in model.log] == list(range(LOG_DEPTH))
    model.pop_log()
    assert model.log[0].row == 1 and len(model.log) == LOG_DEPTH - 1
    assert not model.slots[(0, 0)].marked

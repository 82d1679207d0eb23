"""Unit tests of the transaction-level reference model."""

from mdc_tb.refmodel import (
    BURST_FIXED,
    BURST_INCR,
    BURST_WRAP,
    RESP_DECERR,
    RESP_SLVERR,
    RefModel,
    burst_beats,
    capacity_bytes,
)


def test_capacity_and_responses():
    model = RefModel(two_ranks=True, row_bits=16)
    assert model.capacity == 1 << 36
    assert capacity_bytes(False, 14) == 1 << 33
    assert model.burst_response(0, 3, 5, BURST_FIXED) == RESP_SLVERR
    assert model.burst_response(0, 3, 5, BURST_WRAP) == RESP_SLVERR
    assert model.burst_response(0, 0, 6, BURST_INCR) == RESP_SLVERR
    assert model.burst_response(1 << 36, 1, 5, BURST_INCR) == RESP_DECERR
    assert model.burst_response((1 << 36) - 64, 1, 5, BURST_INCR) is None
    assert model.burst_response((1 << 36) - 32, 1, 5, BURST_INCR) == RESP_SLVERR
    assert model.burst_response(0x1FFF, 1, 0, BURST_INCR) == RESP_SLVERR


def test_unaligned_narrow_beats():
    beats = burst_beats(0x1003, 2, 2)
    assert [b.address for b in beats] == [0x1003, 0x1004, 0x1008]
    assert (beats[0].first_lane, beats[0].last_lane) == (3, 3)
    assert (beats[2].first_lane, beats[2].last_lane) == (8, 11)
    wide = burst_beats(0x2010, 1, 5)
    assert (wide[0].first_lane, wide[0].last_lane) == (16, 31)
    assert wide[1].line == 0x2020 // 64 and wide[1].first_lane == 0


def test_write_split_and_candidates():
    model = RefModel()
    per_line = model.write_lines(0x30, 1, 5, [(0x11 << (8 * 16), 1 << 16), (0x22, 1)])
    assert per_line[0] == (1 << 0x30, 0x11 << (8 * 0x30))
    assert per_line[1] == (1, 0x22)
    records = model.start_write(0, 10, per_line)
    assert model.byte_candidates(0, 0x30, 5, 9) == {0}
    assert model.byte_candidates(0, 0x30, 12, 20) == {0, 0x11}
    model.end_write(records, 15)
    assert model.byte_candidates(0, 0x30, 16, 20) == {0x11}
    assert model.final_line(1) == 0x22


def test_same_port_order_and_concurrent_ports():
    model = RefModel()
    first = model.start_write(0, 10, {5: (1, 0xAA)})
    model.end_write(first, 12)
    second = model.start_write(0, 11, {5: (1, 0xBB)})
    model.end_write(second, 13)
    assert model.byte_candidates(5, 0, 20, 30) == {0xBB}
    other = model.start_write(1, 21, {5: (1, 0xCC)})
    assert model.byte_candidates(5, 0, 20, 30, reader=0) == {0xBB, 0xCC}
    assert model.byte_candidates(5, 0, 20, 30, reader=1) == {0xBB}
    model.end_write(other, 25)
    assert model.byte_candidates(5, 0, 26, 30) == {0xCC}

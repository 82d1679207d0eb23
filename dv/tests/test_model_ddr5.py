"""Unit tests of the DDR5 device model."""

import pytest

from mdc_tb.ddr5 import Cmd, Command, SubchannelModel, Timing, apply_device_fault, device_mask
from mdc_tb.regs import RegisterMap

TIMING = RegisterMap().timing_tck()


def fresh():
    return SubchannelModel(0, Timing(TIMING))


def act(model, t, rank=0, bg=0, bank=0, row=5):
    model.command(t, Command(Cmd.ACT, rank=rank, bg=bg, bank=bank, row=row))


def column(model, t, kind, rank=0, bg=0, bank=0, col=0, ap=False):
    model.command(t, Command(kind, rank=rank, bg=bg, bank=bank, col=col << 4, ap=ap))


def test_legal_read_and_write_pass():
    model = fresh()
    act(model, 2)
    column(model, 2 + TIMING["RCD"], Cmd.WR, col=3)
    read_time = 2 + TIMING["RCD"] + TIMING["CWL"] + 8 + TIMING["WTR_L"]
    column(model, read_time, Cmd.RD, col=3)
    assert model.errors == []


@pytest.mark.parametrize(
    "gap_name, second",
    [
        ("RCD", lambda m, t: column(m, t, Cmd.RD)),
        ("RAS", lambda m, t: m.command(t, Command(Cmd.PRE))),
    ],
)
def test_act_rules_caught(gap_name, second):
    model = fresh()
    act(model, 100)
    second(model, 100 + TIMING[gap_name] - 1)
    assert any(f"t{gap_name}" in e for e in model.errors), model.errors


def test_rrd_and_faw_caught():
    model = fresh()
    act(model, 0, bg=0)
    act(model, TIMING["RRD_S"] - 1, bg=1)
    assert any("tRRD_S" in e for e in model.errors)
    model = fresh()
    act(model, 0, bg=0, bank=0)
    act(model, TIMING["RRD_L"] - 1, bg=0, bank=1)
    assert any("tRRD_L" in e for e in model.errors)
    model = fresh()
    for index in range(4):
        act(model, index * TIMING["RRD_S"], bg=index)
    act(model, TIMING["FAW"] - 1, bg=4)
    assert any("tFAW" in e for e in model.errors)


def test_column_rules_caught():
    model = fresh()
    act(model, 0, bg=0)
    act(model, 20, bg=1)
    start = 100
    column(model, start, Cmd.RD, bg=0)
    column(model, start + TIMING["CCD_S"] - 1, Cmd.RD, bg=1)
    assert any("tCCD_S" in e for e in model.errors)
    model.errors.clear()
    column(model, start + 100, Cmd.RD, bg=0)
    column(model, start + 100 + TIMING["RDWR"] - 1, Cmd.WR, bg=1)
    assert any("tRDWR" in e for e in model.errors)
    model.errors.clear()
    write_time = start + 300
    column(model, write_time, Cmd.WR, bg=0)
    column(model, write_time + TIMING["CWL"] + 8 + TIMING["WTR_S"] - 1, Cmd.RD, bg=1)
    assert any("tWTR_S" in e for e in model.errors)


def test_bank_state_rules():
    model = fresh()
    column(model, 10, Cmd.RD)
    assert any("closed bank" in e for e in model.errors)
    model = fresh()
    act(model, 0)
    act(model, 200)
    assert any("open" in e for e in model.errors)
    model = fresh()
    model.command(0, Command(Cmd.PRE))
    assert any("closed bank" in e for e in model.errors)


def test_auto_precharge_and_refresh():
    model = fresh()
    act(model, 0)
    column(model, TIMING["RCD"], Cmd.RD, ap=True)
    act(model, TIMING["RCD"] + TIMING["RTP"] + TIMING["RP"] - 1, row=9)
    assert any("tRP" in e for e in model.errors)
    model = fresh()
    act(model, 0)
    model.command(TIMING["RAS"], Command(Cmd.PREAB))
    model.command(TIMING["RAS"] + TIMING["RP"], Command(Cmd.REFAB))
    assert model.errors == []
    act(model, TIMING["RAS"] + TIMING["RP"] + TIMING["RFC"] - 1)
    assert any("tRFC" in e for e in model.errors)


def test_unused_field_and_data_path():
    model = fresh()
    model.command(0, Command(Cmd.PREAB, bg=3))
    assert any("unused field bg" in e for e in model.errors)
    model = fresh()
    act(model, 0)
    write_time = TIMING["RCD"]
    column(model, write_time, Cmd.WR, col=7)
    burst = 0
    first = write_time + TIMING["CWL"]
    assert model.expected_write_phases(first - 1, 4) == 0b1110
    for phase in range(8):
        data = (0x1234567890 + phase) | ((0xABCDE00000 + phase) << 40)
        assert model.write_phase(first + phase, data)
        burst |= data << (80 * phase)
    assert model.memory[(0, 0, 0, 5, 7)] == burst
    read_time = write_time + TIMING["CWL"] + 8 + TIMING["WTR_L"]
    column(model, read_time, Cmd.RD, col=7)
    assert model.read_phase_data(read_time + TIMING["CL"] + 2) == (burst >> 160) & ((1 << 80) - 1)
    assert model.errors == []


def test_device_fault_helpers():
    burst = 0
    stuck = apply_device_fault(burst, 3, "stuck", 0xA)
    assert stuck == device_mask([3], nibble=0xA)
    assert apply_device_fault(stuck, 3, "flip", 0xA) == 0


def test_read_auto_precharge_meets_write_recovery():
    model = fresh()
    act(model, 0)
    write_time = TIMING["RCD"]
    column(model, write_time, Cmd.WR)
    read_time = write_time + TIMING["CWL"] + 8 + TIMING["WTR_L"]
    column(model, read_time, Cmd.RD, ap=True)
    assert any("WR to PRE" in e for e in model.errors), model.errors


def reads_of(model, key, count, start=1000):
    """Issue count reads of one stored burst, far apart, and return what each one carried."""
    rank, bg, bank, row, col = key
    seen = []
    model.read_listeners.append(lambda subch, t, where, burst: seen.append((where, burst)))
    act(model, start, rank=rank, bg=bg, bank=bank, row=row)
    for index in range(count):
        column(model, start + TIMING["RCD"] + 100 * index, Cmd.RD, rank=rank, bg=bg, bank=bank, col=col)
    assert all(where == key for where, _ in seen)
    return [burst for _, burst in seen]


def test_transient_fault_gone_after_first_read():
    model = fresh()
    key = (0, 2, 1, 5, 9)
    model.memory[key] = 0x1234
    mask = device_mask([6], codewords=[3])
    model.add_line_fault(key, mask, transient=True)
    assert reads_of(model, key, 3) == [0x1234 ^ mask, 0x1234, 0x1234]
    assert model.errors == []


def test_persistent_line_fault_and_stored_corruption():
    model = fresh()
    key = (1, 0, 3, 5, 2)
    model.memory[key] = 0x77
    line_mask = device_mask([1])
    model.add_line_fault(key, line_mask)
    model.corrupt_stored(key, 0x100)
    assert reads_of(model, key, 2) == [0x177 ^ line_mask] * 2
    assert model.memory[key] == 0x177


def test_device_fault_per_rank_and_second_device():
    model = fresh()
    for rank in (0, 1):
        for bank in range(3):
            model.memory[(rank, 0, bank, 5, 0)] = 0
    model.set_device_fault(1, 4, "flip", 0x3)
    first = device_mask([4], nibble=0x3)
    assert reads_of(model, (0, 0, 0, 5, 0), 1) == [0]
    assert reads_of(model, (1, 0, 0, 5, 0), 1, start=2000) == [first]
    other = fresh()
    other.memory[(1, 0, 0, 5, 0)] = 0
    assert reads_of(other, (1, 0, 0, 5, 0), 1) == [0]

    # Add a second device on the same rank, then clear both
    model.set_device_fault(1, 7, "flip", 0x1)
    both = first | device_mask([7], nibble=0x1)
    assert reads_of(model, (1, 0, 1, 5, 0), 1, start=3000) == [both]
    model.clear_device_faults(1)
    assert reads_of(model, (1, 0, 2, 5, 0), 1, start=4000) == [0]
    assert model.errors == []


def test_write_listener_sees_whole_burst():
    model = fresh()
    written = []
    model.write_listeners.append(lambda subch, t, key, burst: written.append((t, key, burst)))
    act(model, 0)
    column(model, TIMING["RCD"], Cmd.WR, col=4)
    first = TIMING["RCD"] + TIMING["CWL"]
    for phase in range(8):
        model.write_phase(first + phase, phase + 1)
    expected = sum((phase + 1) << (80 * phase) for phase in range(8))
    assert written == [(TIMING["RCD"], (0, 0, 0, 5, 4), expected)]

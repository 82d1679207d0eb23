"""Unit tests of the DDR5 device model."""

import pytest

from mdc_tb import ecc
from mdc_tb.ddr5 import (
    Cmd,
    Command,
    DimmModel,
    InitChecker,
    PHASES,
    SubchannelModel,
    Timing,
    apply_device_fault,
    device_mask,
    seq_done,
    seq_mrw,
    seq_reset,
    seq_wait,
)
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

    # Symbol errors land whole in every codeword
    for device, value in ((8, 0x01), (0, 0x11), (5, 0xC3)):
        assert apply_device_fault(burst, device, "symbol", value) == ecc.corrupt_device(0, device, [value] * 8)
    assert apply_device_fault(burst, 0, "symbol", 0x11) == apply_device_fault(burst, 0, "flip", 0x1)


def test_read_auto_precharge_meets_write_recovery():
    model = fresh()
    act(model, 0)
    write_time = TIMING["RCD"]
    column(model, write_time, Cmd.WR)
    read_time = write_time + TIMING["CWL"] + 8 + TIMING["WTR_L"]
    column(model, read_time, Cmd.RD, ap=True)
    assert any("WR to PRE" in e for e in model.errors), model.errors


@pytest.mark.parametrize("close", [Cmd.PRESB, Cmd.PREAB])
def test_close_during_auto_precharge_keeps_write_recovery(close):
    model = fresh()
    act(model, 0, bank=2)
    write_time = TIMING["RAS"]
    column(model, write_time, Cmd.WR, bank=2, ap=True)
    model.command(write_time + 2, Command(close, bank=2 if close == Cmd.PRESB else 0))
    assert any("tWR violated" in e and "auto-precharge" in e for e in model.errors), model.errors
    model = fresh()
    act(model, 0, bank=2)
    column(model, write_time, Cmd.WR, bank=2, ap=True)
    model.command(write_time + TIMING["CWL"] + 8 + TIMING["WR"], Command(close, bank=2 if close == Cmd.PRESB else 0))
    assert model.errors == []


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


# Same-bank refresh and refresh management
def refsb(model, t, bank, rank=0, kind=Cmd.REFSB):
    model.command(t, Command(kind, rank=rank, bank=bank))


def test_same_bank_refresh_legal_sequence():
    model = fresh()
    refsb(model, 0, bank=0)
    refsb(model, TIMING["REFSBRD"], bank=1)
    act(model, 2 * TIMING["REFSBRD"], bg=3, bank=2)
    act(model, TIMING["RFCSB"], bg=0, bank=0)
    assert model.errors == []


@pytest.mark.parametrize(
    "first, second, gap_name, rule",
    [
        (Cmd.REFSB, lambda m, t: act(m, t, bg=5, bank=1), "REFSBRD", "tREFSBRD"),
        (Cmd.REFSB, lambda m, t: refsb(m, t, bank=1), "REFSBRD", "tREFSBRD"),
        (Cmd.RFMSB, lambda m, t: refsb(m, t, bank=2, kind=Cmd.RFMSB), "REFSBRD", "tREFSBRD"),
        (Cmd.REFSB, lambda m, t: act(m, t, bg=7, bank=0), "RFCSB", "refresh ends"),
        (Cmd.RFMSB, lambda m, t: act(m, t, bg=2, bank=0), "RFMSB", "refresh ends"),
        (Cmd.REFSB, lambda m, t: m.command(t, Command(Cmd.REFAB)), "RFCSB", "refresh ends"),
        (Cmd.RFMSB, lambda m, t: m.command(t, Command(Cmd.RFMAB)), "RFMSB", "refresh ends"),
    ],
)
def test_same_bank_spacing_caught(first, second, gap_name, rule):
    model = fresh()
    refsb(model, 100, bank=0, kind=first)
    second(model, 100 + TIMING[gap_name] - 1)
    assert any(rule in e for e in model.errors), model.errors
    model = fresh()
    refsb(model, 100, bank=0, kind=first)
    second(model, 100 + TIMING[gap_name])
    assert model.errors == []


def test_same_bank_index_must_be_closed():
    model = fresh()
    act(model, 0, bg=6, bank=2)
    refsb(model, 200, bank=2)
    assert any("with the bank open" in e for e in model.errors), model.errors
    model = fresh()
    act(model, 0, bg=6, bank=2)
    model.command(TIMING["RAS"], Command(Cmd.PRESB, bank=2))
    refsb(model, TIMING["RAS"] + TIMING["RP"] - 1, bank=2)
    assert any("tRP" in e for e in model.errors), model.errors
    model = fresh()
    act(model, 0, bg=6, bank=2)
    refsb(model, 200, bank=1)
    assert model.errors == []


def test_same_bank_refresh_rounds():
    model = fresh()
    t = 0
    for bank in (2, 0, 3, 1, 1, 3):
        refsb(model, t, bank=bank)
        t += TIMING["RFCSB"]
    assert model.errors == []
    refsb(model, t, bank=1)
    assert any("again before bank indexes [0, 2]" in e for e in model.errors), model.errors


def test_rfmsb_lowers_its_index_only():
    model = fresh()
    model.row_activate_limit = 1
    act(model, 0, bg=1, bank=0, row=7)
    act(model, 20, bg=2, bank=1, row=7)
    model.command(200, Command(Cmd.PREAB))
    refsb(model, 200 + TIMING["RP"], bank=0, kind=Cmd.RFMSB)
    act(model, 200 + TIMING["RP"] + TIMING["RFMSB"], bg=1, bank=0, row=7)
    assert model.errors == []
    act(model, 200 + TIMING["RP"] + TIMING["RFMSB"] + 20, bg=2, bank=1, row=7)
    assert any("got 2 activates" in e for e in model.errors), model.errors


def refresh_dimm():
    dimm = DimmModel(TIMING)
    dimm.set_enabled(0)
    return dimm


INTERVAL = TIMING["REFI"] // 4


def test_refresh_debt_per_bank_index():
    dimm = refresh_dimm()
    sub = dimm.subch[0]
    t = 0
    for round_index in range(3):
        for bank in range(3):
            refsb(sub, t, bank=bank)
            refsb(sub, t + 1, bank=bank, rank=1)
            t += TIMING["RFCSB"]
        if round_index < 2:
            refsb(sub, t, bank=3)
            refsb(sub, t + 1, bank=3, rank=1)
            t += TIMING["RFCSB"]
    sub.ranks[0].refreshes = 0
    dimm.subch[1].ranks[0].refreshes = 3
    dimm.subch[1].ranks[1].refreshes = 3
    dimm.check_refresh(6 * INTERVAL + 10)
    assert dimm.errors == []
    dimm.check_refresh(7 * INTERVAL + 10)
    assert len(dimm.errors) == 2 and all("bank index 3 has 2 refreshes, 3 are due" in e for e in dimm.errors)


def test_refab_counts_for_every_bank_index():
    dimm = refresh_dimm()
    for sub in dimm.subch:
        for index, rank in enumerate(sub.ranks):
            for count in range(4):
                sub.command(count * TIMING["RFC"] + index, Command(Cmd.REFAB, rank=index))
    dimm.check_refresh(8 * INTERVAL + 10)
    assert dimm.errors == []


def test_refresh_pull_in_limit():
    dimm = refresh_dimm()
    dimm.pullin_max = 2
    sub = dimm.subch[0]
    for count in range(3):
        sub.command(count * TIMING["RFC"], Command(Cmd.REFAB))
    dimm.check_refresh(INTERVAL - 20)
    assert dimm.errors == []
    sub.command(3 * TIMING["RFC"], Command(Cmd.REFAB))
    dimm.check_refresh(INTERVAL - 10)
    assert any("more than 3 allowed with pull-in" in e for e in dimm.errors), dimm.errors


def self_refresh_dimm(refreshes_after):
    """Three refreshes postponed at SRE, ten intervals in self-refresh, then refreshes_after REFABs."""
    dimm = refresh_dimm()
    dimm.pullin_max = None
    # Counts set by hand leave the elapsed-time check nothing to measure from
    dimm.refresh_clock = None
    for sub in dimm.subch:
        for rank in sub.ranks:
            rank.refreshes = 100
    sub = dimm.subch[0]
    sub.ranks[0].refreshes = 0
    entry_cycle = 5 * INTERVAL
    sub.command(4 * (entry_cycle - 600), Command(Cmd.REFAB))
    sub.command(4 * (entry_cycle - 300), Command(Cmd.REFAB))
    sub.command(4 * entry_cycle, Command(Cmd.SRE))
    dimm.check_refresh(entry_cycle + 5 * INTERVAL)
    exit_cycle = entry_cycle + 10 * INTERVAL
    sub.command(4 * exit_cycle, Command(Cmd.SRX))
    t = 4 * exit_cycle + TIMING["XS"]
    for count in range(refreshes_after):
        sub.command(t, Command(Cmd.REFAB))
        t += TIMING["RFC"]
    return dimm, exit_cycle


def test_refresh_debt_carried_through_self_refresh():
    dimm, exit_cycle = self_refresh_dimm(refreshes_after=4)
    dimm.check_refresh(exit_cycle + 4 * INTERVAL)
    assert dimm.errors == []


def test_refresh_debt_cleared_at_self_refresh_exit_caught():
    dimm, exit_cycle = self_refresh_dimm(refreshes_after=1)
    dimm.check_refresh(exit_cycle + 4 * INTERVAL)
    assert any("rank 0 bank index 0 has 3 refreshes, 4 are due" in e for e in dimm.errors), dimm.errors


# Power-down, self-refresh and mode-register writes
def power(model, t, kind, rank=0):
    model.command(t, Command(kind, rank=rank))


def test_power_down_cycle_legal():
    model = fresh()
    power(model, 0, Cmd.PDE)
    act(model, 4, rank=1)
    exit_time = max(TIMING["PD"], TIMING["CPDED"])
    power(model, exit_time, Cmd.PDX)
    act(model, exit_time + TIMING["XP"])
    assert model.errors == []
    assert model.powerdown_cycles == [exit_time // 4, 0]


@pytest.mark.parametrize(
    "steps, rule",
    [
        ([(0, Cmd.PDE), ("PD", Cmd.PDX, -1)], "tPD"),
        ([(0, Cmd.PDE), ("CPDED", Cmd.PDX, -1)], "tCPDED"),
        ([(0, Cmd.PDE), (100, Cmd.PDX), (100, "XP", Cmd.ACT, -1)], "power exit time"),
        ([(0, Cmd.SRE), ("CKSRE", Cmd.SRX, -1)], "tCKSRE"),
        ([(0, Cmd.SRE), (100, Cmd.SRX), (100, "XS", Cmd.ACT, -1)], "power exit time"),
        ([(0, Cmd.PDE), (50, Cmd.ACT)], "while the rank is in power-down"),
        ([(0, Cmd.SRE), (50, Cmd.REFAB)], "while the rank is in self-refresh"),
        ([(0, Cmd.SRE), (50, Cmd.PDX)], "while the rank is in self-refresh"),
        ([(0, Cmd.PDX)], "PDX rank 0 while not in powerdown"),
        ([(0, Cmd.SRX)], "SRX rank 0 while not in selfrefresh"),
        ([(0, Cmd.PDE), (50, Cmd.PDE)], "while the rank is in power-down"),
    ],
)
def test_power_rules_caught(steps, rule):
    model = fresh()
    for step in steps:
        kind = next(item for item in step if isinstance(item, Cmd))
        t = sum(TIMING[item] if isinstance(item, str) else item for item in step if not isinstance(item, Cmd))
        if kind == Cmd.ACT:
            act(model, t)
        else:
            power(model, t, kind)
    assert any(rule in e for e in model.errors), model.errors


def test_power_entry_waits_for_data_and_recovery():
    model = fresh()
    act(model, 0)
    column(model, TIMING["RCD"], Cmd.RD, ap=True)
    power(model, TIMING["RCD"] + TIMING["CL"] + 8, Cmd.PDE)
    assert any("RD to power-down entry" in e for e in model.errors), model.errors
    model = fresh()
    act(model, 0)
    column(model, TIMING["RCD"], Cmd.WR, ap=True)
    power(model, TIMING["RCD"] + TIMING["CWL"] + 8 + TIMING["WR"] - 1, Cmd.SRE)
    assert any("WR to power-down entry" in e for e in model.errors), model.errors
    model = fresh()
    act(model, 0)
    column(model, TIMING["RCD"], Cmd.RD, ap=True)
    power(model, TIMING["RCD"] + TIMING["RTP"] + TIMING["RP"], Cmd.PDE)
    assert model.errors == []


def test_power_down_needs_closed_banks():
    model = fresh()
    act(model, 0, bg=2, bank=1)
    power(model, 400, Cmd.PDE)
    assert any("PDE rank 0 (bg 2 bank 1) with the bank open" in e for e in model.errors), model.errors
    model = fresh()
    refsb(model, 0, bank=1)
    power(model, TIMING["RFCSB"] - 1, Cmd.PDE)
    assert any("refresh ends" in e for e in model.errors), model.errors


def test_self_refresh_needs_closed_banks():
    model = fresh()
    act(model, 0, bg=4, bank=3)
    power(model, 400, Cmd.SRE)
    assert any("SRE rank 0 (bg 4 bank 3) with the bank open" in e for e in model.errors), model.errors
    model = fresh()
    model.command(0, Command(Cmd.REFAB))
    power(model, TIMING["RFC"] - 1, Cmd.SRE)
    assert any("tRFC" in e for e in model.errors), model.errors
    model = fresh()
    act(model, 0, bg=4, bank=3)
    model.command(TIMING["RAS"], Command(Cmd.PREAB))
    power(model, TIMING["RAS"] + TIMING["RP"], Cmd.SRE)
    power(model, TIMING["RAS"] + TIMING["RP"] + TIMING["CKSRE"] + TIMING["CPDED"], Cmd.SRX)
    assert model.errors == []


def test_mode_register_write_spacing():
    model = fresh()
    mrw = Command(Cmd.MRW, mr_addr=0x0D, mr_data=0x21)
    spacing = max(TIMING["MRD"], TIMING["MRW"])
    model.command(0, mrw)
    model.command(spacing, mrw)
    act(model, 2 * spacing)
    assert model.errors == []
    model = fresh()
    model.command(0, mrw)
    model.command(spacing - 1, mrw)
    assert any("tMRD" in e for e in model.errors), model.errors
    model = fresh()
    model.command(0, mrw)
    act(model, TIMING["MRD"] - 1)
    assert any("tMRD" in e for e in model.errors), model.errors
    model = fresh()
    model.command(0, mrw)
    act(model, 1, rank=1)
    assert model.errors == []


def test_mode_register_write_rules_with_short_mrd():
    model = SubchannelModel(0, Timing({**TIMING, "MRD": 4, "MRW": 20}))
    mrw = Command(Cmd.MRW, mr_addr=0x02, mr_data=0x01)
    model.command(0, mrw)
    act(model, 4)
    model.command(19, mrw)
    assert any("tMRW" in e for e in model.errors), model.errors
    assert any("MRW rank 0 (bg 0 bank 0) with the bank open" in e for e in model.errors), model.errors


# Initialization list checker
BRING_UP = [
    seq_reset(0), seq_wait(100), seq_reset(1), seq_wait(50),
    seq_mrw(0x00, 0x08), seq_mrw(0x02, 0x01, ranks=0b01, subch=0b10), seq_wait(30),
    seq_mrw(0x05, 0x42, rcd=True), seq_wait(20), seq_done(),
]


def mrw_command(rank, address, data, rcd=False):
    return Command(Cmd.MRW, rank=rank, mr_rcd=rcd, mr_addr=address, mr_data=data)


def legal_bring_up(checker, start=10):
    checker.reset_level(start, 0)
    checker.reset_level(start + 101, 1)
    cycle = start + 160
    for rank in (0, 1):
        checker.command(0, 4 * cycle + 2, mrw_command(rank, 0x00, 0x08))
        checker.command(1, 4 * cycle + 2, mrw_command(rank, 0x00, 0x08))
        cycle += 9
    checker.command(1, 4 * cycle + 2, mrw_command(0, 0x02, 0x01))
    cycle += 40
    for rank in (0, 1):
        checker.command(1, 4 * cycle + 2, mrw_command(rank, 0x05, 0x42, rcd=True))
        checker.command(0, 4 * cycle + 6, mrw_command(rank, 0x05, 0x42, rcd=True))
        cycle += 10
    return cycle


def test_init_list_in_order_passes():
    checker = InitChecker(BRING_UP)
    cycle = legal_bring_up(checker)
    assert checker.done and checker.schedule_from() == cycle - 10 + 1 + 20
    checker.command(0, 4 * (cycle + 30), Command(Cmd.ACT, bg=1, row=3))
    assert checker.finish() == []


def test_init_list_one_rank_skips_rank_one():
    checker = InitChecker([seq_mrw(0x00, 0x08), seq_done()], two_ranks=False)
    checker.command(0, 8, mrw_command(0, 0x00, 0x08))
    checker.command(1, 8, mrw_command(0, 0x00, 0x08))
    assert checker.finish() == []


@pytest.mark.parametrize(
    "mistake, message",
    [
        (lambda c: c.command(0, 4 * 200, Command(Cmd.REFAB)), "before the command list was done"),
        (lambda c: c.command(0, 4 * 200, mrw_command(1, 0x00, 0x08)), "the list expects rank 0"),
        (lambda c: c.command(0, 4 * 200, mrw_command(0, 0x00, 0x09)), "data 0x09"),
        (lambda c: c.command(0, 4 * 200, mrw_command(0, 0x02, 0x01)), "address 0x02"),
        (lambda c: c.reset_level(200, 0), "where the list expects ('mrw'"),
    ],
)
def test_init_list_mistakes_caught(mistake, message):
    checker = InitChecker(BRING_UP)
    checker.reset_level(10, 0)
    checker.reset_level(111, 1)
    mistake(checker)
    assert any(message in e for e in checker.errors), checker.errors


@pytest.mark.parametrize(
    "cycle, level, message",
    [
        (60, 1, "WAIT entries before it need 100"),
        (200, 1, "later than the entry before it allows"),
        (116, 1, None),
        (117, 1, "later than the entry before it allows"),
        (200, 0, "where the list expects ('reset', 1)"),
    ],
)
def test_init_list_reset_level_caught(cycle, level, message):
    checker = InitChecker(BRING_UP)
    checker.reset_level(10, 0)
    checker.reset_level(cycle, level)
    if message is None:
        assert checker.errors == []
    else:
        assert any(message in e for e in checker.errors), checker.errors
    checker = InitChecker(BRING_UP)
    checker.command(0, 4 * 20, mrw_command(0, 0x00, 0x08))
    assert any("where the list expects reset" in e for e in checker.errors), checker.errors


def test_init_list_wait_and_early_schedule_caught():
    checker = InitChecker(BRING_UP)
    checker.reset_level(10, 0)
    checker.reset_level(111, 1)
    checker.command(0, 4 * 150, mrw_command(0, 0x00, 0x08))
    assert any("need 50" in e for e in checker.errors), checker.errors
    checker = InitChecker(BRING_UP)
    cycle = legal_bring_up(checker)
    checker.command(1, 4 * (cycle + 5), Command(Cmd.ACT))
    assert any("before the command list was done" in e for e in checker.errors), checker.errors
    checker = InitChecker(BRING_UP)
    checker.reset_level(10, 0)
    assert any("stopped at step" in e for e in checker.finish())


# Refresh against elapsed time, same-bank refresh before rank-wide commands, limiter across a replay
def test_refresh_age_counts_stopped_cycles():
    dimm = refresh_dimm()
    limit = 9 * INTERVAL
    for sub in dimm.subch:
        for rank in range(2):
            sub.command(4 * 10 + rank, Command(Cmd.REFAB, rank=rank))
    dimm.stop_scheduling(100)
    dimm.postpone_max = 100
    dimm.check_refresh(limit)
    assert dimm.errors == []
    dimm.check_refresh(limit + 20)
    assert any("rank 0 bank index 0 has gone" in e and "9 x tREFI" in e for e in dimm.errors), dimm.errors


def test_refresh_age_skips_self_refresh_and_follows_each_index():
    dimm = refresh_dimm()
    sub = dimm.subch[0]
    for other in dimm.subch:
        for rank in range(2):
            other.command(4 * 10 + rank, Command(Cmd.REFAB, rank=rank))
    sub.command(4 * 1000, Command(Cmd.SRE))
    sub.command(4 * (1000 + 8 * INTERVAL), Command(Cmd.SRX))
    dimm.refresh_enable = True
    dimm.pullin_max = None
    dimm.postpone_max = 100
    dimm.check_refresh(1000 + 8 * INTERVAL + 100)
    assert not [e for e in dimm.errors if "subch A" in e and "rank 0" in e], dimm.errors
    refsb(sub, 4 * (1000 + 9 * INTERVAL), bank=2)
    dimm.check_refresh(1000 + 8 * INTERVAL + 9 * INTERVAL)
    found = [e for e in dimm.errors if "subch A" in e and "rank 0" in e]
    assert any("bank index 0 has gone" in e for e in found) and not any("bank index 2" in e for e in found), found


@pytest.mark.parametrize("kind, gap", [(Cmd.REFSB, "RFCSB"), (Cmd.RFMSB, "RFMSB")])
@pytest.mark.parametrize("follower", [Cmd.MRW, Cmd.PDE, Cmd.SRE])
def test_same_bank_refresh_before_rank_command(kind, gap, follower):
    model = fresh()
    refsb(model, 0, bank=3, kind=kind)
    model.command(TIMING[gap] - 1, Command(follower))
    assert any(f"{kind.name} to {follower.name}" in e for e in model.errors), model.errors
    model = fresh()
    refsb(model, 0, bank=3, kind=kind)
    model.command(TIMING[gap], Command(follower))
    assert model.errors == []


def limiter_model(shift):
    model = fresh()
    model.bg_window_tck = 8 * 4 * 4
    model.bg_window_limit = 3
    model.replay_shift = lambda: shift["tck"]
    for index, t in enumerate((2, 42, 82)):
        act(model, t, bank=index, row=1)
    return model


@pytest.mark.parametrize("virtual, caught", [(102, True), (134, False)])
def test_limiter_measured_without_replay_shift(virtual, caught):
    # A replay moved every later command by 45 cycles
    shift = {"tck": 0}
    model = limiter_model(shift)
    shift["tck"] = 4 * 45
    act(model, virtual + 4 * 45, bank=3, row=1)
    assert any("without the replay shift" in e for e in model.errors) == caught, model.errors


def test_init_list_reset_waits_for_acknowledgement():
    entries = [seq_mrw(0x00, 0x24, ranks=0b01, subch=0b01), seq_reset(0), seq_done()]
    for change, message in ((110, "before its acknowledgement"), (111, None), (115, None), (116, "later than")):
        checker = InitChecker(entries, acknowledge=11)
        checker.command(0, 4 * 100 + 2, mrw_command(0, 0x00, 0x24))
        checker.reset_level(change, 0)
        errors = checker.finish()
        assert (message is None and not errors) or any(message in e for e in errors), (change, errors)


def nine_window_model(limit=2):
    model = fresh()
    model.bg_window_tck = 8 * 4 * PHASES
    model.bg_window_limit = limit
    return model


@pytest.mark.parametrize("cycles, caught", [
    ((0, 28, 32), True),
    ((0, 28, 33), False),
    ((0, 28, 36), False),
])
def test_limiter_counts_nine_sub_windows(cycles, caught):
    # The last activate is 32 cycles after the first, so a sliding window of eight sub-windows has
    # dropped the first, yet under every alignment both share the current and last eight sub-windows
    model = nine_window_model()
    for bank, cycle in enumerate(cycles):
        act(model, PHASES * cycle + 2, bank=bank, row=1)
    found = [e for e in model.errors if "nine sub-windows" in e]
    assert bool(found) == caught, model.errors
    assert model.max_bg_window <= 2


def test_limiter_keeps_one_alignment_for_the_run():
    # Each pair alone fits some alignment, but no alignment fits both
    model = nine_window_model()
    for bank, cycle in enumerate((0, 28, 33)):
        act(model, PHASES * cycle + 2, bank=bank, row=1)
    assert model.errors == []
    for bank, cycle in enumerate((101, 129, 134)):
        act(model, PHASES * cycle + 2, bg=1, bank=bank, row=1)
    assert any("under every alignment" in e for e in model.errors), model.errors


def test_limiter_restarts_with_scheduling():
    model = nine_window_model()
    for bank, cycle in enumerate((0, 28)):
        act(model, PHASES * cycle + 2, bank=bank, row=1)
    model.restart_limiter()
    act(model, PHASES * 40 + 2, bank=2, row=1)
    assert model.errors == []

"""Checks of the error observer on a device model driven by hand."""

import random

from mdc_tb import ecc, mapping
from mdc_tb.ddr5 import Cmd, Command, DimmModel
from mdc_tb.refmodel import SOURCE_READ, SOURCE_RMW, ErrorModel, RefModel
from mdc_tb.regs import RegisterMap
from mdc_tb.scoreboard import ErrorObserver

TIMING = RegisterMap().timing_tck()
PHASE_MASK = (1 << 80) - 1


class Board:
    def __init__(self):
        self.errors = []

    def error(self, text):
        self.errors.append(text)


class Phy:
    def __init__(self):
        self.dimm = DimmModel(TIMING)
        self.read_delay_cycles = 0


class FakeEnv:
    """The parts of the environment that the observer uses."""

    def __init__(self):
        self.phy = Phy()
        self.scoreboard = Board()
        self.model = RefModel()
        self.map_cfg = mapping.MapConfig()
        self.cycle = 0

    def now(self):
        return self.cycle

    def device_key(self, line):
        location = mapping.map_line(self.map_cfg, line)
        return location.subch, (location.rank, location.bg, location.bank, location.row, location.col)


def setup(line=0x123456):
    env = FakeEnv()
    model = ErrorModel(mark_count=0)
    observer = ErrorObserver(env, model)
    subch, key = observer.tag(line, SOURCE_READ)
    sub = env.phy.dimm.subch[subch]
    rank, bg, bank, row, col = key
    sub.command(0, Command(Cmd.ACT, rank=rank, bg=bg, bank=bank, row=row))
    return env, observer, sub, key, line


def read(sub, key, t):
    rank, bg, bank, _, col = key
    sub.command(t, Command(Cmd.RD, rank=rank, bg=bg, bank=bank, col=col << 4))


def write(sub, key, t, burst):
    rank, bg, bank, _, col = key
    sub.command(t, Command(Cmd.WR, rank=rank, bg=bg, bank=bank, col=col << 4))
    first = t + TIMING["CWL"]
    for phase in range(8):
        sub.write_phase(first + phase, (burst >> (80 * phase)) & PHASE_MASK)


def test_write_back_of_corrected_line():
    env, observer, sub, key, _ = setup()
    data = bytes(range(64))
    sub.memory[key] = ecc.corrupt_symbol(ecc.encode_line(data), 2, 5, 0x44)
    read(sub, key, 200)
    write(sub, key, 400, ecc.encode_line(data))
    env.cycle = 1000
    observer.check()
    assert env.scoreboard.errors == []
    assert observer.outcomes[0][4].write_back


def test_missing_or_wrong_write_back_caught():
    env, observer, sub, key, _ = setup()
    data = bytes(range(64))
    sub.memory[key] = ecc.corrupt_symbol(ecc.encode_line(data), 2, 5, 0x44)
    read(sub, key, 200)
    read(sub, key, 300)
    env.cycle = 1000
    observer.check()
    assert any("before the write-back" in e for e in env.scoreboard.errors)

    env, observer, sub, key, _ = setup()
    sub.memory[key] = ecc.corrupt_symbol(ecc.encode_line(data), 2, 5, 0x44)
    read(sub, key, 200)
    write(sub, key, 400, ecc.encode_line(bytes(64)))
    env.cycle = 1000
    observer.check()
    assert any("does not carry the corrected line" in e for e in env.scoreboard.errors)


def test_reread_pairs_and_intruders():
    env, observer, sub, key, line = setup()
    rng = random.Random(5)
    data = bytes(rng.getrandbits(8) for _ in range(64))
    clean = ecc.encode_line(data)
    bad = ecc.corrupt_device(ecc.corrupt_device(0, 1, [9] * 8), 7, [200] * 8)
    assert ecc.decode_burst(bad)[1] == ecc.UNCORRECTABLE
    sub.memory[key] = clean
    sub.add_line_fault(key, bad, transient=True)
    read(sub, key, 200)
    read(sub, key, 300)
    env.cycle = 1000
    observer.check()
    assert env.scoreboard.errors == []
    outcome = observer.outcomes[0][4]
    assert outcome.retried and outcome.data == data

    # A write between a failed read and its re-read is reported
    env, observer, sub, key, line = setup()
    sub.memory[key] = clean
    sub.add_line_fault(key, bad, transient=True)
    read(sub, key, 200)
    write(sub, key, 300, clean)
    read(sub, key, 500)
    env.cycle = 1000
    observer.check()
    assert any("between a failed read" in e for e in env.scoreboard.errors)


def test_slverr_must_be_expected_and_poison_checked():
    env, observer, sub, key, line = setup()
    bad = ecc.corrupt_device(ecc.corrupt_device(0, 1, [9] * 8), 7, [200] * 8)
    sub.add_line_fault(key, bad)
    read(sub, key, 200)
    read(sub, key, 300)
    env.cycle = 1000
    observer.settle()
    assert any("the test expects OKAY" in e for e in env.scoreboard.errors)

    env, observer, sub, key, line = setup()
    observer.tag(line, SOURCE_RMW)
    sub.add_line_fault(key, bad)
    read(sub, key, 200)
    read(sub, key, 300)
    write(sub, key, 500, ecc.encode_line(bytes(64), poison=True))
    env.cycle = 1000
    observer.check()
    assert env.scoreboard.errors == []
    assert observer.outcomes[0][4].poisoned


def test_software_retirement_splits_lines_in_flight():
    for offset, expected in ((0, [None, 4]), (1, [None, None]), (-2, [4, 4])):
        env, observer, sub, key, line = setup()
        other_line = line ^ (1 << 1)
        _, other = observer.tag(other_line, SOURCE_READ)
        rank, bg, bank, row, _ = other
        sub.command(4, Command(Cmd.ACT, rank=rank, bg=bg, bank=bank, row=row))
        sub.set_device_fault(key[0], 4, "flip", 0x5)
        read(sub, key, 200)
        read(sub, other, 208)
        assert observer.data_edge(208) == observer.data_edge(200) + 2
        edge = observer.data_edge(208) + offset
        env.cycle = edge
        assert observer.retire(sub.index, key[0], 4, edge)
        env.cycle = edge + 20
        observer.settle()
        modes = [outcome.final.erasure for _, _, _, _, outcome in observer.outcomes]
        assert modes == expected, offset

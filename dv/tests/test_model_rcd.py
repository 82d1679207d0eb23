"""Self-tests of the RCD model against a controller that follows the replay rules."""

import random
import re
from collections import deque

import pytest

from mdc_tb.ddr5 import PHASES, Cmd, Command
from mdc_tb.rcd import CLEAR_WORD, RcdModel, at_index, at_random, on_command, persistent


def command_stream(seed, cycles, density=0.6):
    """Intended commands per cycle: column commands in phase 0, row commands in phase 2."""
    rng = random.Random(seed)
    stream = deque()
    serial = 0
    for cycle in range(cycles):
        for subch in range(2):
            for phase, kinds in ((0, (Cmd.RD, Cmd.WR)), (2, (Cmd.ACT, Cmd.PRE, Cmd.REFAB))):
                if rng.random() < density:
                    serial += 1
                    kind = rng.choice(kinds)
                    if kind == Cmd.ACT:
                        command = Command(kind, rank=serial & 1, bg=serial % 8, bank=serial % 4, row=serial)
                    elif kind in (Cmd.RD, Cmd.WR):
                        command = Command(kind, rank=serial & 1, bg=serial % 8, bank=serial % 4, col=(serial % 128) << 4)
                    elif kind == Cmd.PRE:
                        command = Command(kind, rank=serial & 1, bg=serial % 8, bank=serial % 4)
                    else:
                        command = Command(kind, rank=serial & 1)
                    stream.append((cycle, subch, phase, command))
    return stream


class ReplayController:
    """Issues a command stream and replays it after an ALERT as the specification says.

    A fault name breaks one rule, so the RCD model must report it.
    """

    def __init__(self, stream, latency, stop_depth=2, clear_gap=3, fault=None, fail_after=None):
        self.pending = deque(stream)
        self.latency = latency
        self.stop_depth = stop_depth
        self.clear_gap = clear_gap
        self.fault = fault
        self.fail_after = fail_after
        self.offset = 0
        self.replay = deque()
        self.record = []
        self.alert_seen = 0
        self.stop_in = None
        self.clear_at = None
        self.bad_t = None
        self.consecutive = 0
        self.failed = False
        self.interleaved = False
        self.last_copy = -(1 << 30)

    def take_alert(self, cycle, mask):
        if not mask or self.failed:
            return
        phase = (mask & -mask).bit_length() - 1
        self.bad_t = PHASES * cycle + phase - self.latency
        self.consecutive += 1
        if self.fail_after is not None and self.consecutive >= self.fail_after:
            self.failed = True
            return
        self.stop_in = self.stop_depth

    def issue(self, cycle):
        """Commands of one cycle as [(subch, phase, Command)]."""
        if self.failed:
            return []

        # Stop, clear and schedule the replay
        if self.stop_in is not None:
            if self.stop_in == 0:
                self.stop_in = None
                self.start_replay(cycle)
                return [(0, 2, Command(Cmd.MRW, **CLEAR_WORD))]
            self.stop_in -= 1
        elif self.clear_at is not None and cycle < self.clear_at:
            return []

        # Replay first, then new commands
        out = []
        replayed = bool(self.replay)
        while self.replay and self.replay[0][0] // PHASES == cycle:
            t, subch, command = self.replay.popleft()
            out.append((subch, t % PHASES, command))
        free = [slot for slot in ((1, 2), (0, 2), (1, 0), (0, 0)) if slot not in [(s, p) for s, p, _ in out]]
        if self.replay and free and self.fault == "interleave" and not self.interleaved:
            self.interleaved = True
            out.append((*free[0], Command(Cmd.PREAB, rank=1)))
            out.sort(key=lambda item: (item[1], item[0]))
        if not self.replay:
            while self.pending and self.pending[0][0] + self.offset == cycle:
                _, subch, phase, command = self.pending.popleft()
                out.append((subch, phase, command))
        for subch, phase, command in out:
            self.record.append((PHASES * cycle + phase, subch, command))
        if replayed:
            self.last_copy = PHASES * cycle
        return out

    def start_replay(self, stop_cycle):
        start = self.bad_t
        if self.fault == "window_by_cycle":
            start = self.bad_t - self.bad_t % PHASES
        if self.fault == "duplicate":
            start = max(t for t, _, _ in self.record if t < self.bad_t)
        window = [(t, subch, command) for t, subch, command in self.record if t >= start]
        if self.fault == "lose_stop":
            alert_cycle = (self.bad_t + self.latency) // PHASES
            window = [entry for entry in window if entry[0] < PHASES * alert_cycle]
        first = stop_cycle + self.clear_gap
        shift = PHASES * (first - start // PHASES)
        if self.fault == "phase":
            shift += 2
        later = [(t + shift, subch, command) for t, subch, command in self.replay]
        self.replay = deque([(t + shift, subch, command) for t, subch, command in window] + later)
        self.offset += shift // PHASES
        self.clear_at = first
        self.record = [entry for entry in self.record if entry[0] < start]

    def replay_done(self, cycle):
        # Clear the count once the last copy is older than the latency plus the stop depth
        acknowledged = self.last_copy + self.latency + PHASES * (self.stop_depth + 1) < PHASES * cycle
        if not self.replay and self.stop_in is None and acknowledged:
            self.consecutive = 0


def run(stream, latency, picks, cycles, **options):
    """Run the controller, the RCD model and the delivery check; return the model and the device stream."""
    alert = {"mask": 0}
    rcd = RcdModel(latency, drive=lambda value: alert.__setitem__("mask", ~value & 0xF))
    for pick, repeat in picks:
        rcd.add_fault(pick, repeat)
    controller = ReplayController(stream, latency, **options)
    device = {0: [], 1: []}
    for cycle in range(cycles):
        controller.take_alert(cycle, alert["mask"])
        if controller.failed:
            rcd.expect_failed()
        commands = controller.issue(cycle)
        for subch, phase, command in rcd.filter(cycle, commands):
            device[subch].append((PHASES * cycle + phase, command))
        rcd.end_cycle(cycle)
        controller.replay_done(cycle)
    rcd.check_done()
    return rcd, device, controller


def intended(stream):
    return {s: [command for _, subch, _, command in stream if subch == s] for s in range(2)}


def check_device(stream, device):
    wanted = intended(stream)
    for subch in range(2):
        got = [command for _, command in device[subch]]
        assert got == wanted[subch], f"sub-channel {subch} received another stream"


@pytest.mark.parametrize("latency", [5, 8, 13, 26, 63])
def test_one_alert_replays_exactly(latency):
    stream = command_stream(1, 200)
    rcd, device, _ = run(stream, latency, [(at_index(40), False)], 400)
    assert rcd.errors == []
    check_device(stream, device)
    assert len(rcd.events) == 1 and rcd.events[0].first_copy is not None


@pytest.mark.parametrize("seed", range(6))
def test_random_alerts_and_alerts_during_replay(seed):
    stream = command_stream(10 + seed, 400, density=0.8)
    picks = [(at_random(seed, 0.03, limit=12), True), (on_command(copy=True, skip=3), False)]
    rcd, device, _ = run(stream, 9 + seed, picks, 1200)
    assert rcd.errors == []
    check_device(stream, device)
    assert any(event.during_replay for event in rcd.events)


def test_bad_phase_drops_both_subchannels():
    stream = deque([(10, 0, 0, Command(Cmd.RD, col=0x10)), (10, 1, 0, Command(Cmd.WR, col=0x20)),
                    (10, 1, 2, Command(Cmd.ACT, row=3)), (20, 0, 0, Command(Cmd.RD, col=0x30))])
    rcd, device, _ = run(stream, 7, [(on_command(subch=1, kind=Cmd.WR), False)], 200)
    assert rcd.errors == []
    assert [d[:2] for d in rcd.discarded[:3]] == [(0, 40), (1, 40), (1, 42)]
    check_device(stream, device)


def test_good_read_before_bad_activate_is_kept():
    stream = deque([(10, 0, 0, Command(Cmd.RD, col=0x10)), (10, 0, 2, Command(Cmd.ACT, row=3))])
    rcd, device, _ = run(stream, 6, [(on_command(kind=Cmd.ACT), False)], 200)
    assert rcd.errors == []
    assert [t for t, _ in device[0]][0] == 40
    check_device(stream, device)


@pytest.mark.parametrize("fault, text", [
    ("window_by_cycle", "before the first copy"),
    ("duplicate", "before the first copy"),
    ("lose_stop", "never"),
    ("phase", "phase changed"),
    ("interleave", "during the replay|before the first copy"),
])
def test_broken_replays_are_reported(fault, text):
    stream = command_stream(3, 200, density=0.9)
    picks = [(on_command(kind=Cmd.ACT, phase=2, after=200), False)]
    rcd, _, _ = run(stream, 6, picks, 400, fault=fault)
    assert any(re.search(text, error) for error in rcd.errors), rcd.errors


def test_persistent_fault_stops_the_block():
    stream = command_stream(4, 200)
    rcd, _, controller = run(stream, 8, [(persistent(after=100), True)], 400, fail_after=3)
    assert controller.failed
    assert len(rcd.events) == 3
    assert rcd.errors == []


def test_alert_lands_on_the_right_phase():
    seen = []
    rcd = RcdModel(7, drive=seen.append)
    rcd.add_fault(at_index(0))
    rcd.filter(10, [(0, 2, Command(Cmd.ACT, row=1))])
    rcd.end_cycle(10)
    rcd.end_cycle(11)
    # Bad command at tCK 42, ALERT at tCK 49: cycle 12 phase 1
    assert seen == [0xF, 0xF, 0xF & ~0b0010]


def test_clear_word_without_error_is_reported():
    rcd = RcdModel(7)
    rcd.filter(3, [(0, 2, Command(Cmd.MRW, **CLEAR_WORD))])
    assert any("without a parity error" in error for error in rcd.errors)

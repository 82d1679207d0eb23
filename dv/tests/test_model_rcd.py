"""Self-tests of the RCD model against a controller that follows the replay rules."""

import random
import re
from collections import deque

import pytest

from mdc_tb.ddr5 import PHASES, Cmd, Command
from mdc_tb.rcd import ALERT_INPUT_CYCLES, RcdModel, at_index, at_random, on_command, persistent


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
    """Issues a command stream and replays it after an ALERT by the rules of the specification.

    A fault name breaks one rule, so the RCD model must report it.
    """

    def __init__(self, stream, latency, gap=1, limit=4, clear=(1, 1), fault=None):
        self.pending = deque(stream)
        self.latency = latency
        self.gap = gap
        self.limit = max(1, limit)
        self.clear = clear
        self.fault = fault
        self.replay = deque()
        self.record = []
        self.alert_cycle = None
        self.bad_t = None
        self.consecutive = 0
        self.clear_after = None
        self.acknowledge = max((latency + 3) // PHASES + 2 + ALERT_INPUT_CYCLES, 0)
        self.failed = False
        self.interleaved = False
        self.last_low = False
        self.hidden = 0

    def take_alert(self, cycle, mask):
        """Act on the falling edge of dfi_alert_n in this cycle, if there is one."""
        edges = mask & ~((mask << 1) | int(self.last_low)) & 0xF
        self.last_low = bool(mask & 0x8)
        if not edges or self.failed:
            return
        phase = (edges & -edges).bit_length() - 1
        self.bad_t = PHASES * cycle + phase - self.latency
        seen = cycle + ALERT_INPUT_CYCLES
        if self.clear_after is not None and seen > self.clear_after:
            self.consecutive = 0
        if self.consecutive + 1 >= self.limit:
            self.failed = True
            return
        self.consecutive += 1
        shift = seen + 2 + self.gap - self.bad_t // PHASES
        self.clear_after = seen + shift + self.acknowledge
        self.alert_cycle = seen

    def scheduled(self, cycle):
        """What the replay or the schedulers issue in a cycle."""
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
        if not self.replay and not replayed:
            while self.pending and self.pending[0][0] == cycle:
                _, subch, phase, command = self.pending.popleft()
                out.append((subch, phase, command))
        return out

    def issue(self, cycle):
        """Commands shown on the DFI in one cycle as [(subch, phase, Command)]."""
        if self.failed:
            return []
        if self.alert_cycle is not None and cycle == self.alert_cycle + 1:
            # Issued but not shown
            for subch, phase, command in self.scheduled(cycle):
                self.record.append((PHASES * cycle + phase, subch, command))
                self.hidden += 1
            return []
        if self.alert_cycle is not None and cycle == self.alert_cycle + 2:
            self.start_replay(cycle)
            word = Command(Cmd.MRW, rank=0, mr_rcd=True, mr_addr=self.clear[0], mr_data=self.clear[1])
            return [(0, 2, word), (1, 2, word)]
        if self.alert_cycle is not None and self.alert_cycle < cycle < self.alert_cycle + 2 + self.gap:
            return []
        out = self.scheduled(cycle)
        for subch, phase, command in out:
            self.record.append((PHASES * cycle + phase, subch, command))
        return out

    def start_replay(self, cycle):
        start = self.bad_t
        if self.fault == "window_by_cycle":
            start = self.bad_t - self.bad_t % PHASES
        if self.fault == "duplicate":
            start = max(t for t, _, _ in self.record if t < self.bad_t)
        window = [(t, subch, command) for t, subch, command in self.record if t >= start]
        if self.fault == "lose_stop":
            window = [entry for entry in window if entry[0] < PHASES * self.alert_cycle]
        shift = PHASES * (cycle + self.gap - self.bad_t // PHASES)
        if self.fault == "phase":
            shift += 2
        later = [(t + shift, subch, command) for t, subch, command in self.replay]
        self.replay = deque([(t + shift, subch, command) for t, subch, command in window] + later)

        # The schedulers resume S cycles later and issue nothing in the cycle after that
        resumed = deque()
        for entry_cycle, subch, phase, command in self.pending:
            delay = shift // PHASES + (0 if entry_cycle <= cycle or self.fault == "no_gap" else 1)
            resumed.append((entry_cycle + delay, subch, phase, command))
        self.pending = resumed
        self.record = [entry for entry in self.record if entry[0] < start]
        self.alert_cycle = None
        self.resume_from = cycle + self.gap

def run(stream, latency, picks, cycles, limit=4, **options):
    """Run the controller and the RCD model; return the model, the device stream and the controller."""
    alert = {"mask": 0}
    rcd = RcdModel(latency, drive=lambda value: alert.__setitem__("mask", ~value & 0xF), limit=limit)
    for pick, repeat in picks:
        rcd.add_fault(pick, repeat)
    controller = ReplayController(stream, latency, limit=limit, **options)
    device = {0: [], 1: []}
    for cycle in range(cycles):
        commands = controller.issue(cycle)
        for subch, phase, command in rcd.filter(cycle, commands):
            device[subch].append((PHASES * cycle + phase, command))
        rcd.drive_cycle(cycle)
        controller.take_alert(cycle, alert["mask"])
        rcd.end_cycle(cycle)
    rcd.check_done()
    assert rcd.failed == controller.failed
    return rcd, device, controller


def intended(stream):
    return {s: [command for _, subch, _, command in stream if subch == s] for s in range(2)}


def check_device(stream, device):
    wanted = intended(stream)
    for subch in range(2):
        got = [command for _, command in device[subch]]
        assert got == wanted[subch], f"sub-channel {subch} received another stream"


@pytest.mark.parametrize("latency", [1, 2, 5, 8, 13, 26, 63, 64])
def test_one_alert_replays_exactly(latency):
    stream = command_stream(1, 200)
    rcd, device, controller = run(stream, latency, [(at_index(40), False)], 400)
    assert rcd.errors == []
    check_device(stream, device)
    assert len(rcd.events) == 1
    event = rcd.events[0]
    assert event.resume_cycles == 2 + ALERT_INPUT_CYCLES + 1
    assert event.replayed == event.window + controller.hidden


def test_wide_alert_pulse_acts_once():
    stream = command_stream(2, 200)
    alert = {"mask": 0}
    rcd = RcdModel(11, drive=lambda value: alert.__setitem__("mask", ~value & 0xF), alert_width=6)
    rcd.add_fault(at_index(30))
    controller = ReplayController(stream, 11)
    for cycle in range(400):
        rcd.filter(cycle, controller.issue(cycle))
        rcd.drive_cycle(cycle)
        controller.take_alert(cycle, alert["mask"])
        rcd.end_cycle(cycle)
    rcd.check_done()
    assert rcd.errors == [] and len(rcd.events) == 1


@pytest.mark.parametrize("wait, fails", [(0, True), (40, False)])
def test_consecutive_count_clears_at_acknowledgement(wait, fails):
    """An ALERT on a new command before the replay's acknowledgement counts as consecutive."""
    stream = command_stream(5, 300, density=0.9)
    state = {}

    def after_replay(seen):
        if not rcd_box[0].events:
            return False
        event = rcd_box[0].events[0]
        if event.last_copy is None or seen.copy or seen.t <= event.last_copy:
            return False
        state.setdefault("first", seen.t)
        return seen.t >= state["first"] + PHASES * wait

    rcd_box = []
    alert = {"mask": 0}
    rcd = RcdModel(12, drive=lambda value: alert.__setitem__("mask", ~value & 0xF), limit=2)
    rcd_box.append(rcd)
    rcd.add_fault(at_index(50))
    rcd.add_fault(on_command(match=after_replay))
    controller = ReplayController(stream, 12, limit=2)
    for cycle in range(600):
        rcd.filter(cycle, controller.issue(cycle))
        rcd.drive_cycle(cycle)
        controller.take_alert(cycle, alert["mask"])
        rcd.end_cycle(cycle)
    rcd.check_done()
    assert rcd.errors == []
    assert len(rcd.events) == 2
    assert controller.failed == fails and rcd.failed == fails


@pytest.mark.parametrize("seed", range(6))
def test_random_alerts_and_alerts_during_replay(seed):
    stream = command_stream(10 + seed, 400, density=0.8)
    picks = [(at_random(seed, 0.03, limit=12), True), (on_command(copy=True, skip=3), False)]
    rcd, device, _ = run(stream, 9 + seed, picks, 1200, limit=15)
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
    ("phase", "expected S = F - cB"),
    ("interleave", "during the replay|before the first copy"),
    ("no_gap", "carries no new command"),
])
def test_broken_replays_are_reported(fault, text):
    stream = command_stream(3, 200, density=0.9)
    picks = [(on_command(kind=Cmd.ACT, phase=2, after=200), False)]
    rcd, _, _ = run(stream, 6, picks, 400, fault=fault)
    assert any(re.search(text, error) for error in rcd.errors), rcd.errors


def test_persistent_fault_stops_the_block():
    stream = command_stream(4, 200)
    rcd, _, controller = run(stream, 8, [(persistent(after=100), True)], 400, limit=3)
    assert controller.failed
    assert len(rcd.events) == 3
    assert rcd.errors == []


def test_alert_lands_on_the_right_phase():
    seen = []
    rcd = RcdModel(7, drive=seen.append)
    rcd.add_fault(at_index(0))
    rcd.filter(10, [(0, 2, Command(Cmd.ACT, row=1))])
    for cycle in (10, 11, 12, 13):
        rcd.drive_cycle(cycle)
    # Bad command at tCK 42, ALERT at tCK 49: cycle 12 phase 1
    assert seen == [0xF, 0xF, 0xF, 0xF & ~0b0010, 0xF]


def test_clear_word_without_error_is_reported():
    rcd = RcdModel(7)
    rcd.filter(3, [(0, 2, Command(Cmd.MRW, mr_rcd=True, mr_addr=1, mr_data=1))])
    assert any("without a parity error" in error for error in rcd.errors)


def test_other_control_words_pass():
    rcd = RcdModel(7)
    word = Command(Cmd.MRW, rank=1, mr_rcd=True, mr_addr=0x12, mr_data=0x34)
    assert rcd.filter(3, [(1, 2, word)]) == [(1, 2, word)]
    assert rcd.errors == []

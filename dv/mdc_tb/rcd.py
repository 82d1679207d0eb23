"""RCD model with command-address parity errors."""

import random
from collections import deque
from dataclasses import dataclass, field

from .ddr5 import BURST_PHASES, PHASES, Cmd, Command

SUBCH = 2

# The clear control word as the specification defines it
CLEAR_WORD = {"mr_rcd": True, "mr_addr": 0x00, "mr_data": 0x00}


@dataclass
class Seen:
    """One command at the DFI as the parity check sees it."""

    index: int
    subch: int
    t: int
    command: Command
    copy: bool

    @property
    def phase(self):
        return self.t % PHASES


@dataclass
class Owed:
    """A command the device must still receive, at its time on the original timeline."""

    virtual: int
    subch: int
    command: Command
    first: int


@dataclass
class AlertEvent:
    bad: int
    alert: int
    bad_subch: int
    bad_kind: str
    during_replay: bool
    window: int = 0
    clear: object = None
    first_copy: object = None
    last_copy: object = None
    shift: object = None

    @property
    def resume_cycles(self):
        if self.first_copy is None:
            return None
        return self.first_copy // PHASES - self.alert // PHASES


# Fault pickers: each is called with a Seen and returns True for a parity error
def at_index(index):
    """The command with this number at the DFI, counted from 0 over both sub-channels."""
    return lambda seen: seen.index == index


def on_command(kind=None, subch=None, phase=None, after=0, copy=None, skip=0, match=None):
    """The first command, past skip matches, that fits every given condition."""
    state = {"skip": skip}

    def pick(seen):
        if kind is not None and seen.command.kind not in (kind if isinstance(kind, tuple) else (kind,)):
            return False
        if subch is not None and seen.subch != subch:
            return False
        if phase is not None and seen.phase != phase:
            return False
        if seen.t < after or (copy is not None and seen.copy != copy):
            return False
        if match is not None and not match(seen):
            return False
        if state["skip"]:
            state["skip"] -= 1
            return False
        return True

    return pick


def at_random(seed, rate, limit=None, after=0, min_gap=0):
    """Commands picked at random with the given probability, at most limit of them."""
    rng = random.Random(seed)
    state = {"count": 0, "last": None}

    def pick(seen):
        if seen.t < after or (limit is not None and state["count"] >= limit):
            return False
        if state["last"] is not None and seen.t - state["last"] < min_gap:
            return False
        if rng.random() >= rate:
            return False
        state["count"] += 1
        state["last"] = seen.t
        return True

    return pick


def persistent(after=0):
    """Every command from tCK after on, the clear word excepted."""
    return lambda seen: seen.t >= after


def is_clear_word(command):
    return command.kind == Cmd.MRW and all(getattr(command, name) == value for name, value in CLEAR_WORD.items())


def describe(subch, t, command):
    fields = ", ".join(
        f"{name} {getattr(command, name):#x}" for name in ("rank", "bg", "bank", "row", "col") if getattr(command, name)
    )
    extra = " ap" if command.ap else ""
    return f"{'AB'[subch]} {command.kind.name} tCK {t} ({fields or 'no fields'}{extra})"


class RcdModel:
    """Drops commands after a parity error until the clear word and checks the replay against them."""

    def __init__(self, latency, timing=None, log=None, drive=None, alert_width=1):
        self.latency = latency
        self.timing = timing
        self.log = log
        self.drive = drive
        self.alert_width = alert_width
        self.faults = []
        self.errors = []
        self.events = []
        self.failed = False
        self.reset()

    # Setup
    def add_fault(self, picker, repeat=False):
        self.faults.append([picker, repeat])

    def clear_faults(self):
        self.faults = []

    def reset(self):
        """Reset of the DIMM: the parity error state and every owed command are lost."""
        self.index = 0
        self.discarding = False
        self.owed = deque()
        self.pointer = 0
        self.shift = 0
        self.shift_known = True
        self.event = None
        self.alerts = {}
        self.discarded_data = [dict(), dict()]
        self.passed = []
        self.discarded = []
        self.failed = False
        self.last_cycle = None
        if self.drive is not None:
            self.drive((1 << PHASES) - 1)

    def error(self, t, text):
        message = f"RCD tCK {t}: {text}"
        self.errors.append(message)
        if self.log is not None and len(self.errors) <= 20:
            self.log.error(message)

    # State seen by tests
    @property
    def replaying(self):
        return bool(self.owed) or self.discarding

    def expect_failed(self):
        """The block has stopped after a failed replay, so owed commands never come."""
        self.failed = True

    # Per-cycle work
    def filter(self, cycle, commands):
        """Take one cycle of DFI commands [(subch, phase, Command)] and return those that reach the device."""
        self.last_cycle = cycle
        passed = []
        for phase in range(PHASES):
            here = [(subch, command) for subch, p, command in commands if p == phase]
            if here:
                here.sort(key=lambda item: item[0])
                passed.extend((subch, phase, command) for subch, command in self.phase(PHASES * cycle + phase, here))
        return passed

    def end_cycle(self, cycle):
        """Check for skipped copies and drive the ALERT of the next cycle."""
        self.check_lost(PHASES * cycle + PHASES)
        self.expire(PHASES * cycle)
        for label in list(self.alerts):
            if label <= cycle:
                self.error(PHASES * label, f"ALERT for cycle {label} was due before the model could drive it")
                del self.alerts[label]
        mask = self.alerts.pop(cycle + 1, 0)
        if self.drive is not None:
            self.drive(((1 << PHASES) - 1) & ~mask)

    def phase(self, t, here):
        """One DFI phase of both sub-channels."""
        clear = [(subch, command) for subch, command in here if is_clear_word(command)]
        others = [(subch, command) for subch, command in here if not is_clear_word(command)]
        seen = [self.classify(t, subch, command) for subch, command in others]

        # Drop everything while a parity error is held
        if self.discarding:
            for entry in seen:
                self.discard(entry)
            if clear:
                self.end_discard(t, clear)
            return []
        if clear:
            self.error(t, f"clear control word on {'AB'[clear[0][0]]} without a parity error held")

        # Check parity
        bad = None
        for entry in seen:
            if self.parity_error(entry):
                bad = entry
                break
        if bad is not None:
            self.start_discard(t, bad)
            for entry in seen:
                self.discard(entry)
            return []

        # Pass the phase to the device
        for entry in seen:
            self.deliver(entry)
        return [(entry.subch, entry.command) for entry in seen]

    def classify(self, t, subch, command):
        """Number a DFI command and decide whether it is a copy of an owed command."""
        index = self.index
        self.index += 1
        copy = False
        if self.owed and self.pointer < len(self.owed) and not self.failed:
            expected = self.owed[self.pointer]
            if not self.shift_known and (subch != expected.subch or command != expected.command):
                self.error(t, f"{describe(subch, t, command)} issued after the clear word, before the first copy, "
                              f"which is {describe(expected.subch, expected.first, expected.command)}")
                return Seen(index, subch, t, command, False)
            if not self.shift_known:
                self.shift = t - expected.virtual
                self.shift_known = True
                if self.event is not None:
                    self.event.first_copy = t
                    self.event.shift = self.shift
                if self.shift % PHASES:
                    self.error(t, f"replay moved {describe(subch, t, command)} by {self.shift} tCK, "
                                  f"not a whole number of cycles, so its phase changed")
            due = expected.virtual + self.shift
            while not self.discarding and self.pointer == 0 and due < t and len(self.owed) > 1:
                self.report_lost(self.owed.popleft())
                expected = self.owed[0]
                due = expected.virtual + self.shift
            if t == due and subch == expected.subch and command == expected.command:
                copy = True
                self.pointer += 1
            elif t < due:
                self.error(t, f"{describe(subch, t, command)} issued during the replay, before the copy of "
                              f"{describe(expected.subch, due, expected.command)}")
            else:
                self.error(t, f"{describe(subch, t, command)} seen where the replay owes "
                              f"{describe(expected.subch, due, expected.command)}")
            if copy and self.event is not None:
                self.event.last_copy = t
        return Seen(index, subch, t, command, copy)

    def parity_error(self, entry):
        for fault in self.faults:
            picker, repeat = fault
            if picker(entry):
                if not repeat:
                    self.faults.remove(fault)
                return True
        return False

    def start_discard(self, t, bad):
        during = bool(self.owed)
        self.discarding = True
        alert = t + self.latency
        for offset in range(self.alert_width):
            label, phase = divmod(alert + offset, PHASES)
            self.alerts[label] = self.alerts.get(label, 0) | (1 << phase)
        self.event = AlertEvent(t, alert, bad.subch, bad.command.kind.name, during)
        self.events.append(self.event)
        if self.log is not None:
            self.log.info("RCD: parity error on %s, ALERT at tCK %d", describe(bad.subch, t, bad.command), alert)

    def discard(self, entry):
        self.discarded.append((entry.subch, entry.t, entry.command))
        if self.event is not None:
            self.event.window += 1
        if not entry.copy:
            self.owed.append(Owed(entry.t - self.shift, entry.subch, entry.command, entry.t))
            self.pointer = len(self.owed)
        kind = entry.command.kind
        if kind in (Cmd.RD, Cmd.WR) and self.timing is not None:
            start = entry.t + (self.timing.CL if kind == Cmd.RD else self.timing.CWL)
            for offset in range(BURST_PHASES):
                self.discarded_data[entry.subch][start + offset] = kind.name

    def end_discard(self, t, clear):
        self.discarding = False
        self.pointer = 0
        self.shift_known = False
        if self.event is not None:
            self.event.clear = t
        if len(clear) > 1:
            self.error(t, "clear control word on both sub-channels in one phase")
        if self.log is not None:
            self.log.info("RCD: clear word at tCK %d, %d commands owed", t, len(self.owed))

    def deliver(self, entry):
        self.passed.append((entry.subch, entry.t, entry.command))
        if entry.copy:
            self.owed.popleft()
            self.pointer -= 1
            if not self.owed and self.log is not None and self.event is not None:
                self.log.info("RCD: replay complete at tCK %d, %d tCK after the original", entry.t, self.shift)

    def check_lost(self, t_end):
        """A copy whose due phase has passed without it is lost or out of place."""
        if self.discarding or self.failed or not self.owed or not self.shift_known:
            return
        while self.owed and self.pointer == 0 and self.owed[0].virtual + self.shift < t_end:
            self.report_lost(self.owed.popleft())

    def report_lost(self, lost):
        due = lost.virtual + self.shift
        self.error(due, f"replay never issued {describe(lost.subch, due, lost.command)}, "
                        f"first issued at tCK {lost.first}")

    def expire(self, t):
        for table in self.discarded_data:
            for key in [key for key in table if key < t - BURST_PHASES]:
                del table[key]

    # Data phases of discarded column commands, which the DFI still carries
    def discarded_phases(self, subch, first, kind):
        mask = 0
        for offset in range(PHASES):
            if self.discarded_data[subch].get(first + offset) == kind:
                mask |= 1 << offset
        return mask

    # End of test
    def check_done(self):
        """Every owed command has reached the device, unless the block has failed."""
        if self.failed:
            return
        if self.discarding:
            self.error(self.events[-1].bad if self.events else 0, "parity error still held at the end, no clear word")
        for owed in self.owed:
            self.error(owed.first, f"{describe(owed.subch, owed.first, owed.command)} was discarded "
                                   f"and never reached the device")

    def summary(self):
        resumes = [event.resume_cycles for event in self.events if event.resume_cycles is not None]
        worst = max(resumes) if resumes else None
        return f"{len(self.events)} ALERTs, {len(self.discarded)} commands discarded, worst resume {worst} cycles"


def fit(env, latency, alert_width=1):
    """Place an RCD model between the block's DFI commands and the device model."""
    dut = env.dut

    def drive(value):
        dut.dfi_alert_n.value = value

    rcd = RcdModel(latency, env.phy.dimm.timing, env.log, drive=drive, alert_width=alert_width)
    env.phy.rcd = rcd
    return rcd

"""RCD model with command-address parity errors."""

import random
from collections import deque
from dataclasses import dataclass

from .ddr5 import BURST_PHASES, PHASES, Cmd, Command

ALL_HIGH = (1 << PHASES) - 1
CLEAR_PHASE = 2
# The block registers dfi_alert_n, so it acts on an edge one cycle after the edge's cycle
ALERT_INPUT_CYCLES = 1


def cdiv(value):
    return -(-value // PHASES)


@dataclass
class Seen:
    """One command at the DFI as the parity check sees it."""

    index: int
    subch: int
    t: int
    command: Command
    copy: bool
    partners: tuple = ()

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
    consecutive: int
    fails: bool
    gap: int
    window: int = 0
    clear: object = None
    first_copy: object = None
    last_copy: object = None
    shift: object = None
    interrupted: bool = False
    replayed: int = 0

    @property
    def edge_cycle(self):
        """Cycle of the falling edge at the block's input."""
        return self.alert // PHASES

    @property
    def alert_cycle(self):
        """Cycle A, in which the block sees the edge after its input register."""
        return self.edge_cycle + ALERT_INPUT_CYCLES

    @property
    def bad_cycle(self):
        return self.bad // PHASES

    @property
    def replay_cycle(self):
        """Cycle F of the first replayed command."""
        return self.alert_cycle + 2 + self.gap

    @property
    def cycle_shift(self):
        """Shift S in cycles between a discarded command and its copy."""
        return self.replay_cycle - self.bad_cycle

    @property
    def resume_cycles(self):
        if self.first_copy is None:
            return None
        return self.first_copy // PHASES - self.edge_cycle


# Fault pickers: each is called with a Seen and returns True for a parity error
def at_index(index):
    """The command with this number at the DFI, counted from 0 over both sub-channels."""
    return lambda seen: seen.index == index


def on_command(kind=None, subch=None, phase=None, after=0, copy=None, skip=0, match=None):
    """The first command, past skip matches, that fits every given condition."""
    state = {"skip": skip}
    kinds = None if kind is None else (kind if isinstance(kind, tuple) else (kind,))

    def pick(seen):
        if kinds is not None and seen.command.kind not in kinds:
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


def at_random(seed, rate, limit=None, after=0, min_gap=0, kind=None):
    """Commands picked at random with the given probability, at most limit of them."""
    rng = random.Random(seed)
    state = {"count": 0, "last": None}
    kinds = None if kind is None else (kind if isinstance(kind, tuple) else (kind,))

    def pick(seen):
        if seen.t < after or (limit is not None and state["count"] >= limit):
            return False
        if kinds is not None and seen.command.kind not in kinds:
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


def describe(subch, t, command):
    names = ("rank", "bg", "bank", "row", "col", "mr_addr", "mr_data")
    fields = ", ".join(f"{name} {getattr(command, name):#x}" for name in names if getattr(command, name))
    extra = " ap" if command.ap else ""
    return f"{'AB'[subch]} {command.kind.name} tCK {t} ({fields or 'no fields'}{extra})"


class RcdModel:
    """Drops commands after a parity error until the clear word and checks the replay against them.

    The replay is checked against the rules of the specification: NOP from the cycle after the ALERT,
    the clear word on both sub-channels in phase 2 two cycles after it, the copies from cycle F on with
    one shift, the consecutive-ALERT count and the stop after a failed replay.
    """

    def __init__(self, latency, timing=None, log=None, drive=None, alert_width=1, limit=4,
                 clear_address=1, clear_data=1, on_fail=None):
        self.latency = latency
        self.on_fail = on_fail
        self.timing = timing
        self.log = log
        self.drive = drive
        self.alert_width = alert_width
        self.limit = limit
        self.clear_address = clear_address
        self.clear_data = clear_data
        self.faults = []
        self.errors = []
        self.events = []
        self.reset()

    # Setup
    def configure(self, latency=None, limit=None, clear_address=None, clear_data=None):
        for name, value in (("latency", latency), ("limit", limit), ("clear_address", clear_address),
                            ("clear_data", clear_data)):
            if value is not None:
                setattr(self, name, value)

    def add_fault(self, picker, repeat=False):
        self.faults.append([picker, repeat])

    def clear_faults(self):
        self.faults = []

    def reset(self):
        """Reset of the DIMM and the block: the parity error state and every owed command are lost."""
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
        self.history = []
        self.failed_at = None
        self.consecutive = 0
        self.count_clear_after = None
        self.epoch_events = len(self.events)
        if self.drive is not None:
            self.drive(ALL_HIGH)

    def error(self, t, text):
        message = f"RCD tCK {t}: {text}"
        self.errors.append(message)
        if self.log is not None and len(self.errors) <= 20:
            self.log.error(message)

    # Rules of the specification
    @property
    def gap(self):
        """G, cycles between the clear word's cycle and the first replayed command."""
        return max(1, cdiv(abs(self.timing.CL - self.timing.CWL))) if self.timing is not None else 1

    @property
    def acknowledge_cycles(self):
        """K, cycles after its last appearance at which a command is acknowledged."""
        cwl = self.timing.CWL if self.timing is not None else 0
        return max((self.latency + 3) // PHASES + 2 + ALERT_INPUT_CYCLES, cwl // PHASES)

    @property
    def effective_limit(self):
        return max(1, self.limit)

    def expected_consecutive(self, cycle):
        """REPLAY_STATUS.CONSECUTIVE in a cycle with no ALERT near it."""
        if self.count_clear_after is not None and cycle > self.count_clear_after + 1:
            return 0
        return self.consecutive

    # State seen by tests
    @property
    def failed(self):
        return self.failed_at is not None

    @property
    def replaying(self):
        return not self.failed and (bool(self.owed) or self.discarding)

    def epoch(self):
        """ALERT events since the last reset."""
        return self.events[self.epoch_events:]

    # Per-cycle work
    def filter(self, cycle, commands):
        """Take one cycle of DFI commands [(subch, phase, Command)] and return those that reach the device."""
        passed = []
        for phase in range(PHASES):
            here = [(subch, command) for subch, p, command in commands if p == phase]
            if here:
                here.sort(key=lambda item: item[0])
                passed.extend((subch, phase, command) for subch, command in self.phase(PHASES * cycle + phase, here))
        return passed

    def drive_cycle(self, cycle):
        """Drive dfi_alert_n for this cycle, before the edge that samples it."""
        for label in [label for label in self.alerts if label < cycle]:
            self.error(PHASES * label, f"ALERT for cycle {label} was due before the model could drive it")
            del self.alerts[label]
        mask = self.alerts.pop(cycle, 0)
        if self.drive is not None:
            self.drive(ALL_HIGH & ~mask)

    def end_cycle(self, cycle):
        """Check for copies that are overdue once the cycle has passed."""
        self.check_lost(PHASES * cycle + PHASES)
        self.expire(PHASES * cycle)

    def phase(self, t, here):
        """One DFI phase of both sub-channels."""
        # Keep only the clear word in the RCD, other control words pass like any command
        words = [(subch, command) for subch, command in here if self.is_clear_word(command)]
        others = [(subch, command) for subch, command in here if not self.is_clear_word(command)]
        seen = [self.classify(t, subch, command) for subch, command in others]
        for entry in seen:
            entry.partners = tuple(other for other in seen if other is not entry)

        for subch, command in words:
            self.history.append((t, subch, command, "clear word"))

        # Nothing may follow a failed replay
        if self.failed and t // PHASES > self.failed_at:
            for subch, command in here:
                self.error(t, f"{describe(subch, t, command)} shown after the replay failed at cycle "
                              f"{self.failed_at}; every phase must carry NOP until reset")
            for entry in seen:
                self.discard(entry)
            return []

        # Drop everything while a parity error is held
        if self.discarding:
            for entry in seen:
                if entry.t // PHASES > self.event.alert_cycle:
                    self.error(t, f"{describe(entry.subch, t, entry.command)} shown after the ALERT of cycle "
                                  f"{self.event.alert_cycle}; the DFI must carry NOP from the next cycle until "
                                  f"the clear word")
                self.discard(entry)
            if words:
                self.take_words(t, words)
            return []
        for subch, command in words:
            self.error(t, f"clear word {describe(subch, t, command)} without a parity error held")

        # Check parity
        bad = next((entry for entry in seen if self.parity_error(entry)), None)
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
            if not self.shift_known:
                if subch != expected.subch or command != expected.command:
                    self.error(t, f"{describe(subch, t, command)} issued after the clear word, before the first "
                                  f"copy, which is {describe(expected.subch, expected.first, expected.command)}")
                    return Seen(index, subch, t, command, False)
                self.start_copies(t, expected)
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
        event = self.event
        if event is not None and event.first_copy is not None and not event.interrupted:
            if event.replay_cycle <= t // PHASES <= event.alert_cycle + 1 + event.cycle_shift:
                event.replayed += 1
                event.last_copy = t
            if not copy and not self.discarding and event.replay_cycle <= t // PHASES <= \
                    event.alert_cycle + event.cycle_shift:
                self.error(t, f"{describe(subch, t, command)} is not a copy, but cycles F to A + S = "
                              f"{event.alert_cycle + event.cycle_shift} carry only the copies of shown commands")
            if not copy and not event.during_replay and not self.discarding and \
                    t // PHASES == event.alert_cycle + 3 + event.cycle_shift:
                self.error(t, f"{describe(subch, t, command)} in cycle A + 3 + S, the cycle after the schedulers "
                              f"resume, which carries no new command")
        return Seen(index, subch, t, command, copy)

    def start_copies(self, t, expected):
        """The first copy after a clear word fixes the shift, which the specification gives."""
        event = self.event
        step = t - (expected.virtual + self.shift)
        self.shift = t - expected.virtual
        self.shift_known = True
        event.first_copy = t
        event.shift = step
        if t // PHASES != event.replay_cycle:
            self.error(t, f"first replayed command in cycle {t // PHASES}, expected cycle "
                          f"F = A + 2 + G = {event.alert_cycle} + 2 + {event.gap} = {event.replay_cycle}")
        if step != PHASES * event.cycle_shift:
            self.error(t, f"replay moved {describe(expected.subch, t, expected.command)} by {step} tCK, expected "
                          f"S = F - cB = {event.cycle_shift} cycles")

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
        if self.event is not None and self.event.first_copy is not None:
            self.event.interrupted = self.event.interrupted or t // PHASES <= self.event.alert_cycle + 1 + \
                self.event.cycle_shift
        self.discarding = True
        alert = t + self.latency
        for offset in range(self.alert_width):
            label, phase = divmod(alert + offset, PHASES)
            self.alerts[label] = self.alerts.get(label, 0) | (1 << phase)

        # Count consecutive ALERTs and decide whether this one fails the replay
        alert_cycle = alert // PHASES + ALERT_INPUT_CYCLES
        if self.count_clear_after is not None and alert_cycle > self.count_clear_after:
            self.consecutive = 0
        before = self.consecutive
        fails = self.consecutive + 1 >= self.effective_limit
        self.event = AlertEvent(t, alert, bad.subch, bad.command.kind.name, during, before, fails, self.gap)
        self.events.append(self.event)
        if fails:
            self.failed_at = alert_cycle
            if self.on_fail is not None:
                self.on_fail()
        else:
            self.consecutive += 1
            self.count_clear_after = alert_cycle + self.event.cycle_shift + self.acknowledge_cycles
        if self.log is not None:
            self.log.info("RCD: parity error on %s, ALERT at tCK %d (cycle %d phase %d), %d consecutive before it%s",
                          describe(bad.subch, t, bad.command), alert, alert_cycle, alert % PHASES, before,
                          ", the replay fails" if fails else "")

    def discard(self, entry):
        self.discarded.append((entry.subch, entry.t, entry.command))
        self.history.append((entry.t, entry.subch, entry.command, "discarded copy" if entry.copy else "discarded"))
        if self.event is not None:
            self.event.window += 1
        if not entry.copy:
            self.owed.append(Owed(entry.t - self.shift, entry.subch, entry.command, entry.t))
            self.pointer = len(self.owed)

        # The DFI still carries the data enables of a discarded command that was shown
        kind = entry.command.kind
        if kind in (Cmd.RD, Cmd.WR) and self.timing is not None:
            start = entry.t + (self.timing.CL if kind == Cmd.RD else self.timing.CWL)
            for offset in range(BURST_PHASES):
                self.discarded_data[entry.subch][start + offset] = kind.name

    def take_words(self, t, words):
        event = self.event
        clear = [subch for subch, _ in words]
        expected = PHASES * (event.alert_cycle + 2) + CLEAR_PHASE
        if t != expected:
            self.error(t, f"clear word at tCK {t}, expected phase 2 of cycle A + 2 = {event.alert_cycle + 2} "
                          f"(tCK {expected})")
        if sorted(clear) != [0, 1]:
            self.error(t, f"clear word on sub-channel {'AB'[clear[0]]} only, expected both in one phase")
        self.discarding = False
        self.pointer = 0
        self.shift_known = False
        event.clear = t
        if self.log is not None:
            self.log.info("RCD: clear word at tCK %d, %d commands owed", t, len(self.owed))

    def is_clear_word(self, command):
        wanted = Command(Cmd.MRW, rank=0, mr_rcd=True, mr_addr=self.clear_address, mr_data=self.clear_data)
        return command == wanted

    def deliver(self, entry):
        self.passed.append((entry.subch, entry.t, entry.command))
        self.history.append((entry.t, entry.subch, entry.command, "copy" if entry.copy else "passed"))
        if entry.copy:
            self.owed.popleft()
            self.pointer -= 1
            if not self.owed and self.log is not None and self.event is not None:
                self.log.info("RCD: last owed copy at tCK %d, %d tCK after its discarded issue", entry.t,
                              self.event.shift)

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

    def discarded_phases(self, subch, first, kind):
        """Mask of the phases first to first + 3 that carry data of a discarded command of this kind."""
        mask = 0
        for offset in range(PHASES):
            if self.discarded_data[subch].get(first + offset) == kind:
                mask |= 1 << offset
        return mask

    def check_data_bus(self, subch, first, device_writes, device_reads):
        """Data of a command that reached the device never shares a phase with data of a discarded one."""
        discarded = self.discarded_phases(subch, first, "WR") | self.discarded_phases(subch, first, "RD")
        clash = discarded & (device_writes | device_reads)
        if clash:
            self.error(first, f"sub-channel {'AB'[subch]}: data phases {clash:04b} (phase 3..0) of a delivered "
                              f"command meet the data of a discarded one")

    # End of test
    def check_done(self):
        """Every owed command has reached the device, unless the replay has failed."""
        if self.failed:
            return
        if self.discarding:
            self.error(self.event.bad, "parity error still held at the end, no clear word came")
        for owed in self.owed:
            self.error(owed.first, f"{describe(owed.subch, owed.first, owed.command)} was discarded "
                                   f"and never reached the device")

    def trace(self, first, last):
        """Lines of every DFI command from tCK first to last with what became of it."""
        lines = []
        for t, subch, command, fate in self.history:
            if first <= t <= last:
                lines.append(f"  cycle {t // PHASES} phase {t % PHASES}: {describe(subch, t, command)}, {fate}")
        for event in self.events:
            for name, value in (("bad command", event.bad), ("ALERT", event.alert), ("clear word", event.clear)):
                if value is not None and first <= value <= last:
                    lines.append(f"  cycle {value // PHASES} phase {value % PHASES}: {name} of the ALERT at cycle "
                                 f"{event.alert_cycle}")
        return sorted(lines, key=lambda line: tuple(int(x) for x in line.split(":")[0].split()[1::2]))

    def summary(self):
        resumes = [event.resume_cycles for event in self.events if event.resume_cycles is not None]
        worst = max(resumes) if resumes else None
        return (f"{len(self.events)} ALERTs, {len(self.discarded)} commands discarded, "
                f"{len(self.passed)} passed, worst resume {worst} cycles")


def fit(env, latency, alert_width=1, limit=4):
    """Place an RCD model between the block's DFI commands and the device model."""
    dut = env.dut

    def drive(value):
        dut.dfi_alert_n.value = value

    # Stop the refresh-debt check after a failed replay, because the block then issues nothing until reset
    def stop_refresh_check():
        env.phy.dimm.refresh_enable = False

    rcd = RcdModel(latency, env.phy.dimm.timing, env.log, drive=drive, alert_width=alert_width, limit=limit,
                   on_fail=stop_refresh_check)
    env.phy.fit_rcd(rcd)

    # Let the device model measure the activate limiter without the replay freezes
    for sub in env.phy.dimm.subch:
        sub.replay_shift = lambda: rcd.shift
    return rcd

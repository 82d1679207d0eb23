"""Cycle model of the ALERT replay rules of the interface specification."""

from dataclasses import dataclass, field

PHASES = 4
COL_PHASE = 0
ROW_PHASE = 2
MAX_LATENCY = 64

# Command kinds as coded on the DFI command interface
NOP, ACT, RD, WR, PRE, REFAB, MRW = 0, 1, 2, 3, 4, 7, 11

CMD_FIELDS = (("kind", 4), ("rank", 1), ("bg", 3), ("bank", 2), ("row", 18), ("col", 11), ("ap", 1),
              ("mr_rcd", 1), ("mr_addr", 8), ("mr_data", 8))
TAG_FIELDS = (("kind", 2), ("qidx", 6), ("port", 2), ("slot", 6), ("merge", 1), ("merge_idx", 3),
              ("retry", 1))


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


@dataclass
class Command:
    """One command of one slot, with the identity that the checks follow."""

    subch: int
    slot: str
    cmd: int
    tag: int = 0
    seq: int = -1
    clear: bool = False

    @property
    def phase(self):
        return COL_PHASE if self.slot == "col" else ROW_PHASE

    @property
    def kind(self):
        return unpack(CMD_FIELDS, self.cmd)["kind"]

    def key(self):
        return (self.subch, self.slot, self.cmd, self.tag)


@dataclass
class Expected:
    """What the specification predicts for one cycle."""

    shown: list = field(default_factory=list)
    freeze: bool = False
    failed: bool = False
    rollback: object = None


ALERT_INPUT_CYCLES = 1


def latency_of(value):
    return min(max(value, 1), MAX_LATENCY)


def gap_of(cl, cwl):
    return max(1, -(-abs(cl - cwl) // PHASES))


def ack_age_of(latency, cwl):
    return max((latency + 3) // PHASES + 2, cwl // PHASES)


class ReplayModel:
    """Predicts the DFI stream, the freeze and the failure from the scheduler's issue and ALERT."""

    def __init__(self, latency, limit, cl, cwl, clear_addr, clear_data):
        self.latency = latency_of(latency)
        self.limit = max(limit, 1)
        self.gap = gap_of(cl, cwl)
        # The block registers ALERT at its input, so it sees each edge one cycle late, and
        # the bad phase and the acknowledgement age count four more clocks from that cycle
        self.seen_latency = self.latency + ALERT_INPUT_CYCLES * PHASES
        self.ack_age = ack_age_of(self.seen_latency, cwl)
        self.clear_addr = clear_addr
        self.clear_data = clear_data
        self.pending = {}
        self.history = []
        self.resume = 0
        self.consecutive = 0
        self.done_at = None
        self.failed = False
        self.alert_prev = 1
        self.edge = None
        self.replays = 0

    def clear_word(self, subch):
        cmd = pack(CMD_FIELDS, {"kind": MRW, "mr_rcd": 1, "mr_addr": self.clear_addr,
                                "mr_data": self.clear_data})
        return Command(subch, "row", cmd, clear=True)

    def frozen(self, cycle):
        return cycle < self.resume

    def sample_alert(self, cycle, alert_n):
        """Find the first falling edge of the cycle; it takes effect in the next cycle."""
        self.edge = None
        before = self.alert_prev
        for phase in range(PHASES):
            level = (alert_n >> phase) & 1
            if before and not level and self.edge is None:
                self.edge = (cycle, phase)
            before = level
        self.alert_prev = (alert_n >> (PHASES - 1)) & 1

    def step(self, cycle, issued, edge):
        """Advance to the given cycle; issued holds the scheduler's commands when it is not frozen."""
        expected = Expected(freeze=self.frozen(cycle))
        if not expected.freeze:
            for command in issued:
                self.pending.setdefault(cycle, []).append(command)
        alerted = False
        if edge is not None and not self.failed:
            alerted = True
            self.take_alert(cycle, edge, expected)
        expected.failed = self.failed
        shown = self.pending.pop(cycle, [])
        if not self.failed:
            expected.shown = sorted(shown, key=lambda c: (c.phase, c.subch))
            for command in expected.shown:
                self.history.append((cycle, command))
        self.history = [(c, command) for c, command in self.history if c > cycle - 4 * MAX_LATENCY]
        if not alerted and self.done_at == cycle:
            self.consecutive = 0
            self.done_at = None
        return expected

    def take_alert(self, cycle, edge, expected):
        alert_cycle, alert_phase = edge
        # A failed replay runs its window hidden, so the freeze and the rollback stay
        failing = self.consecutive + 1 >= self.limit
        bad = PHASES * alert_cycle + alert_phase - self.seen_latency
        bad_cycle = bad // PHASES
        first = alert_cycle + 2 + self.gap
        shift = first - bad_cycle

        # Move the discarded commands, shown and not yet shown
        moved = {}
        kept = []
        discarded_reads = []
        for shown_cycle, command in self.history:
            if PHASES * shown_cycle + command.phase >= bad:
                moved.setdefault(shown_cycle + shift, []).append(command)
                if command.slot == "col" and command.kind == RD:
                    discarded_reads.append(shown_cycle)
            else:
                kept.append((shown_cycle, command))
        self.history = kept
        for pending_cycle, commands in self.pending.items():
            for command in commands:
                assert PHASES * pending_cycle + command.phase >= bad
                moved.setdefault(pending_cycle + shift, []).append(command)
        self.pending = moved
        self.resume = max(self.resume, cycle + 1) + shift
        expected.rollback = (alert_cycle + 2, sorted(discarded_reads))
        if failing:
            self.failed = True
            return
        for subch in range(2):
            self.pending.setdefault(alert_cycle + 2, []).append(self.clear_word(subch))
        self.consecutive = min(self.consecutive + 1, 15)
        self.done_at = alert_cycle + 1 + shift + self.ack_age
        self.replays += 1

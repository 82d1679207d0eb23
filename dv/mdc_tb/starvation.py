"""Starved queue entries on the DFI command stream."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.axi_channels import AxiARBus, AxiARMonitor, AxiAWBus, AxiAWMonitor, AxiBBus, AxiBMonitor

from . import mapping
from .ddr5 import NUM_BG, NUM_BANK, PHASES, Cmd
from .scoreboard import Tap

LINE = 64
COLUMN_STEP = 16

# Judge an entry starved only this many cycles after the age cap has passed since its address
# handshake, because admission, write data and the pick pipeline start its age later. Another
# entry counts as possibly starved from the cap alone, so every doubtful case passes. A test that
# knows more can move an entry's earliest admission (accepted) or set its latest one (latest).
ADMIT_SLACK = 16

# Cycles from a request's starvation to the first command that its rules bind
RULE_DELAY = 4

SUBCHANNELS = ("u_subch_a", "u_subch_b")
NUM_RANKS = 2


class AgeCaps:
    """Values of SCHED.AGE_CAP and the cycles from which each may be in force.

    The register takes a write in some cycle of its APB access, and ages are compared with the new
    value from the second cycle after that, so each value has an earliest and a latest first cycle.
    """

    def __init__(self, value):
        self.values = [(None, None, value)]

    def change(self, value, started, finished):
        """Record a write that started in cycle started and ended in cycle finished."""
        self.values.append((started + 2, finished + 2, value))

    def in_force(self, cycle):
        if len(self.values) == 1:
            return [self.values[0][2]]
        found = []
        for index, (earliest, _, value) in enumerate(self.values):
            if earliest is not None and cycle < earliest:
                break
            later = self.values[index + 1] if index + 1 < len(self.values) else None
            if later is None or cycle < later[1]:
                found.append(value)
        return found

    def lowest(self, first, last):
        """The smallest cap that may be in force in some cycle from first to last."""
        return min(min(self.in_force(cycle)) for cycle in range(first, last + 1))

    def highest(self, first, last):
        """The largest cap that may be in force in some cycle from first to last."""
        return max(max(self.in_force(cycle)) for cycle in range(first, last + 1))


def age_caps(age_cap):
    return age_cap if isinstance(age_cap, AgeCaps) else AgeCaps(age_cap)


@dataclass
class Entry:
    kind: Cmd
    port: int
    address: int
    subch: int
    rank: int
    bg: int
    bank: int
    row: int
    col: int
    accepted: int
    served: int = None
    answered: int = None
    latest: int = None

    @property
    def bank_key(self):
        return (self.subch, self.rank, self.bg, self.bank)

    def describe(self):
        served = "still waiting" if self.served is None else f"column command at cycle {self.served // PHASES}"
        return (f"{self.kind.name} of port {self.port} to {self.address:#x} (bank {self.bank_key} row {self.row} "
                f"col {self.col}), accepted at cycle {self.accepted}, {served}")


class StarvationCheck:
    """Tracks every single-line request from its AR or AW handshake to its column command.

    A precharge or auto-precharge of a row that holds a hit of a surely starved entry, or an
    activate of another row while a surely starved miss waits for the bank, is a violation unless
    an entry of the bank on the row that gains possibly is starved as well. With all_bank_closes
    cleared, PRESB and PREAB are not judged, for tests that leave refresh or power entry on. With
    oldest_rule set, the oldest starved entry also keeps its row and its bank against starved
    entries, where the ports show which entry is oldest.
    """

    def __init__(self, env, age_cap, slack=ADMIT_SLACK, frozen=None, maintenance=False, writes_from_b=False,
                 all_bank_closes=True, oldest_rule=False):
        self.env = env
        self.caps = age_caps(age_cap)
        self.age_cap = self.caps.values[0][2]
        self.slack = slack
        self.frozen = frozen

        # A write's B comes once its line is admitted, so with writes_from_b a write is surely
        # starved from the fourth cycle after B plus the cap, however late its admission came
        self.writes_from_b = writes_from_b
        self.unanswered = [[] for _ in range(4)]

        # With refresh or refresh management on, PRESB and PREAB keep their precedence over
        # starved rows, so only PRE and auto-precharge are judged
        self.maintenance = maintenance or not all_bank_closes
        self.oldest_rule = oldest_rule
        self.entries = []
        self.pending = []
        self.open_rows = {}
        self.violations = []
        self.closings = 0
        self.activates = 0
        self.monitors = []
        dut = env.dut
        for port in range(4):
            prefix = f"s{port}_axi"
            channels = ((AxiARMonitor, AxiARBus, Cmd.RD), (AxiAWMonitor, AxiAWBus, Cmd.WR))
            for monitor_class, bus_class, kind in channels:
                bus = bus_class.from_prefix(dut, prefix)
                monitor = monitor_class(bus, dut.clk, dut.rst_n, reset_active_level=False)
                monitor.queue = Tap(self.handshake(port, kind))
                self.monitors.append(monitor)
            if writes_from_b:
                monitor = AxiBMonitor(AxiBBus.from_prefix(dut, prefix), dut.clk, dut.rst_n, reset_active_level=False)
                monitor.queue = Tap(self.answer(port))
                self.monitors.append(monitor)
        env.phy.command_listeners.append(self.on_command)

    # Requests seen at the ports
    def handshake(self, port, kind):
        def record(transfer):
            address = int(transfer.araddr if kind == Cmd.RD else transfer.awaddr)
            location = mapping.map_line(self.env.map_cfg, address // LINE)
            entry = Entry(kind, port, address, location.subch, location.rank, location.bg, location.bank,
                          location.row, location.col, self.env.now())
            self.entries.append(entry)
            self.pending.append(entry)
            if kind == Cmd.WR:
                self.unanswered[port].append(entry)

        return record

    def answer(self, port):
        def record(transfer):
            if self.unanswered[port]:
                self.unanswered[port].pop(0).answered = self.env.now()

        return record

    def surely_starved(self, entry, cycle):
        # Leave out the cycles that a replay freeze holds, when the caller counts them
        held = 0 if self.frozen is None else self.frozen(entry.accepted, cycle)
        cap = self.caps.highest(cycle - RULE_DELAY, cycle)
        if self.writes_from_b and entry.kind == Cmd.WR:
            return entry.answered is not None and cycle - held >= entry.answered + cap + 5
        admitted = entry.accepted if entry.latest is None else entry.latest
        return cycle - held > admitted + cap + self.slack

    def possibly_starved(self, entry, cycle):
        return cycle > entry.accepted + self.caps.lowest(cycle - RULE_DELAY, cycle)

    def oldest_starved(self, subch, cycle):
        """The surely starved entry of a sub-channel admitted before every other possibly starved one there,
        if the ports show it."""
        starved = [e for e in self.pending if e.subch == subch and self.possibly_starved(e, cycle)]
        if not starved:
            return None
        first = min(starved, key=lambda e: e.accepted)
        latest = first.accepted if first.latest is None else first.latest
        if not self.surely_starved(first, cycle):
            return None
        if any(e is not first and e.accepted <= latest for e in starved):
            return None
        return first

    def waiting(self, bank_key, cycle):
        return [e for e in self.pending if e.bank_key == bank_key and e.accepted <= cycle]

    # Commands seen on the DFI
    def on_command(self, subch, t, command):
        cycle = t // PHASES
        if command.kind in (Cmd.RD, Cmd.WR):
            self.column(subch, t, command)
        elif command.kind == Cmd.ACT:
            self.activate(subch, t, command)
        elif command.kind == Cmd.PRE:
            self.close(cycle, command, [(subch, command.rank, command.bg, command.bank)])
        elif command.kind == Cmd.PRESB:
            self.close(cycle, command, [(subch, command.rank, bg, command.bank) for bg in range(NUM_BG)],
                       judged=not self.maintenance)
        elif command.kind == Cmd.PREAB:
            self.close(cycle, command, [(subch, command.rank, bg, bank)
                                        for bg in range(NUM_BG) for bank in range(NUM_BANK)],
                       judged=not self.maintenance)

    def column(self, subch, t, command):
        key = (subch, command.rank, command.bg, command.bank)
        row = self.open_rows.get(key)
        for entry in self.pending:
            if (entry.kind == command.kind and entry.bank_key == key
                    and entry.col * COLUMN_STEP == command.col and (row is None or entry.row == row)):
                entry.served = t
                self.pending.remove(entry)
                break

        # Judge the auto-precharge once the command has served its own entry
        if command.ap:
            self.close(t // PHASES, command, [key])

    def activate(self, subch, t, command):
        cycle = t // PHASES
        key = (subch, command.rank, command.bg, command.bank)
        self.activates += 1
        waiting = self.waiting(key, cycle)
        starved = [e for e in waiting if e.row != command.row and self.surely_starved(e, cycle)]
        wanted = [e for e in waiting if e.row == command.row and self.possibly_starved(e, cycle)]
        if starved and not wanted:
            younger = [e for e in waiting if e.row == command.row]
            self.violation(cycle, f"ACT of row {command.row} in bank {key} while a starved miss waits for the bank "
                                  f"and no entry of that row is past the age cap ({len(younger)} younger ones)",
                           starved)
        oldest = self.oldest_starved(key[0], cycle) if self.oldest_rule else None
        if oldest is not None and oldest.bank_key == key and oldest.row != command.row:
            self.violation(cycle, f"ACT of row {command.row} in bank {key} while the oldest starved entry waits for "
                                  f"row {oldest.row}", [oldest])
        self.open_rows[key] = command.row

    def close(self, cycle, command, keys, judged=True):
        for key in keys:
            row = self.open_rows.pop(key, None)
            if row is None or not judged:
                continue
            self.closings += 1
            waiting = self.waiting(key, cycle)
            starved = [e for e in waiting if e.row == row and self.surely_starved(e, cycle)]
            wanted = [e for e in waiting if e.row != row and self.possibly_starved(e, cycle)]
            closer = f"{command.kind.name} with auto-precharge" if command.ap else command.kind.name
            if starved and not wanted:
                self.violation(cycle, f"{closer} closed row {row} of bank {key}, which holds a hit of a "
                                      "starved entry, while no entry of another row of the bank is past the age cap",
                               starved)
            oldest = self.oldest_starved(key[0], cycle) if self.oldest_rule else None
            if oldest is not None and oldest.bank_key == key and oldest.row == row:
                self.violation(cycle, f"{closer} closed row {row} of bank {key}, which holds a hit of the oldest "
                                      "starved entry", [oldest])

    def violation(self, cycle, text, starved):
        oldest = min(starved, key=lambda e: e.accepted)
        message = f"cycle {cycle}: {text}; starved: {oldest.describe()}"
        self.violations.append(message)
        if len(self.violations) <= 10:
            self.env.log.error(message)

    # Results
    def unserved(self):
        return list(self.pending)

    def report(self, scoreboard):
        """Log the counts and hand every violation and unserved entry to the scoreboard."""
        self.env.log.info("starvation check: %d requests, %d activates and %d row closings judged, %d violations",
                          len(self.entries), self.activates, self.closings, len(self.violations))
        for text in self.violations:
            scoreboard.error(text)
        for entry in self.unserved():
            scoreboard.error(f"no column command seen for {entry.describe()}")


def cycles_of(tck):
    """Controller cycles that the block uses for a rule of tck, never below 0."""
    return max(-(-tck // PHASES), 0)


def starved_issue_bound(timing, cycles_max, refresh=False, same_bank=False, sub_cycles=0, pipeline=10):
    """W of the Starved requests section in cycles, from the timing values in tCK.

    refresh is true while REFRESH.ENABLE is 1 or a RAA threshold is not 0, and sub_cycles is the
    limiter's sub-window while the limiter is on, else 0. pipeline is the command-pipeline term of
    W and C_reopen. The same-bank C_refresh keeps its own 8 cycles per close.
    """
    t = timing
    close = max(cycles_of(t.RAS), cycles_of(t.RTP - 2), cycles_of(t.CWL + 8 + t.WR - 2))
    precharge = cycles_of(t.RP)
    reopen_act = max(close + precharge, cycles_of(t.RC), cycles_of(t.RTP + t.RP - 2),
                     cycles_of(t.CWL + 8 + t.WR + t.RP - 2))
    turn = max(max(2, cycles_of(t.RDWR)), cycles_of(t.CWL + 8 + t.WTR_S), cycles_of(t.CWL + 8 + t.WTR_L),
               max(2, cycles_of(t.CWL + 8 + t.RTRS - t.CL)), max(2, cycles_of(8 + t.RTRS)))
    column = max(max(2, cycles_of(t.CCD_L)), max(2, cycles_of(t.CCD_L_WR)))
    window = cycles_of(t.FAW)
    activate_to_column = cycles_of(t.RCD + 2)
    bound = reopen_act + window + activate_to_column + 2 * (turn + column) + cycles_max + pipeline
    if refresh:
        reopen = close + precharge + window + activate_to_column + pipeline
        if same_bank:
            refresh_term = (4 * (close + precharge + cycles_of(t.REFSBRD) + 8)
                            + max(cycles_of(t.RFCSB), cycles_of(t.RFMSB)))
        else:
            refresh_term = max(cycles_of(t.RFC), cycles_of(t.RFM))
        bound += 4 * (reopen + refresh_term)
    return bound + 45 * sub_cycles


class LoweredLimit:
    """Cycles in which a rank still owes the forced refreshes that a stop's lower POSTPONE_MAX left.

    A rank is marked when POSTPONE_MAX falls while the rank is in self-refresh and one of its debts
    is at or above the new value, and stays marked until every debt of the rank is below it. A mark
    counts only while refresh is enabled and the rank is populated. The marks are read from the
    refresh unit of each sub-channel, with the rule of the scheduler's progress checker. A build that
    shows only the top's ports (the coverage build) hides the refresh units, and then both sub-channels
    are marked from the write that lowers the limit to the end of the run.
    """

    def __init__(self, env):
        self.env = env
        try:
            self.units = [getattr(env.dut, name).u_refresh for name in SUBCHANNELS]
        except AttributeError:
            self.units = None
            env.log.info("refresh units not visible in this build: every wait from the write that lowers "
                         "POSTPONE_MAX on is left out of W at the ports")
        self.limits = [None, None]
        self.marked = [[False] * NUM_RANKS for _ in SUBCHANNELS]
        self.spans = ([], [])
        self.open = [None, None]
        self.task = cocotb.start_soon(self.run()) if self.units is not None else None

    def lowered(self, cycle):
        """Note the write that lowers POSTPONE_MAX, which marks both sub-channels where no unit is visible."""
        if self.units is None:
            self.open = [cycle, cycle]

    def seen(self):
        """Whether any cycle was marked."""
        return any(self.spans) or any(start is not None for start in self.open)

    def owing(self, unit, rank, limit):
        return any(unit.debt_q[rank][index].value.to_signed() >= limit for index in range(NUM_BANK))

    def sample(self, subch):
        unit = self.units[subch]
        limit = int(unit.postpone_limit.value)
        fell = self.limits[subch] is not None and limit < self.limits[subch]
        self.limits[subch] = limit
        marks = self.marked[subch]
        if fell:
            asleep = int(unit.self_refresh_q.value)
            for rank in range(NUM_RANKS):
                marks[rank] = marks[rank] or bool(asleep >> rank & 1)
        if not any(marks):
            return False
        for rank in range(NUM_RANKS):
            marks[rank] = marks[rank] and self.owing(unit, rank, limit)
        populated = int(unit.populated.value)
        return bool(int(unit.run.value)) and any(marks[rank] and populated >> rank & 1 for rank in range(NUM_RANKS))

    async def run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            cycle = self.env.now()
            for subch in range(len(SUBCHANNELS)):
                if self.sample(subch):
                    if self.open[subch] is None:
                        self.open[subch] = cycle
                elif self.open[subch] is not None:
                    self.spans[subch].append((self.open[subch], cycle - 1))
                    self.open[subch] = None

    def covers(self, subch, first, last):
        """Whether some cycle from first to last lies in a marked span of the sub-channel."""
        spans = list(self.spans[subch])
        if self.open[subch] is not None:
            spans.append((self.open[subch], self.env.now()))
        return any(start <= last and first <= end for start, end in spans)

    def report(self):
        for subch, spans in enumerate(self.spans):
            shown = ", ".join(f"{start} to {end}" for start, end in spans) or "none"
            self.env.log.info("sub-channel %s: refreshes forced by a lowered POSTPONE_MAX owed in cycles %s",
                              "AB"[subch], shown)


@dataclass
class Line:
    """One line of a burst, from its address handshake to its last column command."""

    kind: Cmd
    partial: bool
    port: int
    identifier: int
    subch: int
    location: tuple
    accepted: int
    answered: int = None
    merged: int = None
    served: int = None


class OldestBound:
    """Checks W of Starved requests from the writes, whose B shows that they were admitted.

    While a write surely past the age cap waits, the oldest request of its sub-channel is past the
    cap as well, so the sub-channel must issue a column command within W counted cycles, whether the
    oldest issues it or another request does. Cycles in which every merge line may be held are
    not counted, because a read-modify-write read that finds them held stops the count. With an
    AgeCaps for age_cap, a write counts as past the cap only against the largest cap that may have
    been in force in the last margin cycles. With a LoweredLimit for excused, a wait that overlaps
    its marked cycles is measured but not judged, because Refresh does not hold it to W.
    """

    def __init__(self, env, bound, age_cap, merge_lines=8, margin=4, excused=None):
        self.env = env
        self.bound = bound
        self.excused = excused
        self.longest_excused = [(0, None), (0, None)]
        self.caps = age_caps(age_cap)
        self.age_cap = self.caps.values[0][2]
        self.merge_lines = merge_lines
        self.margin = margin
        self.lines = []
        self.pending = []
        self.unanswered = {}
        self.open_rows = {}
        self.columns = ([], [])
        self.violations = []
        self.longest = [(0, None), (0, None)]
        self.monitors = []
        dut = env.dut
        for port in range(4):
            prefix = f"s{port}_axi"
            for monitor_class, bus_class, record in ((AxiARMonitor, AxiARBus, self.read_handshake),
                                                     (AxiAWMonitor, AxiAWBus, self.write_handshake),
                                                     (AxiBMonitor, AxiBBus, self.write_answer)):
                monitor = monitor_class(bus_class.from_prefix(dut, prefix), dut.clk, dut.rst_n,
                                        reset_active_level=False)
                monitor.queue = Tap(record(port))
                self.monitors.append(monitor)

        # A merge line is given back at the acknowledgement of its write, K cycles after the WR
        self.acknowledge = max(env.phy.dimm.timing.CWL // PHASES, 8)
        env.phy.command_listeners.append(self.on_command)

    # Requests seen at the ports
    def add_lines(self, port, identifier, kind, address, length, size):
        count = (length + 1) << size
        first = address // LINE
        last = (address + count - 1) // LINE
        added = []
        for line in range(first, last + 1):
            covered = min(address + count, (line + 1) * LINE) - max(address, line * LINE)
            where = mapping.map_line(self.env.map_cfg, line)
            location = (where.subch, where.rank, where.bg, where.bank, where.row, where.col)
            entry = Line(kind, kind == Cmd.WR and covered < LINE, port, identifier, where.subch, location,
                         self.env.now())
            self.lines.append(entry)
            self.pending.append(entry)
            added.append(entry)
        return added

    def read_handshake(self, port):
        def record(transfer):
            self.add_lines(port, int(transfer.arid), Cmd.RD, int(transfer.araddr), int(transfer.arlen),
                           int(transfer.arsize))

        return record

    def write_handshake(self, port):
        def record(transfer):
            lines = self.add_lines(port, int(transfer.awid), Cmd.WR, int(transfer.awaddr), int(transfer.awlen),
                                   int(transfer.awsize))
            self.unanswered.setdefault((port, int(transfer.awid)), []).append(lines)

        return record

    def write_answer(self, port):
        def record(transfer):
            waiting = self.unanswered.get((port, int(transfer.bid)))
            if waiting:
                for entry in waiting.pop(0):
                    entry.answered = self.env.now()

        return record

    # Column commands seen on the DFI
    def on_command(self, subch, t, command):
        key = (subch, command.rank, command.bg, command.bank)
        if command.kind == Cmd.ACT:
            self.open_rows[key] = command.row
        elif command.kind == Cmd.PRE:
            self.open_rows.pop(key, None)
        elif command.kind == Cmd.PRESB:
            for bg in range(NUM_BG):
                self.open_rows.pop((subch, command.rank, bg, command.bank), None)
        elif command.kind == Cmd.PREAB:
            for bg in range(NUM_BG):
                for bank in range(NUM_BANK):
                    self.open_rows.pop((subch, command.rank, bg, bank), None)
        elif command.kind in (Cmd.RD, Cmd.WR):
            self.columns[subch].append(t // PHASES)
            self.column(subch, t, command, key)
            if command.ap:
                self.open_rows.pop(key, None)

    def column(self, subch, t, command, key):
        row = self.open_rows.get(key)
        location = (*key, row, command.col // COLUMN_STEP)
        for entry in self.pending:
            if entry.location != location:
                continue
            if command.kind == Cmd.RD and (entry.kind == Cmd.RD or (entry.partial and entry.merged is None)):
                if entry.kind == Cmd.RD:
                    entry.served = t // PHASES
                    self.pending.remove(entry)
                else:
                    entry.merged = t // PHASES
                return
            if command.kind == Cmd.WR and entry.kind == Cmd.WR and (not entry.partial or entry.merged is not None):
                entry.served = t // PHASES
                self.pending.remove(entry)
                return

    # Results
    def merge_held(self, subch, end):
        """Per cycle, whether every merge line of the sub-channel may be held."""
        counts = [0] * (end + 2)
        for entry in self.lines:
            if entry.subch != subch or not entry.partial or entry.merged is None:
                continue
            last = end if entry.served is None else min(end, entry.served + self.acknowledge)
            for cycle in range(entry.merged, last + 1):
                counts[cycle] += 1
        return [count >= self.merge_lines - 1 for count in counts]

    def starved(self, subch, end):
        """Per cycle, whether a write of the sub-channel surely past the age cap waits."""
        waiting = [False] * (end + 2)
        if len(self.caps.values) == 1:
            caps = None
        else:
            caps = [self.caps.highest(max(cycle - self.margin, 0), cycle) for cycle in range(end + 2)]
        for entry in self.lines:
            if entry.subch != subch or entry.kind != Cmd.WR or entry.answered is None:
                continue
            last = end if entry.served is None else min(end, entry.served)
            if caps is None:
                for cycle in range(entry.answered + self.age_cap + 1 + self.margin, last):
                    waiting[cycle] = True
                continue
            for cycle in range(entry.answered + 1 + self.margin, last):
                if cycle - entry.answered > caps[cycle] + self.margin:
                    waiting[cycle] = True
        return waiting

    def check(self):
        """Measure the counted cycles without a column command while a starved write waits."""
        end = self.env.now()
        for subch in range(2):
            held = self.merge_held(subch, end)
            waiting = self.starved(subch, end)
            columns = set(self.columns[subch])
            counted = 0
            since = None
            for cycle in range(end + 1):
                if cycle in columns or not waiting[cycle]:
                    if counted and self.excused is not None and self.excused.covers(subch, since, cycle):
                        if counted > self.longest_excused[subch][0]:
                            self.longest_excused[subch] = (counted, (since, cycle))
                        counted = 0
                        since = None
                        continue
                    if counted > self.longest[subch][0]:
                        self.longest[subch] = (counted, (since, cycle))
                    if counted > self.bound:
                        self.violations.append(
                            f"sub-channel {'AB'[subch]}: no column command from cycle {since} to {cycle}, "
                            f"{counted} counted cycles while a write past the age cap waited, W is {self.bound}")
                    counted = 0
                    since = None
                    continue
                if since is None:
                    since = cycle
                if not held[cycle]:
                    counted += 1

    def report(self, scoreboard):
        self.check()
        for subch, (counted, span) in enumerate(self.longest):
            self.env.log.info("oldest bound, sub-channel %s: longest wait %d of W %d counted cycles%s", "AB"[subch],
                              counted, self.bound, "" if span is None else f", cycles {span[0]} to {span[1]}")
            if self.excused is not None:
                counted, span = self.longest_excused[subch]
                self.env.log.info("oldest bound, sub-channel %s: longest wait across forced refreshes of a lowered "
                                  "POSTPONE_MAX %d counted cycles%s, not judged", "AB"[subch], counted,
                                  "" if span is None else f", cycles {span[0]} to {span[1]}")
        for text in self.violations:
            scoreboard.error(text)

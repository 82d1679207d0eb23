"""Starved queue entries on the DFI command stream."""

from dataclasses import dataclass

from cocotbext.axi.axi_channels import AxiARBus, AxiARMonitor, AxiAWBus, AxiAWMonitor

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

    def __init__(self, env, age_cap, slack=ADMIT_SLACK, all_bank_closes=True, oldest_rule=False):
        self.env = env
        self.age_cap = age_cap
        self.slack = slack
        self.all_bank_closes = all_bank_closes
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

        return record

    def surely_starved(self, entry, cycle):
        admitted = entry.accepted if entry.latest is None else entry.latest
        return cycle > admitted + self.age_cap + self.slack

    def possibly_starved(self, entry, cycle):
        return cycle > entry.accepted + self.age_cap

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
        elif command.kind in (Cmd.PRESB, Cmd.PREAB):
            keys = [(subch, command.rank, bg, bank) for bg in range(NUM_BG) for bank in range(NUM_BANK)
                    if command.kind == Cmd.PREAB or bank == command.bank]
            if self.all_bank_closes:
                self.close(cycle, command, keys)
            else:
                # Refresh, refresh management and power entry may close starved rows, so only forget them
                for key in keys:
                    self.open_rows.pop(key, None)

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

    def close(self, cycle, command, keys):
        for key in keys:
            row = self.open_rows.pop(key, None)
            if row is None:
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

"""Closing of idle rows."""

import random
from collections import defaultdict, deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Combine, RisingEdge

from mdc_tb import mapping
from mdc_tb.commands import line_address
from mdc_tb.ddr5 import BURST_PHASES, NUM_BANK, NUM_BG, PHASES, Cmd
from mdc_tb.env import NUM_PORTS, Env
from mdc_tb.phy import resolve
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
ADDED_LATENCY = 20
IDLE_CYCLES = 100
QUIET_CYCLES = 200
FIRST_MISS_AFTER = 400
MERGE_DELAY = 20
LEAVE_TO_CLOSE = 4
SLOT_DELAY = 2

# Short write recovery and the longest ALERT latency, so that the acknowledgement of a write
# and not its recovery sets the earliest close
ACK_TIMING = {"T_WR": 24}
ACK_LATENCY = 64

CLOSE_KINDS = (Cmd.PRE, Cmd.PRESB, Cmd.PREAB)
COLUMN_KINDS = (Cmd.RD, Cmd.WR)


def cdiv(tck):
    return max(0, -(-tck // PHASES))


@dataclass(frozen=True)
class Bank:
    subch: int
    rank: int
    bg: int
    bank: int

    def address(self, row, col):
        return line_address(self.subch, self.rank, self.bg, self.bank, row, col)

    def __str__(self):
        return f"{'AB'[self.subch]} rank {self.rank} bg {self.bg} bank {self.bank}"


@dataclass
class Read:
    port: int
    address: int
    accepted: int
    first_beat: int = None

    @property
    def latency(self):
        return self.first_beat - self.accepted


class Rules:
    """Cycles of the close rules at the programmed timing."""

    def __init__(self, env):
        timing = env.phy.dimm.timing
        replay = env.reg_values.get("REPLAY_CFG", env.regmap["REPLAY_CFG"].reset)
        latency = min(max(env.regmap.get_field("REPLAY_CFG", "ALERT_LATENCY", replay), 1), 64)
        self.timing = timing
        self.ras = cdiv(timing.RAS)
        self.rtp = cdiv(timing.RTP - 2)
        self.wr_to_pre = cdiv(timing.CWL + BURST_PHASES + timing.WR - 2)
        self.acknowledge = max((latency + 3) // 4 + 3, timing.CWL // 4)
        self.read_return = (timing.CL + BURST_PHASES - 1) // PHASES
        self.closed_read = (timing.RCD + timing.CL) / PHASES
        self.hit_read = timing.CL / PHASES


class BankWatch:
    """Open rows and the commands of every bank, from the DFI command stream."""

    def __init__(self, env):
        self.env = env
        self.open = {}
        self.history = defaultdict(list)
        self.ap_commands = 0
        self.closes = defaultdict(int)
        self.row_commands = defaultdict(list)
        self.last_column = 0
        self.listeners = []
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        cycle = t // PHASES
        kind = command.kind
        if kind in COLUMN_KINDS:
            self.last_column = cycle
        else:
            self.row_commands[subch].append((cycle, command))
        if kind in (Cmd.ACT, Cmd.RD, Cmd.WR, Cmd.PRE):
            banks = [Bank(subch, command.rank, command.bg, command.bank)]
        elif kind == Cmd.PRESB:
            banks = [Bank(subch, command.rank, bg, command.bank) for bg in range(NUM_BG)]
        elif kind == Cmd.PREAB:
            banks = [Bank(subch, command.rank, bg, bank) for bg in range(NUM_BG) for bank in range(NUM_BANK)]
        else:
            return
        for bank in banks:
            if kind in (Cmd.RD, Cmd.WR) and command.ap:
                self.check_ap(bank, t, command)
            self.history[bank].append((cycle, t, command))
            if kind == Cmd.ACT:
                self.open[bank] = command.row
            elif kind in CLOSE_KINDS or command.ap:
                if bank in self.open:
                    self.closes[kind] += 1
                self.open.pop(bank, None)
        for listener in self.listeners:
            listener(subch, cycle, command, banks)

    def check_ap(self, bank, t, command):
        """RD or WR with ap only where a PRE in phase 2 of its cycle would be legal."""
        timing = self.env.phy.dimm.timing
        self.ap_commands += 1
        pre = PHASES * (t // PHASES) + 2
        limits = {Cmd.ACT: timing.RAS, Cmd.RD: timing.RTP, Cmd.WR: timing.CWL + BURST_PHASES + timing.WR}
        for _, earlier, previous in reversed(self.history[bank]):
            if previous.kind in limits and pre - earlier < limits[previous.kind]:
                self.env.scoreboard.error(
                    f"{command.kind.name} with ap to {bank} at tCK {t}: a PRE at tCK {pre} would follow the "
                    f"{previous.kind.name} at tCK {earlier} by {pre - earlier} tCK, the rule asks "
                    f"{limits[previous.kind]}")
                return
            if previous.kind == Cmd.ACT:
                return

    def commands(self, bank, since=0, until=None, kinds=None):
        return [(cycle, command) for cycle, _, command in self.history[bank]
                if cycle >= since and (until is None or cycle <= until)
                and (kinds is None or command.kind in kinds)]

    def open_at(self, bank, cycle):
        """Row open in a bank before the commands of a cycle, or None."""
        row = None
        for when, _, command in self.history[bank]:
            if when >= cycle:
                break
            if command.kind == Cmd.ACT:
                row = command.row
            elif command.kind in CLOSE_KINDS or command.ap:
                row = None
        return row

    def close_allowed(self, bank, cycle, rules):
        """First cycle in which the timing rules allow a PRE, from the commands before a cycle."""
        allowed = 0
        for when, _, command in reversed(self.history[bank]):
            if when >= cycle:
                continue
            if command.kind == Cmd.ACT:
                return max(allowed, when + rules.ras)
            if command.kind == Cmd.RD:
                allowed = max(allowed, when + rules.rtp)
            elif command.kind == Cmd.WR:
                allowed = max(allowed, when + rules.wr_to_pre)
        return allowed

    def close_after(self, bank, cycle, until=None):
        """First command from a cycle and before until that closes a bank, as (cycle, command)."""
        end = None if until is None else until - 1
        for when, command in self.commands(bank, since=cycle, until=end):
            if command.kind in CLOSE_KINDS or (command.kind in COLUMN_KINDS and command.ap):
                return when, command
        return None, None

    def row_commands_between(self, subch, since, until):
        """Row commands of a sub-channel from cycle since and before cycle until."""
        return [(cycle, command) for cycle, command in self.row_commands[subch] if since <= cycle < until]


class ReadWatch:
    """AR handshakes and first R beats of every port."""

    def __init__(self, env):
        self.env = env
        self.waiting = [deque() for _ in range(NUM_PORTS)]
        self.current = [None] * NUM_PORTS
        self.done = []
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        names = ("arvalid", "arready", "arid", "araddr", "rvalid", "rready", "rid", "rlast")
        ports = [{name: getattr(dut, f"s{p}_axi_{name}") for name in names} for p in range(NUM_PORTS)]
        while True:
            await RisingEdge(dut.clk)
            now = self.env.now()
            for p, port in enumerate(ports):
                if resolve(port["arvalid"]) == 1 and resolve(port["arready"]) == 1:
                    self.waiting[p].append((resolve(port["arid"]), Read(p, resolve(port["araddr"]), now)))
                if resolve(port["rvalid"]) != 1 or resolve(port["rready"]) != 1:
                    continue
                if self.current[p] is None:
                    rid = resolve(port["rid"])
                    match = next((entry for entry in self.waiting[p] if entry[0] == rid), None)
                    if match is not None:
                        self.waiting[p].remove(match)
                        match[1].first_beat = now
                        self.done.append(match[1])
                        self.current[p] = match[1]
                if resolve(port["rlast"]) == 1:
                    self.current[p] = None

    def last(self, port):
        return next(read for read in reversed(self.done) if read.port == port)

    def of(self, address):
        return [read for read in self.done if read.address == address]

    def accepted(self, port, address):
        for _, read in self.waiting[port]:
            if read.address == address:
                return read.accepted
        found = [read.accepted for read in self.done if read.port == port and read.address == address]
        return found[-1] if found else None


def located(env, bank, row, col):
    """Byte address of a line, checked against the mapping reference."""
    address = bank.address(row, col)
    location = mapping.map_line(env.map_cfg, address // LINE)
    expected = mapping.Location(bank.subch, bank.rank, bank.bg, bank.bank, row, col)
    assert location == expected, f"line {address:#x} maps to {location}, expected {expected}"
    return address


async def started(dut, name, auto_precharge=1, extra=None, alert_latency=None):
    env = Env(dut, name)
    registers = {"REFRESH": env.regmap.pack("REFRESH", ENABLE=0), **(extra or {})}
    if not auto_precharge:
        registers["SCHED"] = env.regmap.pack("SCHED", AUTO_PRECHARGE=0)
    if alert_latency is not None:
        replay = env.regmap["REPLAY_CFG"].reset
        limit = env.regmap.get_field("REPLAY_CFG", "ALERT_LIMIT", replay)
        registers["REPLAY_CFG"] = env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=alert_latency, ALERT_LIMIT=limit)
    await env.bring_up(registers=registers)
    return env, BankWatch(env), ReadWatch(env), Rules(env)


async def idle_read(env, reads, port, address, idle=IDLE_CYCLES):
    """Read one line once the block has been idle for the given cycles."""
    await env.drain()
    await env.cycles(idle)
    await env.read(port, address, LINE, arid=port)
    return reads.last(port)


def idle_closes(watch, banks, since):
    """The PREs that close banks left idle by a case, as a set of (bank, cycle)."""
    found = set()
    for bank in banks:
        cycle, command = watch.close_after(bank, since)
        if command is not None and command.kind == Cmd.PRE:
            found.add((bank, cycle))
    return found


def check_close(env, watch, rules, bank, since, reads, idle=(), until=None):
    """Check that a bank closes after its last request, within the bounds of Closing idle rows.

    A write leaves the queue at its acknowledgement, K + 1 cycles after its WR. A read leaves between the
    return of its data and its first R beat, so the earliest PRE is judged against the timing rules
    and the writes only. Row commands of the sub-channel from the earliest cycle on stretch the bound
    by two cycles each, and the idle PREs of other banks by one cycle each. The close must come before
    the cycle until, when given. Returns the cycle of the close, or None.
    """
    closed, command = watch.close_after(bank, since, until)
    if closed is None:
        end = env.now() if until is None else until
        row = watch.open_at(bank, end)
        last_cycle, _, last_command = [entry for entry in watch.history[bank] if entry[0] < end][-1]
        env.scoreboard.error(f"{bank} is still open at row {row:#x} at cycle {end}, with no request queued to "
                             f"it after its {last_command.kind.name} at cycle {last_cycle}")
        return None

    # Find when the last request left and when the rules allow the PRE
    allowed = watch.close_allowed(bank, closed, rules)
    columns = watch.commands(bank, since=since, until=closed - 1, kinds=COLUMN_KINDS)
    acknowledged = [cycle + rules.acknowledge + 1 for cycle, seen in columns if seen.kind == Cmd.WR]
    returned = [cycle + rules.read_return for cycle, seen in columns if seen.kind == Cmd.RD]
    beats = [read.first_beat for read in reads if read.first_beat is not None]
    earliest = max([allowed + 1] + [cycle + LEAVE_TO_CLOSE for cycle in acknowledged])
    first_start = max([earliest] + [cycle + LEAVE_TO_CLOSE for cycle in returned])
    last_start = max([earliest] + [cycle + LEAVE_TO_CLOSE for cycle in beats])
    if command.ap:
        env.log.info("%s closed by %s with ap at cycle %d", bank, command.kind.name, closed)
        return closed

    # Bound the PRE from every cycle in which its earliest cycle can fall. A read can leave before its
    # first R beat, and a row command between that earlier start and the beat's start still counts.
    bound, start, busy_others, idle_others = None, None, 0, 0
    for first in range(min(first_start, last_start), last_start + 1):
        others = watch.row_commands_between(bank.subch, first, closed)
        idle_count = sum(1 for cycle, seen in others if seen.kind == Cmd.PRE
                         and (Bank(bank.subch, seen.rank, seen.bg, seen.bank), cycle) in idle)
        busy_count = len(others) - idle_count
        latest = first + SLOT_DELAY * busy_count + idle_count
        if bound is None or latest > bound:
            bound, start, busy_others, idle_others = latest, first, busy_count, idle_count
    left = acknowledged + beats
    how = command.kind.name
    env.log.info("%s closed by %s at cycle %d: rules allow cycle %d, last request left by cycle %s, earliest %d, "
                 "%d row commands and %d idle PREs from cycle %d, bound %d", bank, how, closed, allowed,
                 max(left, default="-"), earliest, busy_others, idle_others, start, bound)

    if command.kind == Cmd.PRE and closed < earliest:
        env.scoreboard.error(f"{bank} takes its PRE at cycle {closed}, before cycle {earliest} (rules allow cycle "
                             f"{allowed}, writes acknowledged at cycles {acknowledged})")
    if closed > bound:
        env.scoreboard.error(f"{bank} closed by {how} at cycle {closed}, expected by cycle {bound} (rules allow "
                             f"cycle {allowed}, last request left by cycle {max(left, default=None)}, "
                             f"{busy_others} row commands and {idle_others} idle PREs from cycle {start})")
    return closed


def check_idle_read(env, watch, rules, bank, read, row, closed_bank=True):
    """Check the commands and the latency of an idle read to a bank."""
    commands = watch.commands(bank, since=read.accepted, until=read.first_beat)
    kinds = [command.kind.name for _, command in commands]
    open_row = watch.open_at(bank, read.accepted)
    device = rules.closed_read if closed_bank else rules.hit_read
    env.log.info("idle read of %s row %#x: AR at cycle %d, first R beat %d cycles later (device %.0f), bank "
                 "%s at the AR, commands %s", bank, row, read.accepted, read.latency, device,
                 "closed" if open_row is None else f"open at row {open_row:#x}", " ".join(kinds))
    if read.latency > device + ADDED_LATENCY:
        env.scoreboard.error(f"idle read of {bank} row {row:#x}: first R beat {read.latency} cycles after its AR at "
                             f"cycle {read.accepted}, expected at most {device:.0f} + {ADDED_LATENCY}")
    if closed_bank:
        if open_row is not None:
            env.scoreboard.error(f"idle read of {bank} row {row:#x}: bank still open at row {open_row:#x} at its "
                                 f"AR (cycle {read.accepted})")
        if not kinds or kinds[0] != "ACT":
            env.scoreboard.error(f"idle read of {bank} row {row:#x}: commands {kinds} after its AR, expected ACT "
                                 f"first and no PRE")
    elif open_row != row or "ACT" in kinds or "PRE" in kinds:
        env.scoreboard.error(f"idle read of {bank} row {row:#x}: bank open at {open_row} at its AR and commands "
                             f"{kinds}, expected a row hit")


@cocotb.test()
async def lone_read_then_row_miss(dut):
    """A lone read's bank is closed once idle, so a later read of another row pays no PRE."""
    env, watch, reads, rules = await started(dut, "lone_read")
    bank = Bank(0, 0, 4, 3)
    others = [Bank(0, 0, 1, 0), Bank(1, 0, 4, 3), Bank(0, 1, 6, 2), Bank(1, 1, 2, 1)]

    # Read one line of row 0x12
    env.log.info("reading row 0x12 of %s", bank)
    first = await idle_read(env, reads, 0, located(env, bank, 0x12, 9), idle=0)
    env.log.info("first read: AR at cycle %d, first R beat at cycle %d", first.accepted, first.first_beat)

    # Read other banks, each after 100 idle cycles
    touched = []
    for other in others:
        await env.drain()
        if env.now() + IDLE_CYCLES + 60 > first.accepted + FIRST_MISS_AFTER:
            break
        read = await idle_read(env, reads, 1, located(env, other, 0x40, 3))
        env.log.info("read of %s: AR at cycle %d, %d cycles", other, read.accepted, read.latency)
        touched.append((other, read))

    # Read row 0 of the first bank about 400 cycles after the first read
    await env.drain()
    await env.cycles(max(IDLE_CYCLES, first.accepted + FIRST_MISS_AFTER - env.now()))
    second = await idle_read(env, reads, 2, located(env, bank, 0x0, 9), idle=0)

    # Check the closes and the second read
    idle = idle_closes(watch, [bank] + [other for other, _ in touched], first.accepted)
    check_close(env, watch, rules, bank, first.accepted, [first], idle=idle, until=second.accepted)
    for other, read in touched:
        check_close(env, watch, rules, other, read.accepted, [read], idle=idle)
    check_idle_read(env, watch, rules, bank, second, 0x0)
    await env.drain()
    env.finish()


@cocotb.test()
async def twelve_banks_close_when_idle(dut):
    """Banks left open by a lone read, a lone write and two hits on one edge close once idle."""
    env, watch, reads, rules = await started(dut, "twelve_banks")
    rng = random.Random(4301)
    lone_reads = [Bank(0, 0, 0, 0), Bank(1, 1, 2, 1), Bank(0, 1, 5, 2), Bank(1, 0, 7, 3)]
    lone_writes = [Bank(0, 0, 3, 1), Bank(1, 0, 1, 2), Bank(0, 1, 6, 0), Bank(1, 1, 4, 3)]
    pairs = [Bank(0, 0, 2, 3), Bank(1, 1, 0, 0), Bank(0, 1, 1, 1), Bank(1, 0, 5, 2)]
    row = {bank: 0x100 + index for index, bank in enumerate(lone_reads + lone_writes + pairs)}
    start = env.now()

    # Send the writes alone, so that each WR follows its ACT closely
    env.log.info("lone writes on port 1")
    events = []
    addresses = defaultdict(list)
    for lone_write in lone_writes:
        address = located(env, lone_write, row[lone_write], rng.randrange(128))
        events.append(env.masters[1].init_write(address, random_bytes(rng, LINE), awid=1))
        await env.cycles(20)

    # Send the reads a few cycles apart, each pair on one edge from ports 2 and 3
    env.log.info("lone reads on port 0, pairs of reads of one row on ports 2 and 3")
    for lone_read, pair in zip(lone_reads, pairs):
        address = located(env, lone_read, row[lone_read], rng.randrange(128))
        events.append(env.masters[0].init_read(address, LINE, arid=0))
        addresses[lone_read].append((0, address))
        await env.cycles(6)
        for port, col in ((2, 10), (3, 11)):
            address = located(env, pair, row[pair], col)
            events.append(env.masters[port].init_read(address, LINE, arid=port))
            addresses[pair].append((port, address))
        await env.cycles(6)
    for event in events:
        await event.wait()
    await env.drain()
    env.log.info("all responses in by cycle %d", env.now())
    await env.cycles(QUIET_CYCLES)

    # Check the two reads of each pair were handshaken on one edge
    for pair in pairs:
        edges = [reads.accepted(port, address) for port, address in addresses[pair]]
        if len(set(edges)) != 1 or None in edges:
            env.scoreboard.error(f"the two reads of {pair} were handshaken at cycles {edges}, expected one edge")

    # Check every bank closed within its bound
    idle = idle_closes(watch, lone_reads + lone_writes + pairs, start)
    for bank in lone_reads + lone_writes + pairs:
        served = [read for _, address in addresses[bank] for read in reads.of(address)]
        check_close(env, watch, rules, bank, start, served, idle=idle)

    # Read another row of each bank with the block idle
    env.log.info("idle reads of another row of each bank")
    for index, bank in enumerate(lone_reads + lone_writes + pairs):
        read = await idle_read(env, reads, index % NUM_PORTS, located(env, bank, row[bank] + 0x20, 7))
        check_idle_read(env, watch, rules, bank, read, row[bank] + 0x20)
    await env.drain()
    env.finish()


@cocotb.test()
async def rows_stay_open_without_auto_precharge(dut):
    """With SCHED.AUTO_PRECHARGE 0 no column command carries ap and rows stay open for later hits."""
    env, watch, reads, rules = await started(dut, "page_open", auto_precharge=0)
    rng = random.Random(4401)
    banks = [Bank(0, 0, 2, 1), Bank(1, 1, 3, 2), Bank(0, 1, 7, 0), Bank(1, 0, 0, 3)]
    row = {bank: 0x200 + 3 * index for index, bank in enumerate(banks)}

    # Read each bank, write two of them, then read each again long after its ACT
    env.log.info("reads, writes and late row hits with auto-precharge off")
    for index, bank in enumerate(banks):
        await env.read(0, located(env, bank, row[bank], 1), LINE, arid=0)
        if index % 2:
            await env.write(1, located(env, bank, row[bank], 2), random_bytes(rng, LINE), awid=1)
    await env.cycles(60)
    for bank in banks:
        await env.read(2, located(env, bank, row[bank], 3), LINE, arid=2)
    await env.drain()
    await env.cycles(QUIET_CYCLES)

    # Check no ap and no close
    if watch.ap_commands:
        env.scoreboard.error(f"{watch.ap_commands} column commands carried ap with AUTO_PRECHARGE 0")
    closes = sum(watch.closes.values())
    if closes:
        env.scoreboard.error(f"{closes} banks were closed with AUTO_PRECHARGE 0 and no request to another row")
    for bank in banks:
        if watch.open.get(bank) != row[bank]:
            env.scoreboard.error(f"{bank} is open at {watch.open.get(bank)} after the idle gap, expected row "
                                 f"{row[bank]:#x}")

    # Read the open rows again with the block idle
    for index, bank in enumerate(banks):
        read = await idle_read(env, reads, index % NUM_PORTS, located(env, bank, row[bank], 4 + index))
        check_idle_read(env, watch, rules, bank, read, row[bank], closed_bank=False)
    if watch.ap_commands:
        env.scoreboard.error(f"{watch.ap_commands} column commands carried ap with AUTO_PRECHARGE 0")
    await env.drain()
    env.finish()


def merge_pair(env, watch, bank, row, col, since):
    """Check that the RD of a read-modify-write keeps its row for the WR, and return both cycles."""
    where = f"{bank} row {row:#x} column {col}"
    line = [(cycle, command) for cycle, command in watch.commands(bank, since=since, kinds=COLUMN_KINDS)
            if command.col >> 4 == col]
    kinds = " ".join(f"{command.kind.name}@{cycle}" for cycle, command in line)
    if len(line) != 2 or [command.kind for _, command in line] != [Cmd.RD, Cmd.WR]:
        env.scoreboard.error(f"partial write to {where}: column commands {kinds}, expected one RD and its WR")
        return None, None
    (read_cycle, read), (write_cycle, _) = line
    between = watch.commands(bank, since=read_cycle, until=write_cycle - 1)
    row_kinds = [f"{command.kind.name}@{cycle}" for cycle, command in between
                 if command.kind not in COLUMN_KINDS]
    env.log.info("partial write to %s: merge RD%s at cycle %d, WR at cycle %d, between them %s", where,
                 " with ap" if read.ap else "", read_cycle, write_cycle, " ".join(row_kinds) or "no row command")
    if read.ap:
        env.scoreboard.error(f"partial write to {where}: its merge RD at cycle {read_cycle} carries ap, so its WR at "
                             f"cycle {write_cycle} finds the row closed")
    if row_kinds:
        env.scoreboard.error(f"partial write to {where}: {' '.join(row_kinds)} between its merge RD at cycle "
                             f"{read_cycle} and its WR at cycle {write_cycle}, expected none")
    return read_cycle, write_cycle


@cocotb.test()
async def merge_read_keeps_row_of_its_write(dut):
    """A partial write to a row that a lone read opened keeps the row from its merge RD to its WR."""
    env, watch, reads, rules = await started(dut, "merge_read")
    rng = random.Random(4601)
    cases = [(Bank(0, 1, 5, 2), 0x31, 12, 40, 0, LINE // 2), (Bank(1, 0, 3, 1), 0x52, 7, 90, 24, 8)]

    for bank, row, read_col, write_col, offset, size in cases:
        # Open the row with a lone full-line read
        await env.drain()
        await env.cycles(IDLE_CYCLES)
        since = env.now()
        env.log.info("read of %s row %#x column %d, then %d bytes at offset %d of column %d", bank, row, read_col,
                     size, offset, write_col)
        event = env.masters[0].init_read(located(env, bank, row, read_col), LINE, arid=0)

        # Write part of another line of the row
        await env.cycles(MERGE_DELAY)
        written = located(env, bank, row, write_col) + offset
        await env.write(1, written, random_bytes(rng, size), awid=1)
        await event.wait()
        await env.drain()
        await env.cycles(QUIET_CYCLES)

        # Check the merge read and the close
        read = reads.last(0)
        env.log.info("read: AR at cycle %d, first R beat at cycle %d", read.accepted, read.first_beat)
        acts = watch.commands(bank, since=since, kinds=(Cmd.ACT,))
        if len(acts) != 1:
            env.scoreboard.error(f"{bank}: activates {[cycle for cycle, _ in acts]} for a read and a partial write "
                                 f"to row {row:#x}, expected one")
        merge_pair(env, watch, bank, row, write_col, since)
        check_close(env, watch, rules, bank, since, [read])

    await env.wait_idle()
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def lone_partial_write_opens_once(dut):
    """A partial write alone to a closed bank takes one ACT, a merge RD without ap and its WR."""
    env, watch, reads, rules = await started(dut, "lone_partial")
    rng = random.Random(4701)
    cases = [(Bank(0, 0, 6, 1), 0x44, 21, 32, LINE // 2), (Bank(1, 1, 1, 3), 0x45, 100, 8, 16)]

    for bank, row, col, offset, size in cases:
        await env.drain()
        await env.cycles(IDLE_CYCLES)
        since = env.now()
        env.log.info("%d bytes at offset %d of %s row %#x column %d", size, offset, bank, row, col)
        await env.write(2, located(env, bank, row, col) + offset, random_bytes(rng, size), awid=2)
        await env.drain()
        await env.cycles(QUIET_CYCLES)

        # Check ACT, RD and WR in that order, with nothing closing the bank before the WR
        commands = watch.commands(bank, since=since)
        kinds = [command.kind for _, command in commands]
        env.log.info("%s: commands %s", bank, " ".join(f"{command.kind.name}@{cycle}" for cycle, command in commands))
        if kinds[:3] != [Cmd.ACT, Cmd.RD, Cmd.WR]:
            env.scoreboard.error(f"lone partial write to {bank}: commands {[kind.name for kind in kinds]}, expected "
                                 f"ACT, RD and WR first")
        merge_pair(env, watch, bank, row, col, since)
        check_close(env, watch, rules, bank, since, [])

    await env.wait_idle()
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def writes_close_after_acknowledgement(dut):
    """With a short write recovery and the longest ALERT latency, an idle write's bank closes only after its
    acknowledgement."""
    env, watch, reads, rules = await started(dut, "acknowledged", extra=ACK_TIMING, alert_latency=ACK_LATENCY)
    env.log.info("K %d cycles, write recovery allows a PRE %d cycles after the WR", rules.acknowledge,
                 rules.wr_to_pre)
    rng = random.Random(4801)
    banks = [Bank(0, 0, 2, 0), Bank(1, 1, 7, 2), Bank(0, 1, 4, 3), Bank(1, 0, 6, 1)]

    for index, bank in enumerate(banks):
        await env.drain()
        await env.cycles(IDLE_CYCLES)
        since = env.now()
        await env.write(index % NUM_PORTS, located(env, bank, 0x60 + index, 3 * index), random_bytes(rng, LINE),
                        awid=index % NUM_PORTS)
        await env.drain()
        await env.cycles(QUIET_CYCLES)
        env.log.info("lone write to %s from cycle %d: %s", bank, since,
                     " ".join(f"{command.kind.name}@{cycle}" for cycle, command in watch.commands(bank, since=since)))
        check_close(env, watch, rules, bank, since, [])

    # Send two lone writes to one sub-channel close together, so that one close can delay the other
    since = env.now()
    pair = [Bank(0, 0, 3, 2), Bank(0, 1, 5, 0)]
    for index, bank in enumerate(pair):
        env.masters[index].init_write(located(env, bank, 0x70, 9), random_bytes(rng, LINE), awid=index)
        await env.cycles(1)
    await env.drain()
    await env.cycles(QUIET_CYCLES)
    idle = idle_closes(watch, pair, since)
    for bank in pair:
        check_close(env, watch, rules, bank, since, [], idle=idle)

    await env.wait_idle()
    env.check_device_contents()
    env.finish()


async def merge_port(env, port, rng, banks, count):
    """Random reads and partial writes to two rows of the given banks, with idle stretches."""
    master = env.masters[port]
    window = Outstanding(4)
    for _ in range(count):
        await window.admit()
        address = rng.choice(banks).address(rng.randrange(2), rng.randrange(16))
        choice = rng.random()
        if choice < 0.5:
            event = master.init_read(address, LINE, arid=rng.randrange(4))
        elif choice < 0.75:
            half = LINE // 2
            event = master.init_write(address + half * rng.randrange(2), random_bytes(rng, half),
                                      awid=rng.randrange(4))
        else:
            offset = 8 * rng.randrange(8)
            event = master.init_write(address + offset, random_bytes(rng, 8), awid=rng.randrange(4))
        window.add(event)
        if rng.random() < 0.4:
            await env.cycles(rng.randrange(10, 60))
    await window.finish()


def check_merge_reads(env, watch, label):
    """Judge the last RD of a line before each of its WRs, when every write is partial, and count them."""
    merges = 0
    for bank, history in watch.history.items():
        row = None
        pending = {}
        for cycle, _, command in history:
            if command.kind == Cmd.ACT:
                row = command.row
                continue
            if command.kind not in COLUMN_KINDS:
                continue
            line = (row, command.col)
            if command.kind == Cmd.RD:
                pending[line] = (cycle, command)
                continue
            found = pending.pop(line, None)
            if found is None:
                continue
            merges += 1
            if found[1].ap:
                env.scoreboard.error(f"{label}: RD with ap at cycle {found[0]} to {bank} row {row:#x} column "
                                     f"{command.col >> 4}, followed by the WR of a partial write to that line at cycle "
                                     f"{cycle}")
    return merges


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3])
async def random_merge_reads_keep_their_row(dut, seed):
    """Random reads and partial writes on few banks: no merge RD carries ap, and every bank closes once idle."""
    env, watch, reads, rules = await started(dut, f"merge_{seed}")
    rng = random.Random(4900 + seed)
    banks = list(dict.fromkeys(Bank(rng.randrange(2), rng.randrange(2), rng.randrange(NUM_BG),
                                    rng.randrange(NUM_BANK)) for _ in range(3)))
    env.log.info("seed %d: banks %s", seed, ", ".join(str(bank) for bank in banks))

    # Run rounds of traffic with quiet gaps
    for round_index in range(4):
        count = rng.randint(4, 12)
        tasks = [cocotb.start_soon(merge_port(env, port, random.Random(rng.random()), banks, count))
                 for port in range(NUM_PORTS)]
        await Combine(*tasks)
        await env.drain()
        quiet_from = max(env.now(), watch.last_column + rules.wr_to_pre)
        await env.cycles(quiet_from + QUIET_CYCLES - env.now())
        env.log.info("round %d: %d requests per port, %d banks open %d cycles after cycle %d", round_index, count,
                     len(watch.open), QUIET_CYCLES, quiet_from)
        for bank, row in sorted(watch.open.items(), key=lambda item: str(item[0])):
            env.scoreboard.error(f"seed {seed} round {round_index}: {bank} open at row {row:#x} {QUIET_CYCLES} "
                                 f"cycles after cycle {quiet_from}")

    # Check the merge reads and the device contents
    merges = check_merge_reads(env, watch, f"seed {seed}")
    env.log.info("seed %d: %d merge reads judged, %d column commands with ap", seed, merges, watch.ap_commands)
    if not merges:
        env.scoreboard.error(f"seed {seed}: no merge read found in the DFI stream")
    await env.wait_idle()
    env.check_device_contents()
    env.finish()


class PortLoad:
    """Requests outstanding at the ports, per bank, and the PREs of banks with none."""

    def __init__(self, env, watch, rules):
        self.env = env
        self.watch = watch
        self.rules = rules
        self.count = defaultdict(int)
        self.idle_closes = 0
        self.busy_closes = 0
        watch.listeners.append(self.on_command)

    def add(self, bank, event):
        self.count[bank] += 1
        cocotb.start_soon(self.finish(bank, event))

    async def finish(self, bank, event):
        await event.wait()
        self.count[bank] -= 1

    def on_command(self, subch, cycle, command, banks):
        if command.kind != Cmd.PRE:
            return
        if self.count[banks[0]]:
            self.busy_closes += 1
            return
        self.idle_closes += 1

        # Expect the PRE of an idle bank no earlier than one cycle after the rules allow it
        allowed = self.watch.close_allowed(banks[0], cycle, self.rules)
        if cycle < allowed + 1:
            self.env.scoreboard.error(f"{banks[0]} with no request at the ports takes a PRE at cycle {cycle}, "
                                      f"before cycle {allowed + 1}, one cycle after the timing rules allow it")


async def random_port(env, port, rng, banks, count, load):
    """Random reads, full writes and partial writes to a few rows of the given banks."""
    master = env.masters[port]
    window = Outstanding(4)
    for _ in range(count):
        await window.admit()
        bank = rng.choice(banks)
        address = bank.address(rng.randrange(4), rng.randrange(128))
        choice = rng.random()
        if choice < 0.5:
            event = master.init_read(address, LINE, arid=rng.randrange(4))
        elif choice < 0.85:
            event = master.init_write(address, random_bytes(rng, LINE), awid=rng.randrange(4))
        else:
            offset = 8 * rng.randrange(8)
            event = master.init_write(address + offset, random_bytes(rng, 8), awid=rng.randrange(4))
        load.add(bank, event)
        window.add(event)
        if rng.random() < 0.3:
            await env.cycles(rng.randrange(1, 12))
    await window.finish()


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3])
async def random_traffic_with_idle_gaps(dut, seed):
    """Random traffic to a few banks leaves no bank open after each idle gap."""
    env, watch, reads, rules = await started(dut, f"random_{seed}")
    rng = random.Random(4500 + seed)
    banks = [Bank(subch, rank, rng.randrange(NUM_BG), rng.randrange(NUM_BANK)) for subch in range(2)
             for rank in range(2)]
    banks += [Bank(rng.randrange(2), rng.randrange(2), rng.randrange(NUM_BG), rng.randrange(NUM_BANK))
              for _ in range(2)]
    banks = list(dict.fromkeys(banks))
    load = PortLoad(env, watch, rules)
    last_column = {"cycle": 0}

    def on_column(subch, cycle, command, _banks):
        if command.kind in (Cmd.RD, Cmd.WR):
            last_column["cycle"] = cycle

    watch.listeners.append(on_column)
    env.log.info("seed %d: banks %s", seed, ", ".join(str(bank) for bank in banks))

    # Run rounds of traffic, each followed by an idle gap
    for round_index in range(5):
        count = rng.randint(4, 10)
        tasks = [cocotb.start_soon(random_port(env, port, random.Random(rng.random()), banks, count, load))
                 for port in range(NUM_PORTS)]
        await Combine(*tasks)
        await env.drain()
        gap = rng.randint(QUIET_CYCLES + 20, QUIET_CYCLES + 150)
        quiet_from = max(env.now(), last_column["cycle"] + rules.wr_to_pre)
        await env.cycles(quiet_from + gap - env.now())

        # Check that no bank of either sub-channel is open
        still_open = sorted(watch.open.items(), key=lambda item: str(item[0]))
        env.log.info("round %d: %d requests per port, %d idle cycles from cycle %d, %d banks open", round_index,
                     count, gap, quiet_from, len(still_open))
        for bank, row in still_open:
            last_cycle, _, last_command = watch.history[bank][-1]
            env.scoreboard.error(f"seed {seed} round {round_index}: {bank} open at row {row:#x} after {gap} idle "
                                 f"cycles from cycle {quiet_from} (last {last_command.kind.name} at cycle "
                                 f"{last_cycle})")

    # Check the device contents and the close counts
    await env.wait_idle()
    env.check_device_contents()
    env.log.info("seed %d: %d PREs with no request to the bank at the ports, %d with one, %d column commands "
                 "with ap", seed, load.idle_closes, load.busy_closes, watch.ap_commands)
    env.finish()

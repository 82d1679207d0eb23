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

# A read's entry is freed some cycles after its data comes back (decode and release), and the
# close is picked from readiness taken a few cycles before it is shown, so allow this many cycles
# beyond the later of the timing rules and the data reaching the port
FREE_SLACK = 8

CLOSE_KINDS = (Cmd.PRE, Cmd.PRESB, Cmd.PREAB)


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

    def __init__(self, timing):
        self.timing = timing
        self.ras = cdiv(timing.RAS)
        self.rtp = cdiv(timing.RTP - 2)
        self.wr_to_pre = cdiv(timing.CWL + BURST_PHASES + timing.WR - 2)
        self.read_data = cdiv(timing.CL + BURST_PHASES)
        self.write_data = cdiv(timing.CWL + BURST_PHASES)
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
        self.listeners = []
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        cycle = t // PHASES
        kind = command.kind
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
        """Last cycle at which the timing rules hold a PRE back, from the commands before a cycle."""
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
            if command.kind in CLOSE_KINDS or (command.kind in (Cmd.RD, Cmd.WR) and command.ap):
                return when, command
        return None, None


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


async def started(dut, name, auto_precharge=1):
    env = Env(dut, name)
    registers = {"REFRESH": env.regmap.pack("REFRESH", ENABLE=0)}
    if not auto_precharge:
        registers["SCHED"] = env.regmap.pack("SCHED", AUTO_PRECHARGE=0)
    await env.bring_up(registers=registers)
    return env, BankWatch(env), ReadWatch(env), Rules(env.phy.dimm.timing)


async def idle_read(env, reads, port, address, idle=IDLE_CYCLES):
    """Read one line once the block has been idle for the given cycles."""
    await env.drain()
    await env.cycles(idle)
    await env.read(port, address, LINE, arid=port)
    return reads.last(port)


def check_close(env, watch, rules, bank, since, reads, waiting=1, until=None):
    """Check that a bank closes after its last request, within the bound of the timing rules and its data.

    The close must come before the cycle until, when given. Returns the cycle of the close, or None.
    """
    closed, command = watch.close_after(bank, since, until)
    if closed is None:
        end = env.now() if until is None else until
        row = watch.open_at(bank, end)
        last_cycle, _, last_command = [entry for entry in watch.history[bank] if entry[0] < end][-1]
        env.scoreboard.error(f"{bank} is still open at row {row:#x} at cycle {end}, with no request queued to "
                             f"it after its {last_command.kind.name} at cycle {last_cycle}")
        return None

    # Find what the close must wait for
    allowed = watch.close_allowed(bank, closed, rules)
    freed = [read.first_beat for read in reads if read.first_beat is not None]
    for cycle, seen in watch.commands(bank, since=since, until=closed - 1):
        if seen.kind == Cmd.RD:
            freed.append(cycle + rules.read_data)
        elif seen.kind == Cmd.WR:
            freed.append(cycle + rules.write_data)
    freed = max(freed, default=allowed)
    bound = max(allowed + 1, freed) + FREE_SLACK + waiting - 1
    how = f"{command.kind.name}{' with ap' if command.ap else ''}"
    env.log.info("%s closed by %s at cycle %d: rules allow cycle %d, data in by cycle %d, bound %d",
                 bank, how, closed, allowed, freed, bound)

    if command.kind == Cmd.PRE and closed < allowed + 1:
        env.scoreboard.error(f"{bank} takes its PRE at cycle {closed}, before cycle {allowed + 1}, one cycle "
                             f"after the timing rules allow it")
    if closed > bound:
        env.scoreboard.error(f"{bank} closed by {how} at cycle {closed}, expected by cycle {bound} (rules allow "
                             f"cycle {allowed}, data in by cycle {freed})")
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
    check_close(env, watch, rules, bank, first.accepted, [first], until=second.accepted)
    for other, read in touched:
        check_close(env, watch, rules, other, read.accepted, [read])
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
    for bank in lone_reads + lone_writes + pairs:
        served = [read for _, address in addresses[bank] for read in reads.of(address)]
        waiting = sum(1 for other in row if other.subch == bank.subch)
        check_close(env, watch, rules, bank, start, served, waiting=waiting)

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

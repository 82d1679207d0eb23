"""Starved queue entries keep their row and their bank."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.refmodel import RESP_OKAY
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.starvation import ADMIT_SLACK, COLUMN_STEP, StarvationCheck
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
AGE_CAP = 96
ROUND_CYCLES = 900


class ColumnCycle:
    """Lines of one row, taken in turn so that no two requests in flight share a line."""

    def __init__(self, first, count, **where):
        self.where = where
        self.columns = list(range(first, first + count))
        self.next = 0

    def take(self):
        column = self.columns[self.next % len(self.columns)]
        self.next += 1
        return line_address(col=column, **self.where)


def registers(env, batch, limit):
    regmap = env.regmap
    return {
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=AGE_CAP),
        "BATCH": regmap.pack("BATCH", **batch),
        "BATCH_LIMIT": regmap.pack("BATCH_LIMIT", **limit),
        # Refresh would close rows for its own reasons and hide the rule
        "REFRESH": regmap.pack("REFRESH", ENABLE=0, POSTPONE_MAX=4, PULLIN_MAX=4),
    }


async def stream(env, port, rng, sources, stop, outstanding, write=False):
    """Keep single-line requests from the given column cycles in flight until stop is set."""
    window = Outstanding(outstanding)
    master = env.masters[port]
    while not stop["now"]:
        await window.admit()
        address = rng.choice(sources).take()
        if write:
            window.add(master.init_write(address, random_bytes(rng, LINE), awid=rng.randrange(4)))
        else:
            window.add(master.init_read(address, LINE, arid=rng.randrange(4)))
    await window.finish()


async def read_back(env, lines):
    """Read every line once and compare with the data written."""
    for index, (address, data) in enumerate(lines):
        result = await env.read(index % 4, address, LINE, arid=7)
        if result.data != data:
            env.scoreboard.error(f"line {address:#x} reads other data than the starved write left")


@cocotb.test()
async def starved_write_keeps_its_row(dut):
    """A write past the age cap keeps its opened row while a read stream wants another row of the bank."""
    env = Env(dut, "starved_write_row")
    await env.bring_up(registers=registers(
        env,
        {"WR_HIGH": 4, "WR_LOW": 1, "BATCH_MIN": 2},
        {"RD_MAX": 16, "WR_MAX": 2, "CYCLES_MAX": 64},
    ))
    check = StarvationCheck(env, AGE_CAP)
    rng = random.Random(7101)
    stop = {"now": False}

    # Read a row of bank B and another bank, and write a third bank, to keep short batches turning
    bank_b = {"subch": 0, "rank": 0, "bg": 2, "bank": 1}
    hits_b = ColumnCycle(0, 64, row=200, **bank_b)
    hits_c = ColumnCycle(0, 64, subch=0, rank=0, bg=5, bank=3, row=300)
    writes_d = ColumnCycle(64, 64, subch=0, rank=0, bg=6, bank=2, row=400)
    tasks = [
        cocotb.start_soon(stream(env, 0, random.Random(rng.random()), [hits_b], stop, 6)),
        cocotb.start_soon(stream(env, 1, random.Random(rng.random()), [hits_b, hits_c], stop, 6)),
        cocotb.start_soon(stream(env, 3, random.Random(rng.random()), [writes_d], stop, 6, write=True)),
    ]
    await env.cycles(300)

    # Write one line of a new row of bank B in each round
    written = []
    for number in range(4):
        address = line_address(row=100 + number, col=3 + number, **bank_b)
        data = random_bytes(rng, LINE)
        env.log.info("round %d: write %#x to row %d of bank B at cycle %d", number, address, 100 + number, env.now())
        await env.write(2, address, data, awid=1)
        written.append((address, data))
        await env.cycles(ROUND_CYCLES)
        served = [e for e in check.entries if e.address == address and e.kind == Cmd.WR]
        if served and served[-1].served is not None:
            env.log.info("round %d: the write issued %d cycles after its AW", number,
                         served[-1].served // PHASES - served[-1].accepted)
        else:
            env.log.info("round %d: the write has not issued after %d cycles", number, ROUND_CYCLES)

    stop["now"] = True
    await Combine(*tasks)
    await env.drain()
    await read_back(env, written)
    await env.drain()
    await env.wait_idle()
    check.report(env.scoreboard)
    env.finish()


@cocotb.test()
async def starved_miss_keeps_its_bank(dut):
    """A read miss past the age cap gets its bank before a younger miss to another row of it."""
    env = Env(dut, "starved_miss_bank")
    await env.bring_up(registers=registers(
        env,
        {"WR_HIGH": 4, "WR_LOW": 1, "BATCH_MIN": 2},
        {"RD_MAX": 16, "WR_MAX": 4, "CYCLES_MAX": 64},
    ))
    check = StarvationCheck(env, AGE_CAP)
    rng = random.Random(7201)
    stop = {"now": False}

    # Keep row 500 of bank B open with read and write hits
    bank_b = {"subch": 1, "rank": 1, "bg": 4, "bank": 2}
    read_hits = ColumnCycle(0, 64, row=500, **bank_b)
    write_hits = ColumnCycle(64, 64, row=500, **bank_b)
    tasks = [
        cocotb.start_soon(stream(env, 0, random.Random(rng.random()), [read_hits], stop, 4)),
        cocotb.start_soon(stream(env, 3, random.Random(rng.random()), [write_hits], stop, 4, write=True)),
    ]
    await env.cycles(300)

    # Send a read miss, then a younger miss of either direction to a third row
    written = []
    for number in range(4):
        starved = line_address(row=600 + number, col=number, **bank_b)
        younger = line_address(row=700 + number, col=number, **bank_b)
        env.log.info("round %d: read miss %#x at cycle %d", number, starved, env.now())
        read_task = cocotb.start_soon(env.read(1, starved, LINE, arid=2))
        await env.cycles(AGE_CAP // 2)
        if number % 2 == 0:
            data = random_bytes(rng, LINE)
            env.log.info("round %d: younger write miss %#x at cycle %d", number, younger, env.now())
            await env.write(2, younger, data, awid=3)
            written.append((younger, data))
        else:
            env.log.info("round %d: younger read miss %#x at cycle %d", number, younger, env.now())
            await env.read(2, younger, LINE, arid=3)
        await read_task
        env.log.info("round %d: the starved read returned at cycle %d", number, env.now())
        await env.cycles(ROUND_CYCLES // 2)

    stop["now"] = True
    await Combine(*tasks)
    await env.drain()
    await read_back(env, written)
    await env.drain()
    await env.wait_idle()
    check.report(env.scoreboard)
    env.finish()


# Two banks of sub-channel A in different bank groups, each kept open at its own row
BANK_X = {"subch": 0, "rank": 0, "bg": 1, "bank": 2}
BANK_Y = {"subch": 0, "rank": 0, "bg": 5, "bank": 1}
STREAM_ROW_X = 40
STREAM_ROW_Y = 60
STREAM_COLUMNS = 64
# A read hit waits only for its data slot, while a write hit waits for the bank group's write-to-write
# delay, so a read stream needs more requests queued to keep a hit waiting in its bank
STREAM_QUEUED = {Cmd.WR: 4, Cmd.RD: 12}
PAIR_AGE_CAP = 256
WARM_UP_CYCLES = 200


class PacedStream:
    """Single-line requests to one row, with at most a few waiting for their column command.

    A write's B comes at admission, so an AXI window would not bound the queued writes. The
    stream counts the column commands of its bank on the DFI instead, which keeps its requests
    well inside the age cap while the bank always holds a waiting row hit.
    """

    def __init__(self, env, port, rng, row, where, write):
        self.env = env
        self.port = port
        self.rng = rng
        self.where = where
        self.kind = Cmd.WR if write else Cmd.RD
        self.lines = ColumnCycle(0, STREAM_COLUMNS, row=row, **where)
        self.sent = 0
        self.served = 0
        self.events = []
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if (command.kind == self.kind and subch == self.where["subch"] and command.rank == self.where["rank"]
                and command.bg == self.where["bg"] and command.bank == self.where["bank"]
                and command.col // COLUMN_STEP < STREAM_COLUMNS):
            self.served += 1

    async def run(self, stop):
        master = self.env.masters[self.port]
        while not stop["now"]:
            if self.sent - self.served < STREAM_QUEUED[self.kind]:
                address = self.lines.take()
                if self.kind == Cmd.WR:
                    event = master.init_write(address, random_bytes(self.rng, LINE), awid=self.rng.randrange(4))
                else:
                    event = master.init_read(address, LINE, arid=self.rng.randrange(4))
                self.events.append(event)
                self.sent += 1
            await self.env.cycles(1)
        for event in self.events:
            await event.wait()


def columns_in_window(log, check, target, start, age_cap):
    """Count the column commands of the target's direction to its bank from cycle start to its own.

    A command to another row than the target's is a violation unless an entry on the open row
    may be past the age cap, because a starved row hit keeps the row.
    """
    key = target.bank_key
    end = target.served
    open_row = None
    taken = 0
    violations = []
    for subch, t, command in log.entries:
        if subch != key[0]:
            continue
        if (subch, command.rank, command.bg, command.bank) != key and command.kind not in (Cmd.PRESB, Cmd.PREAB):
            continue
        if end is not None and t >= end:
            break

        # Follow the bank's open row
        if command.kind == Cmd.ACT:
            open_row = command.row
            continue
        if command.kind == Cmd.PRE or (command.kind == Cmd.PRESB and command.rank == key[1]
                                       and command.bank == key[3]):
            open_row = None
            continue
        if command.kind == Cmd.PREAB and command.rank == key[1]:
            open_row = None
            continue
        if command.kind not in (Cmd.RD, Cmd.WR):
            continue
        closes = command.ap
        if command.kind != target.kind or t // PHASES < start or open_row == target.row:
            if closes:
                open_row = None
            continue

        # Judge a column command to the other row
        taken += 1
        cycle = t // PHASES
        starved_hits = [e for e in check.entries
                        if e.bank_key == key and e.row == open_row and e.accepted <= cycle
                        and (e.served is None or e.served >= t) and cycle > e.accepted + age_cap]
        if not starved_hits:
            violations.append(f"cycle {cycle}: {command.kind.name} to column {command.col // COLUMN_STEP} of "
                              f"row {open_row} in bank {key}, which holds no starved row hit, while "
                              f"{target.describe()} is past the age cap")
        if closes:
            open_row = None
    return taken, violations


def find_entry(check, address, kind):
    found = [e for e in check.entries if e.address == address and e.kind == kind]
    return found[-1] if found else None


async def starved_pair(dut, name, seed, write):
    """Keep banks X and Y open with paced streams, then starve a miss to each, the one to X first."""
    env = Env(dut, name)
    batch = {"WR_HIGH": 4, "WR_LOW": 1, "BATCH_MIN": 2}
    limit = {"RD_MAX": 16, "WR_MAX": 16, "CYCLES_MAX": 64}
    programmed = registers(env, batch, limit)
    programmed["SCHED"] = env.regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=PAIR_AGE_CAP)
    await env.bring_up(registers=programmed)
    check = StarvationCheck(env, PAIR_AGE_CAP)
    log = CommandLog(env)
    rng = random.Random(seed)
    stop = {"now": False}
    kind = Cmd.WR if write else Cmd.RD

    # Start one stream on each bank
    streams = [
        PacedStream(env, 0, random.Random(rng.random()), STREAM_ROW_X, BANK_X, write),
        PacedStream(env, 1, random.Random(rng.random()), STREAM_ROW_Y, BANK_Y, write),
    ]
    tasks = [cocotb.start_soon(stream.run(stop)) for stream in streams]
    await env.cycles(WARM_UP_CYCLES)

    # Send the miss to X, then the miss to Y
    miss_x = line_address(row=STREAM_ROW_X + 1, col=100, **BANK_X)
    miss_y = line_address(row=STREAM_ROW_Y + 1, col=101, **BANK_Y)
    data = {miss_x: random_bytes(rng, LINE), miss_y: random_bytes(rng, LINE)}
    starts = {}
    if write:
        for port, address in ((2, miss_x), (3, miss_y)):
            env.log.info("write miss %#x on port %d at cycle %d", address, port, env.now())
            result = await env.write(port, address, data[address], awid=1)
            starts[address] = env.now() + PAIR_AGE_CAP + 4
            env.log.info("B of %#x at cycle %d", address, env.now())
            if result.resp != RESP_OKAY:
                env.scoreboard.error(f"write miss {address:#x} answered {result.resp}")
    else:
        reads = []
        for port, address in ((2, miss_x), (3, miss_y)):
            env.log.info("read miss %#x on port %d at cycle %d", address, port, env.now())
            reads.append(cocotb.start_soon(env.read(port, address, LINE, arid=1)))
            await env.cycles(4)

    # Wait for both column commands while the streams run
    sent = env.now()
    targets = {}
    while env.now() - sent < COMPLETION_LIMIT:
        targets = {address: find_entry(check, address, kind) for address in (miss_x, miss_y)}
        if all(t is not None and t.served is not None for t in targets.values()):
            break
        await env.cycles(50)
    stop["now"] = True
    await Combine(*tasks)
    if not write:
        await Combine(*reads)
    await env.drain()

    # Judge both banks from the fourth cycle after each miss became starved
    for label, address in (("X", miss_x), ("Y", miss_y)):
        target = targets.get(address)
        if target is None or target.served is None:
            env.scoreboard.error(f"miss {address:#x} to bank {label} reached no column command")
            continue
        if write:
            start = starts[address]
        else:
            # A read shows no admission at the ports, so the age counts from the AR handshake plus the
            # slack that the starvation check allows for admission
            start = target.accepted + PAIR_AGE_CAP + ADMIT_SLACK + 4
        served = target.served // PHASES
        if served < start:
            env.scoreboard.error(f"bank {label}: the miss issued at cycle {served}, before the check starts at "
                                 f"cycle {start}, so the stream did not keep the bank open")
            continue
        if served - target.accepted > COMPLETION_LIMIT:
            env.scoreboard.error(f"bank {label}: the miss took {served - target.accepted} cycles")
        before = [t for s, t, c in log.entries
                  if (s, c.rank, c.bg, c.bank) == target.bank_key and c.kind == kind
                  and start - 100 <= t // PHASES < start]
        if not before:
            env.scoreboard.error(f"bank {label}: no {kind.name} to the stream row in the 100 cycles before "
                                 f"cycle {start}, so the rule was not exercised")
        taken, violations = columns_in_window(log, check, target, start, PAIR_AGE_CAP)
        env.log.info("bank %s: %d stream %s commands before cycle %d, %d from there to the miss at cycle %d, "
                     "%d violations", label, len(before), kind.name, start, taken, served, len(violations))
        for text in violations:
            env.scoreboard.error(text)

    # Read both lines back
    if write:
        await read_back(env, [(miss_x, data[miss_x]), (miss_y, data[miss_y])])
    await env.drain()
    await env.wait_idle()
    check.report(env.scoreboard)
    env.finish()


@cocotb.test()
async def younger_starved_write_stops_its_bank(dut):
    """A starved write that is not the oldest stops the write hits of another row in its bank."""
    await starved_pair(dut, "younger_starved_write", 7301, write=True)


@cocotb.test()
async def younger_starved_read_stops_its_bank(dut):
    """A starved read that is not the oldest stops the read hits of another row in its bank."""
    await starved_pair(dut, "younger_starved_read", 7401, write=False)

"""Port writes beside a stream of write-backs."""

import random

import cocotb

from mdc_tb.commands import CommandLog
from mdc_tb.ddr5 import Cmd
from mdc_tb.faults import LINE, data_under_stuck_device, line_at, start
from mdc_tb.refmodel import RESP_OKAY
from mdc_tb.regs import RegisterMap
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.traffic import Outstanding, random_bytes

FAULT_SUBCH = 0
FAULT_RANK = 0
WRITE_RANK = 1
STUCK_DEVICE = 3
STUCK_VALUE = 0x0
READ_PORTS = (0, 1, 2)
WRITE_PORT = 3
WRITE_GAP = 32
READ_COLUMNS = 32
REPORT_CYCLES = 2000
BULK_QUEUED = 12
LAG_LIMIT = 16

# Run the reads past the completion bound, so that a write held off for the whole stream is caught
LONG_STREAM_CYCLES = COMPLETION_LIMIT + 600


def read_lines(env):
    """Lines of the faulty rank, one open row per bank, so that the reads run as row hits."""
    return [line_at(env, subch=FAULT_SUBCH, rank=FAULT_RANK, bg=bg, bank=bank, row=10 + bank, col=col)
            for bg in range(8) for bank in range(4) for col in range(READ_COLUMNS)]


def write_line(env, number):
    """Line of the write stream on the other rank, each written once."""
    return line_at(env, subch=FAULT_SUBCH, rank=WRITE_RANK, bg=number % 8, bank=(number // 8) % 4,
                   row=200 + number // 4096, col=(number // 32) % 128)


class WriteBackLag:
    """RD less WR commands of the faulty rank, which is at least the write-backs still queued."""

    def __init__(self, env):
        self.count = 0
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if subch == FAULT_SUBCH and command.rank == FAULT_RANK:
            if command.kind == Cmd.RD:
                self.count += 1
            elif command.kind == Cmd.WR:
                self.count -= 1


async def reader(env, port, rng, lines, stop, counts, outstanding, lag=None):
    """Keep single-line reads in flight on one port until stop is set."""
    window = Outstanding(outstanding)
    master = env.masters[port]
    while not stop["now"]:
        await window.admit()
        while lag is not None and lag.count >= LAG_LIMIT and not stop["now"]:
            await env.cycles(1)
        window.add(master.init_read(rng.choice(lines) * LINE, LINE, arid=rng.randrange(4)))
        counts["reads"] += 1
    await window.finish()


async def writer(env, rng, stop, written, counts):
    """Send one single-line write at a time on the write port, a few cycles after the last B."""
    master = env.masters[WRITE_PORT]
    while not stop["now"]:
        line = write_line(env, counts["writes"] + 1)
        data = random_bytes(rng, LINE)
        written[line] = data
        counts["writes"] += 1
        await master.write(line * LINE, data, awid=rng.randrange(4))
        await env.cycles(rng.randrange(WRITE_GAP))


async def progress(env, stop, counts):
    """Log the streams and the longest write so far every few thousand cycles."""
    next_report = env.now() + REPORT_CYCLES
    while not stop["now"]:
        await env.cycles(16)
        if env.now() < next_report:
            continue
        next_report += REPORT_CYCLES
        latencies = env.scoreboard.write_latencies
        env.log.info("cycle %d: %d reads and %d writes sent, %d B returned, longest write %d cycles",
                     env.now(), counts["reads"], counts["writes"], len(latencies), max(latencies, default=0))


async def bulk_writer(env, port, rng, stop, written, counts):
    """Keep writes to the write rank queued for read-outs, but never more than BULK_QUEUED of them.

    B comes at admission, long before the WR, so the writes are counted from AW to their WR on the DFI.
    Otherwise they would fill the queue and hold the measured writes back for room.
    """
    master = env.masters[port]
    issued = {"count": 0}

    def on_command(subch, t, command):
        if subch == FAULT_SUBCH and command.kind == Cmd.WR and command.rank == WRITE_RANK:
            issued["count"] += 1

    env.phy.command_listeners.append(on_command)
    events = []
    number = 0
    while not stop["now"]:
        if number + counts["writes"] - issued["count"] >= BULK_QUEUED:
            await env.cycles(1)
            continue
        line = line_at(env, subch=FAULT_SUBCH, rank=WRITE_RANK, bg=number % 8, bank=(number // 8) % 4,
                       row=400 + number // 4096, col=(number // 32) % 128)
        written[line] = random_bytes(rng, LINE)
        events.append(master.init_write(line * LINE, written[line], awid=rng.randrange(4)))
        number += 1
    for event in events:
        await event.wait()


async def stream_beside_write_backs(dut, name, registers, read_outstanding, cycles, urgent=False,
                                    read_ports=READ_PORTS, bulk_port=None, read_delay_cycles=0):
    """Read a rank with a stuck device on three ports while the fourth port writes; returns the bench,
    the cycles from AW to B of the idle write and of every write of the stream."""
    bench = await start(dut, name, auto_retire=False, registers=registers, read_delay_cycles=read_delay_cycles)
    env = bench.env
    rng = random.Random(9101)
    commands = CommandLog(env)

    # Measure one write on an idle block
    first = write_line(env, 0)
    written = {first: random_bytes(rng, LINE)}
    result = await env.write(WRITE_PORT, first * LINE, written[first], awid=0)
    idle_write = env.scoreboard.write_latencies[-1]
    env.log.info("idle write: B %d cycles after AW, %s", idle_write, result.resp)
    if result.resp != RESP_OKAY:
        env.scoreboard.error(f"idle write answered {result.resp}")

    # Preload the read lines and stick the device
    lines = read_lines(env)
    for line in lines:
        bench.preload(line, data_under_stuck_device(rng, STUCK_DEVICE, STUCK_VALUE))
    env.phy.dimm.subch[FAULT_SUBCH].set_device_fault(FAULT_RANK, STUCK_DEVICE, "stuck", STUCK_VALUE)
    env.log.info("%d lines preloaded, device %d of sub-channel %d rank %d stuck at %#x", len(lines),
                 STUCK_DEVICE, FAULT_SUBCH, FAULT_RANK, STUCK_VALUE)

    # Run the read and write streams
    env.dut.urgent.value = (1 << WRITE_PORT) if urgent else 0
    stop = {"now": False}
    counts = {"reads": 0, "writes": 0}
    began = env.now()
    lag = WriteBackLag(env) if bulk_port is not None else None
    tasks = [cocotb.start_soon(reader(env, port, random.Random(rng.random()), lines, stop, counts, read_outstanding,
                                      lag))
             for port in read_ports]
    if bulk_port is not None:
        tasks.append(cocotb.start_soon(bulk_writer(env, bulk_port, random.Random(rng.random()), stop, written,
                                                   counts)))
    tasks.append(cocotb.start_soon(writer(env, random.Random(rng.random()), stop, written, counts)))
    tasks.append(cocotb.start_soon(progress(env, stop, counts)))
    await env.cycles(cycles)
    stop["now"] = True
    stream_end = env.now()
    for task in tasks:
        await task
    await env.drain()
    env.dut.urgent.value = 0
    env.log.info("streams ran from cycle %d to %d and drained at cycle %d", began, stream_end, env.now())
    latencies = env.scoreboard.ports[WRITE_PORT].write_latencies[1:]
    env.log.info("%d writes, longest %d cycles from AW to B, idle %d", len(latencies), max(latencies, default=0),
                 idle_write)
    if len(latencies) < cycles // 1000:
        env.scoreboard.error(f"only {len(latencies)} writes completed in a stream of {cycles} cycles")

    # Check the verdicts, write-backs, log, counters and device slots
    await bench.check_all(expect_overflow=True)
    reads = commands.select((Cmd.RD,), FAULT_SUBCH, FAULT_RANK)
    write_backs = commands.select((Cmd.WR,), FAULT_SUBCH, FAULT_RANK)
    corrected = sum(1 for _, subch, _, _, outcome in bench.observer.outcomes
                    if subch == FAULT_SUBCH and outcome.write_back)
    env.log.info("sub-channel %d rank %d: %d RD, %d WR, %d lines corrected and written back", FAULT_SUBCH,
                 FAULT_RANK, len(reads), len(write_backs), corrected)
    if not len(reads) == len(write_backs) == corrected:
        env.scoreboard.error(f"{len(reads)} reads of the faulty rank, {corrected} corrected, {len(write_backs)} "
                             f"write-backs: every read must be corrected and written back once")

    # Decode the written lines from the device model
    env.check_device_contents(list(written))
    return env, idle_write, latencies


@cocotb.test()
async def writes_complete_beside_write_backs(dut):
    """Every write completes within the completion bound while every read of the rank is written back.

    The high watermark and batch limits are set out of reach, so a read batch lasts until the queue
    holds only write-backs or one of them presses, which keeps corrected lines arriving longest.
    """
    regmap = RegisterMap()
    env, _, latencies = await stream_beside_write_backs(dut, "wb_completion", {
        "BATCH": regmap.pack("BATCH", WR_HIGH=127, WR_LOW=4, BATCH_MIN=8),
        "BATCH_LIMIT": regmap.pack("BATCH_LIMIT", RD_MAX=255, WR_MAX=32, CYCLES_MAX=4095),
    }, 16, LONG_STREAM_CYCLES)
    longest = max(latencies, default=0)
    if longest > COMPLETION_LIMIT:
        env.scoreboard.error(f"a write took {longest} cycles from AW to B, the completion bound is {COMPLETION_LIMIT}")
    env.finish()


# Longest run of cycles with write admission closed, from Write data buffer
WRITE_CLOSED_MAX = 16
BOUND_STREAM_CYCLES = 4000


@cocotb.test()
async def writes_admitted_within_the_buffer_bound(dut):
    """An urgent write waits for admission no longer than write admission can stay closed.

    Each read port keeps six reads in flight, so the queue never fills, and the write port is urgent,
    so that nothing but the write data buffer holds its line back from admission.
    """
    env, idle, latencies = await stream_beside_write_backs(dut, "wb_bound", {}, 6, BOUND_STREAM_CYCLES, urgent=True)
    waits = sorted(latency - idle for latency in latencies)
    late = [wait for wait in waits if wait > WRITE_CLOSED_MAX]
    env.log.info("%d writes, waits beyond the idle write: median %d, longest %d cycles, %d above %d", len(waits),
                 waits[len(waits) // 2] if waits else 0, waits[-1] if waits else 0, len(late), WRITE_CLOSED_MAX)
    if late:
        env.scoreboard.error(f"{len(late)} writes waited longer than {WRITE_CLOSED_MAX} cycles beyond the idle "
                             f"write, the longest {late[-1]} cycles")
    env.finish()


TURN_STREAM_CYCLES = 4000
TURN_BATCH = 8
TURN_READ_DELAY = 2
TURN_CLOSED = 8


@cocotb.test()
async def urgent_writes_in_turns_beside_waiting_write_backs(dut):
    """Write admission opens in turns while corrected lines wait for the buffer's RAM.

    Batches of eight column commands make a change from reads to writes every few dozen cycles, and the
    PHY adds two cycles to the read data, so the corrected lines of each read batch arrive while the first
    writes of the next are read out. A third port keeps writes
    queued for those read-outs, so corrected lines wait in the store and write admission can stay closed
    until a turn. The reads are held back while the faulty rank owes LAG_LIMIT write-backs, so that the
    queue never fills. The urgent writer's lines must still be admitted within the buffer's bound.
    """
    regmap = RegisterMap()
    env, idle, latencies = await stream_beside_write_backs(dut, "wb_turn", {
        "BATCH": regmap.pack("BATCH", WR_HIGH=TURN_BATCH, WR_LOW=0, BATCH_MIN=TURN_BATCH),
        "BATCH_LIMIT": regmap.pack("BATCH_LIMIT", RD_MAX=TURN_BATCH, WR_MAX=TURN_BATCH, CYCLES_MAX=4095),
    }, 8, TURN_STREAM_CYCLES, urgent=True, read_ports=(0, 1), bulk_port=2, read_delay_cycles=TURN_READ_DELAY)

    # Count the changes from reads to writes on the faulty sub-channel
    turns = env.phy.dimm.subch[FAULT_SUBCH].stats.get("turnarounds", 0)
    waits = sorted(latency - idle for latency in latencies)
    late = [wait for wait in waits if wait > WRITE_CLOSED_MAX]

    # Count the writes held for a whole closed run, which only a turn can then admit
    in_turns = sum(1 for wait in waits if TURN_CLOSED <= wait <= WRITE_CLOSED_MAX)
    env.log.info("%d turnarounds, %d urgent writes, waits beyond the idle write: median %d, longest %d cycles, "
                 "%d above %d, %d of %d or more", turns, len(waits), waits[len(waits) // 2] if waits else 0,
                 waits[-1] if waits else 0, len(late), WRITE_CLOSED_MAX, in_turns, TURN_CLOSED)
    if turns < TURN_STREAM_CYCLES // 100:
        env.scoreboard.error(f"only {turns} turnarounds in {TURN_STREAM_CYCLES} cycles, too few to crowd the buffer")
    if late:
        env.scoreboard.error(f"{len(late)} urgent writes waited longer than {WRITE_CLOSED_MAX} cycles beyond the idle "
                             f"write, the longest {late[-1]} cycles")
    env.finish()

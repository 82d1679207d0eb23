"""A re-read pressing on a write batch."""

import random

import cocotb

from mdc_tb.commands import CommandLog
from mdc_tb.ddr5 import Cmd
from mdc_tb.faults import LINE, fault_mask, line_at, start
from mdc_tb.traffic import Outstanding, random_bytes

SLACK_COMMANDS = 3
DECODE_CYCLES = 8
WR_MAX = 32


async def write_stream(env, port, rng, stop, outstanding=8):
    """Full-line writes to sub-channel A rank 0 until stop is set."""
    master = env.masters[port]
    window = Outstanding(outstanding)
    while not stop:
        await window.admit()
        line = line_at(env, subch=0, rank=0, bg=rng.randrange(8), bank=1 + rng.randrange(3),
                       row=41 + rng.randrange(2), col=rng.randrange(128))
        window.add(master.init_write(line * LINE, random_bytes(rng, LINE), awid=rng.randrange(4)))
    await window.finish()


async def reread_in_write_batch(dut, name, batch_min, transient, seed):
    """Read a failing line beside a steady write stream; count the WRs between its two reads."""
    bench = await start(dut, name, mark_count=0)
    env = bench.env
    regmap = env.regmap
    rng = random.Random(seed)

    # Let a waiting read, a pressing read, WR_MAX and BATCH_MIN alone shape the batches
    await env.write_reg("BATCH", regmap.pack("BATCH", WR_HIGH=127, WR_LOW=0, BATCH_MIN=batch_min))
    await env.write_reg("BATCH_LIMIT", regmap.pack("BATCH_LIMIT", RD_MAX=255, WR_MAX=WR_MAX, CYCLES_MAX=4095))
    commands = CommandLog(env)

    # The line read twice sits in another bank of the same rank
    target = line_at(env, subch=0, rank=0, bg=0, bank=0, row=40, col=5)
    bench.preload(target, random_bytes(rng, LINE))
    bench.read_fault(target, fault_mask(rng, [1, 6], "uncorrectable"), transient=transient)
    if not transient:
        bench.fail(target)

    # Start the write stream, then read the line while write batches run
    env.log.info("BATCH_MIN %d: write stream from three ports, then a read of a failing line", batch_min)
    stop = []
    streams = [cocotb.start_soon(write_stream(env, port, random.Random(seed + port), stop)) for port in (1, 2, 3)]
    await env.cycles(150)
    await env.read(0, target * LINE, LINE, arid=1)
    stop.append(True)
    for stream in streams:
        await stream
    await bench.check_all()

    # Find the two reads of the line and the writes issued between them
    subch, key = env.device_key(target)
    reads = [t for t, kind, _ in bench.observer.history[(subch, key)] if kind == "RD"]
    if len(reads) != 2:
        env.scoreboard.error(f"{len(reads)} reads of the failing line, expected 2")
        env.finish()
        return
    first, second = reads
    column = [(t, command.kind) for _, t, command in commands.select((Cmd.RD, Cmd.WR), subch=0,
                                                                      since=first + 1, until=second)]
    between = [t for t, kind in column if kind == Cmd.WR]
    other_reads = [t for t, kind in column if kind == Cmd.RD]
    armed = (bench.observer.data_edge(first) + DECODE_CYCLES) * 4
    before_armed = sum(1 for t in between if t < armed)
    env.log.info("first read at tCK %d, re-read at tCK %d, %d WRs between, %d of them before tCK %d",
                 first, second, len(between), before_armed, armed)
    if other_reads:
        env.scoreboard.error(f"RD at tCK {other_reads[0]} between the two reads of the line")
    if not between:
        env.scoreboard.error("no write batch ran between the two reads, so the case was not reached")
    elif len(between) < batch_min:
        env.scoreboard.error(f"the re-read ended the write batch after {len(between)} WRs, "
                             f"before BATCH_MIN {batch_min}")
    elif len(between) > max(batch_min, before_armed) + SLACK_COMMANDS:
        env.scoreboard.error(f"{len(between)} WRs before the re-read, expected the batch to end after "
                             f"{max(batch_min, before_armed)} and at most {SLACK_COMMANDS} more")
    env.finish()


@cocotb.test()
async def reread_waits_for_batch_min_writes(dut):
    """With BATCH_MIN 16 the re-read issues after 16 WRs of a write batch."""
    await reread_in_write_batch(dut, "reread_batch_16", 16, transient=True, seed=6101)


@cocotb.test()
async def reread_ends_write_batch_past_batch_min(dut):
    """With BATCH_MIN 2 the re-read ends the write batch soon after it is armed, and fails again."""
    await reread_in_write_batch(dut, "reread_batch_2", 2, transient=False, seed=6201)

"""Top-level tests of refresh, timing and starvation rules under one-sided traffic."""

import random
from collections import defaultdict

import cocotb
from cocotb.triggers import Combine

from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env
from mdc_tb.refmodel import RESP_OKAY
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64


def line_address(subch=0, rank=0, bg=0, bank=0, row=0, col=0):
    """Byte address of a line under the linear map with two ranks and no fold."""
    index = subch | (bg << 1) | (col << 4) | (bank << 11) | (rank << 13) | (row << 14)
    return index * LINE


async def read_stream(env, port, rng, pick_address, stop, outstanding):
    """Keep reads in flight on one port until stop is set."""
    window = Outstanding(outstanding)
    while not stop["now"]:
        await window.admit()
        window.add(env.masters[port].init_read(pick_address(rng), LINE, arid=rng.randrange(8)))
    await window.finish()


async def write_stream(env, port, rng, addresses, stop, outstanding):
    """Keep writes in flight on one port until stop is set."""
    window = Outstanding(outstanding)
    while not stop["now"]:
        await window.admit()
        window.add(env.masters[port].init_write(rng.choice(addresses), random_bytes(rng, LINE), awid=rng.randrange(8)))
    await window.finish()


@cocotb.test()
async def idle_rank_refreshed_on_time(dut):
    """A rank with no queued request is refreshed when a refresh is owed, while the other rank is busy."""
    refi_tck = 2000
    env = Env(dut, "idle_rank")
    await env.bring_up(registers={"T_REFI": refi_tck})
    refreshes = defaultdict(int)

    def on_command(subch, t, command):
        if command.kind == Cmd.REFAB:
            refreshes[(subch, command.rank)] += 1

    env.phy.command_listeners.append(on_command)
    start = env.now()
    rng = random.Random(1301)
    stop = {"now": False}

    # Keep rank 1 of both sub-channels busy
    def rank_one(local):
        return line_address(subch=local.randrange(2), rank=1, bg=local.randrange(8), bank=local.randrange(4),
                            row=local.randrange(512), col=local.randrange(128))

    streams = [cocotb.start_soon(read_stream(env, port, random.Random(rng.random()), rank_one, stop, 16))
               for port in (0, 1, 2)]
    await env.cycles(6000)
    elapsed = env.now() - start
    owed = elapsed // (refi_tck // 4)
    stop["now"] = True
    await Combine(*streams)
    await env.drain()

    # Compare the refreshes of the idle rank with what was owed
    for subch in range(2):
        env.log.info("sub-channel %d: %d refreshes of rank 0 and %d of rank 1, %d owed", subch,
                     refreshes[(subch, 0)], refreshes[(subch, 1)], owed)
        if refreshes[(subch, 0)] < owed - 1:
            env.scoreboard.error(f"sub-channel {subch}: idle rank 0 got {refreshes[(subch, 0)]} refreshes, "
                                 f"{owed} were owed")
    env.finish()


@cocotb.test()
async def row_cycle_longer_than_ras_plus_rp(dut):
    """Row misses in one bank keep T_RC when it is longer than T_RAS plus T_RP."""
    env = Env(dut, "long_trc")
    await env.bring_up(registers={"T_RC": 200})
    rng = random.Random(1311)
    stop = {"now": False}

    # Open a new row of one bank with nearly every read
    def one_bank(local):
        return line_address(subch=local.randrange(2), rank=0, bg=2, bank=1, row=local.randrange(64),
                            col=local.randrange(128))

    streams = [cocotb.start_soon(read_stream(env, port, random.Random(rng.random()), one_bank, stop, 8))
               for port in (0, 1, 2)]
    await env.cycles(3000)
    stop["now"] = True
    await Combine(*streams)
    await env.drain()
    for subch in env.phy.dimm.subch:
        env.log.info("sub-channel %d: %s", subch.index, dict(subch.stats))
    env.finish()


@cocotb.test()
async def starved_write_beside_write_stream(dut):
    """A write to another row of a bank completes in bound while a write stream keeps the bank's row open."""
    env = Env(dut, "starved_write")
    # Turn refresh off, because a refresh would close the row and hide the starvation
    await env.bring_up(registers={"REFRESH": env.regmap.pack("REFRESH", ENABLE=0, POSTPONE_MAX=4, PULLIN_MAX=4)})
    rng = random.Random(1321)
    stop = {"now": False}

    # Stream writes to one row of one bank
    row_a = [line_address(subch=0, rank=0, bg=3, bank=2, row=40, col=col) for col in range(64)]
    stream = cocotb.start_soon(write_stream(env, 0, random.Random(rng.random()), row_a, stop, 16))
    await env.cycles(300)

    # Write a line of another row of that bank, then read it
    address = line_address(subch=0, rank=0, bg=3, bank=2, row=41, col=5)
    data = random_bytes(rng, LINE)
    result = await env.write(1, address, data, awid=1)
    written = env.now()
    read_task = cocotb.start_soon(env.read(1, address, LINE, arid=1))
    while not read_task.done() and env.now() - written < COMPLETION_LIMIT + 2000:
        await env.cycles(100)
    latency = env.now() - written
    stop["now"] = True
    read = await read_task
    await stream
    await env.drain()
    env.log.info("the read of the starved line finished %d cycles after its B", latency)
    if result.resp != RESP_OKAY or read.data != data:
        env.scoreboard.error(f"line {address:#x} answered {result.resp} or read other data")
    if latency > COMPLETION_LIMIT:
        env.scoreboard.error(f"the read of line {address:#x} took {latency} cycles beside the write stream")
    env.finish()


@cocotb.test()
async def reads_progress_beside_write_streams(dut):
    """Reads keep issuing in every batch cycle limit while two ports stream writes into the same sub-channel."""
    cycles_max = 64
    env = Env(dut, "batch_cycles")
    registers = {
        "BATCH_LIMIT": env.regmap.pack("BATCH_LIMIT", RD_MAX=255, WR_MAX=255, CYCLES_MAX=cycles_max),
        "BATCH": env.regmap.pack("BATCH", WR_HIGH=8, WR_LOW=2, BATCH_MIN=4),
        "REFRESH": env.regmap.pack("REFRESH", ENABLE=0),
    }
    await env.bring_up(registers=registers)
    reads = []

    def on_command(subch, t, command):
        if subch == 0 and command.kind == Cmd.RD:
            reads.append(t)

    env.phy.command_listeners.append(on_command)
    rng = random.Random(1341)
    stop = {"now": False}

    # Keep sub-channel A busy with writes and reads at once
    def subch_a(local):
        return line_address(subch=0, rank=local.randrange(2), bg=local.randrange(8), bank=local.randrange(4),
                            row=local.randrange(16), col=local.randrange(128))

    addresses = [subch_a(rng) for _ in range(256)]
    writers = [cocotb.start_soon(write_stream(env, port, random.Random(rng.random()), addresses, stop, 16))
               for port in (0, 1)]
    readers = [cocotb.start_soon(read_stream(env, port, random.Random(rng.random()), subch_a, stop, 16))
               for port in (2, 3)]
    await env.cycles(500)
    window_start = env.now() * 4
    await env.cycles(3000)
    window_end = env.now() * 4
    stop["now"] = True
    await Combine(*writers, *readers)
    await env.drain()

    # Bound the gap between reads by the write batch's cycle limit and a turnaround
    seen = [t for t in reads if window_start <= t <= window_end]
    gaps = [later - earlier for earlier, later in zip([window_start] + seen, seen + [window_end])]
    allowed = (cycles_max + 40) * 4
    longest = max(gaps)
    env.log.info("%d reads in the window, longest gap %d tCK, allowed %d", len(seen), longest, allowed)
    if longest > allowed:
        env.scoreboard.error(f"reads waited {longest} tCK while writes streamed; the batch cycle limit allows {allowed}")
    env.finish()

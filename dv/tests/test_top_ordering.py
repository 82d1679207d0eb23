"""Ordering tests: IDs, same-line hazards across ports and response order."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64


async def started(dut, name):
    env = Env(dut, name)
    await env.bring_up()
    return env


@cocotb.test()
async def ids_and_same_id_order(dut):
    """Several IDs per port; the scoreboard checks same-ID order and whole bursts."""
    env = await started(dut, "ids")
    rng = random.Random(61)
    base = 0x1000000
    for port in range(4):
        data = random_bytes(rng, 16 * LINE)
        await env.write(port, base + port * 0x10000, data, awid=port)
    events = []
    for round_index in range(6):
        for port in range(4):
            for identifier in (1, 2, 3):
                offset = rng.randrange(0, 15) * LINE
                length = rng.choice((32, 64, 128))
                address = base + port * 0x10000 + offset
                events.append(env.masters[port].init_read(address, length, arid=identifier))
                events.append(
                    env.masters[port].init_write(address + 0x8000, random_bytes(rng, length), awid=identifier)
                )
    env.log.info("%d bursts issued on four ports with three IDs each", len(events))
    await Combine(*[event.wait() for event in events])
    await env.drain()
    env.finish()


@cocotb.test()
async def read_after_write_across_ports(dut):
    """A read accepted after the B of another port's write returns that write's data."""
    env = await started(dut, "raw_ports")
    rng = random.Random(71)
    for trial in range(16):
        address = 0x2000000 + rng.randrange(0, 64) * LINE
        writer = trial % 4
        data = random_bytes(rng, LINE)
        await env.write(writer, address, data, awid=trial % 8)
        readers = [p for p in range(4) if p != writer]
        await Combine(*[cocotb.start_soon(env.read(p, address, LINE, arid=trial % 8)) for p in readers])
    env.log.info("16 write-then-read rounds done")
    await env.drain()
    env.finish()


@cocotb.test()
async def three_readers_one_writer(dut):
    """Three ports read one line while the fourth writes it over and over."""
    env = await started(dut, "three_readers")
    rng = random.Random(81)
    address = 0x3000040

    async def writer():
        for index in range(12):
            await env.write(0, address, bytes([index + 1]) * LINE, awid=index % 4)

    async def reader(port):
        for index in range(16):
            await env.read(port, address, LINE, arid=index % 4)
            await env.cycles(rng.randrange(0, 8))

    tasks = [cocotb.start_soon(writer())] + [cocotb.start_soon(reader(p)) for p in (1, 2, 3)]
    await Combine(*tasks)
    await env.drain()
    result = await env.read(2, address, LINE, arid=5)
    if result.data != bytes([12]) * LINE:
        env.scoreboard.error(f"after the last write the line reads {result.data[:4].hex()}..., expected 0c")
    await env.drain()
    env.finish()


@cocotb.test()
async def same_port_read_then_write(dut):
    """Within a port, a read accepted before a write's AW returns the old data (scoreboard rule)."""
    env = await started(dut, "same_port")
    rng = random.Random(91)
    address = 0x4000000
    old = random_bytes(rng, LINE)
    await env.write(1, address, old, awid=1)
    for trial in range(8):
        new = random_bytes(rng, LINE)
        read_event = env.masters[1].init_read(address, LINE, arid=2)
        write_event = env.masters[1].init_write(address, new, awid=3)
        await read_event.wait()
        await write_event.wait()
        env.log.info("trial %d: read returned the %s data", trial, "old" if read_event.data.data == old else "new")
        old = new
    await env.drain()
    env.finish()


@cocotb.test()
async def write_response_order(dut):
    """B returns in AW order per port even with many IDs and spread addresses."""
    env = await started(dut, "b_order")
    rng = random.Random(101)
    events = []
    for index in range(48):
        port = index % 4
        address = 0x5000000 + rng.randrange(0, 1 << 20) * LINE
        length = rng.choice((64, 256, 1024))
        events.append(env.masters[port].init_write(address, random_bytes(rng, length), awid=rng.randrange(16)))
    await Combine(*[event.wait() for event in events])
    await env.drain()
    env.finish()


def rank_line(subch, rank, bg, col, bank=1, row=3):
    """Byte address of a line under the linear map with no fold."""
    return (subch | (bg << 1) | (col << 4) | (bank << 11) | (rank << 13) | (row << 14)) * LINE


@cocotb.test()
async def read_right_after_write_to_other_rank(dut):
    """A read to one rank that waits behind writes to the other rank issues as soon as the rank switch allows."""
    env = Env(dut, "rank_switch")
    regmap = env.regmap

    # Widen the rank-switch gap past the two-cycle floor and end each write batch with its last write
    await env.bring_up(registers={
        "REFRESH": regmap.pack("REFRESH", ENABLE=0),
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=0),
        "BATCH": regmap.pack("BATCH", WR_HIGH=1, WR_LOW=0),
        "T_RTRS": 18,
    })
    timing = env.phy.dimm.timing
    switch_tck = timing.CWL + 8 + timing.RTRS - timing.CL
    switch_cycles = max(2, -(-switch_tck // 4))
    columns = []
    env.phy.command_listeners.append(
        lambda subch, t, command: columns.append((subch, t, command))
        if command.kind in (Cmd.RD, Cmd.WR) else None
    )
    rng = random.Random(121)
    gaps = []

    for trial, (subch, write_rank) in enumerate([(0, 0), (0, 1), (1, 0), (1, 1)] * 3):
        read_rank = 1 - write_rank
        read_address = rank_line(subch, read_rank, bg=(trial + 3) % 8, col=trial)
        write_lines = [rank_line(subch, write_rank, bg=bg, col=trial + 32 * half) for half in range(2) for bg in range(8)]

        # Open every row the trial touches so that all accesses are row hits
        for address in write_lines + [read_address + 16 * LINE]:
            await env.read(0, address, LINE, arid=1)
        await env.drain()
        await env.cycles(20)

        # Start a run of writes to one rank and send the read to the other once the first write issues
        seen = len(columns)
        events = [env.masters[1 + 2 * (index % 2)].init_write(address, random_bytes(rng, LINE), awid=2)
                  for index, address in enumerate(write_lines)]
        for _ in range(400):
            await env.cycles(1)
            if any(s == subch and command.kind == Cmd.WR for s, _, command in columns[seen:]):
                break
        await env.cycles(trial % 3)
        before = len(env.scoreboard.read_latencies)
        await env.read(2, read_address, LINE, arid=3)
        for event in events:
            await event.wait()
        await env.drain()
        latency = env.scoreboard.read_latencies[before]

        # Measure the gap from the last write before the read to the read
        mine = [(t, command) for s, t, command in columns[seen:] if s == subch]
        for (t_write, first), (t_read, second) in zip(mine, mine[1:]):
            if first.kind == Cmd.WR and second.kind == Cmd.RD and first.rank != second.rank:
                gaps.append(t_read - t_write)
                env.log.info("trial %d: sub-channel %d, RD to rank %d %d tCK after WR to rank %d, "
                             "read latency %d cycles", trial, subch, second.rank, t_read - t_write, first.rank,
                             latency)

    # At least one read must have waited for the switch and issued at its first legal cycle
    tightest = min(gaps) if gaps else None
    env.log.info("write-to-read rank switches seen: %d, shortest %s tCK, rule %d tCK (%d cycles)",
                 len(gaps), tightest, switch_tck, switch_cycles)
    if tightest is None or tightest > 4 * (switch_cycles + 1) + 2:
        env.scoreboard.error(f"no read issued within one cycle of the rank-switch time after a write to the other "
                             f"rank (shortest gap {tightest} tCK, rule {switch_tck} tCK)")
    await env.drain()
    env.finish()

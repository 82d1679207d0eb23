"""Ordering tests: IDs, same-line hazards across ports and response order."""

import random

import cocotb
from cocotb.triggers import Combine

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

"""Directed top-level tests: bring-up, registers, single accesses and error responses."""

import random

import cocotb

from mdc_tb.env import Env
from mdc_tb.refmodel import BURST_FIXED, BURST_INCR, BURST_WRAP, RESP_DECERR, RESP_OKAY
from mdc_tb.traffic import random_bytes

LINE = 64


async def started(dut, name, **options):
    env = Env(dut, name, **options)
    await env.bring_up()
    return env


def column_commands(env):
    return sum(sub.stats["RD"] + sub.stats["WR"] for sub in env.phy.dimm.subch)


@cocotb.test()
async def registers_after_reset(dut):
    """Reset values, read-back, strobes, PSLVERR and region checks."""
    env = Env(dut, "registers")
    await env.apply_reset()
    regmap = env.regmap

    # Check reset values
    env.log.info("reading every register after reset")
    for reg in regmap.registers.values():
        value = await env.read_reg(reg.name)
        mask = reg.readable_mask
        expected = reg.reset & mask
        if reg.name == "STATUS":
            mask &= ~reg.field("INIT_COMPLETE").mask
        if (value & mask) != (expected & mask):
            env.scoreboard.error(
                f"{reg.name} reads {value:#x} after reset, expected {expected:#x} under mask {mask:#x}"
            )

    # Write and read back the writable fields
    env.log.info("writing and reading back rw fields")
    rng = random.Random(11)
    for name in ("SCHED", "BATCH", "BATCH_LIMIT", "ADMIT", "PORT_WEIGHT", "T_RAS", "REGION3_SIZE", "FOLD_BG1"):
        reg = regmap[name]
        value = rng.getrandbits(32) & reg.writable_mask
        await env.write_reg(name, value)
        seen = await env.read_reg(name)
        if seen & reg.readable_mask != value:
            env.scoreboard.error(f"{name} reads {seen:#x} after writing {value:#x}")
        await env.write_reg(name, reg.reset)

    # Honour byte strobes
    env.log.info("checking pstrb")
    weights = env.regmap.pack("PORT_WEIGHT", W0=0x01, W1=0x02, W2=0x03, W3=0x04)
    await env.write_reg("PORT_WEIGHT", weights)
    await env.write_reg("PORT_WEIGHT", env.regmap.pack("PORT_WEIGHT", W0=0xDD, W1=0xCC, W2=0xBB, W3=0xAA), strobe=0b0100)
    seen = await env.read_reg("PORT_WEIGHT")
    expected = env.regmap.pack("PORT_WEIGHT", W0=0x01, W1=0x02, W2=0xBB, W3=0x04)
    if seen != expected:
        env.scoreboard.error(f"PORT_WEIGHT reads {seen:#x} after a write with pstrb 0100, expected {expected:#x}")

    # Refuse unmapped addresses
    env.log.info("checking PSLVERR on unmapped addresses")
    for offset in regmap.unmapped_offsets():
        await env.write_reg(offset, 0xFFFFFFFF, expect_error=True)
        data = await env.read_reg(offset, expect_error=True)
        if data != 0:
            env.scoreboard.error(f"unmapped read at {offset:#06x} returns {data:#x}, expected 0")

    # Refuse an illegal tiled region
    env.log.info("checking region refusal")
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", CFG_ERR=1))
    await env.write_reg("REGION2_BASE_LO", 0)
    await env.write_reg("REGION2_SIZE", 192)
    illegal = regmap.pack("REGION2_CFG", ENABLE=1, TILED=1, TILE_W_LOG2=3, TILE_H_LOG2=3, PITCH=24)
    await env.write_reg("REGION2_CFG", illegal)
    await env.cycles(80)
    status = await env.read_reg("REGION2_STATUS")
    interrupts = await env.read_reg("INT_STATUS")
    if not regmap.get_field("REGION2_STATUS", "CFG_ERR", status):
        env.scoreboard.error(f"REGION2_STATUS {status:#x}: a region 8x8 tiles, pitch 24, size 192 was not refused")
    if not regmap.get_field("INT_STATUS", "CFG_ERR", interrupts):
        env.scoreboard.error(f"INT_STATUS {interrupts:#x}: CFG_ERR not set by a refused region")
    if int(dut.irq.value) != 1:
        env.scoreboard.error("irq low with INT_STATUS.CFG_ERR and INT_ENABLE.CFG_ERR set")
    await env.write_reg("INT_STATUS", regmap.pack("INT_STATUS", CFG_ERR=1))
    interrupts = await env.read_reg("INT_STATUS")
    if interrupts:
        env.scoreboard.error(f"INT_STATUS {interrupts:#x} after write-one-to-clear")
    await env.cycles(2)
    if int(dut.irq.value) != 0:
        env.scoreboard.error("irq still high after INT_STATUS was cleared")

    # Refuse static writes while enabled
    env.log.info("checking static registers while enabled")
    await env.bring_up(reset=False)
    for name in ("T_CL", "GEOMETRY", "REFRESH", "REGION0_SIZE", "FOLD_SUBCH"):
        before = await env.read_reg(name)
        await env.write_reg(name, before ^ 1, expect_error=True)
        after = await env.read_reg(name)
        if after != before:
            env.scoreboard.error(f"{name} changed from {before:#x} to {after:#x} by a refused write")
    await env.write_reg("SCHED", regmap["SCHED"].reset)
    env.finish()


@cocotb.test()
async def write_read_each_port(dut):
    """One write and read-back per port, on both sub-channels."""
    env = await started(dut, "each_port")
    rng = random.Random(21)
    for port in range(4):
        for subch in range(2):
            address = 0x10000 * (port + 1) + LINE * subch
            data = random_bytes(rng, LINE)
            env.log.info("port %d writes and reads line %#x", port, address)
            await env.write(port, address, data, awid=port)
            result = await env.read(port, address, LINE, arid=port)
            if result.data != data:
                env.scoreboard.error(f"port {port} read {address:#x} returned other data than it wrote")
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def narrow_and_unaligned(dut):
    """Every AxSIZE, odd lengths and unaligned starts, checked against a local copy."""
    env = await started(dut, "narrow")
    rng = random.Random(31)
    shadow = {}
    base = 0x200000
    for size in range(6):
        for trial in range(3):
            offset = rng.randrange(0, 1024)
            length = rng.randint(1, 300)
            address = base + size * 0x1000 + offset
            data = random_bytes(rng, length)
            env.log.info("size %d: write %d bytes at %#x", size, length, address)
            await env.write(trial % 4, address, data, awid=trial, size=size)
            for index, byte in enumerate(data):
                shadow[address + index] = byte
            read_size = rng.randrange(6)
            result = await env.read((trial + 1) % 4, address, length, arid=trial, size=read_size)
            expected = bytes(shadow.get(address + i, 0) for i in range(length))
            if result.data != expected:
                env.scoreboard.error(f"size {size}/{read_size} read of {length} bytes at {address:#x} differs")
    await env.drain()
    env.finish()


@cocotb.test()
async def bursts_across_subchannels(dut):
    """Long bursts that alternate between sub-channels and bank groups."""
    env = await started(dut, "across")
    rng = random.Random(41)
    for length in (128, 512, 2048, 4096):
        address = 0x400000 + length * 4
        data = random_bytes(rng, length)
        env.log.info("burst of %d bytes at %#x", length, address)
        await env.write(1, address, data, awid=7)
        result = await env.read(2, address, length, arid=9)
        if result.data != data:
            env.scoreboard.error(f"{length}-byte burst at {address:#x} read back other data")
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    for sub in env.phy.dimm.subch:
        if not sub.stats["WR"]:
            env.scoreboard.error(f"sub-channel {sub.name} saw no write")
    env.finish()


@cocotb.test()
async def partial_writes(dut):
    """Strobed writes merge with the old line (read-modify-write)."""
    env = await started(dut, "partial")
    rng = random.Random(51)
    base = 0x600000
    old = random_bytes(rng, 8 * LINE)
    await env.write(0, base, old, awid=1)
    expected = bytearray(old)
    for trial in range(12):
        offset = rng.randrange(0, 8 * LINE - 40)
        length = rng.randint(1, 40)
        data = random_bytes(rng, length)
        port = trial % 4
        env.log.info("port %d writes %d bytes at line offset %d", port, length, offset)
        await env.write(port, base + offset, data, awid=2)
        expected[offset:offset + length] = data
    result = await env.read(3, base, 8 * LINE, arid=3)
    if result.data != bytes(expected):
        env.scoreboard.error("merged lines differ from the expected merge")
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def decode_error_beyond_capacity(dut):
    """DECERR for any byte at or above the capacity, with no DRAM access."""
    env = await started(dut, "decerr")
    capacity = env.model.capacity
    await env.write(0, capacity - LINE, bytes(range(64)), awid=1)
    await env.drain()
    await env.wait_idle()
    before = column_commands(env)
    # A legal burst never crosses 4 KB, and the capacity is a multiple of 4 KB
    cases = ((capacity, 64), (capacity + 0x12340, 32), (capacity + 0xFE0, 32), ((1 << 40) - 64, 64))
    for address, length in cases:
        env.log.info("read and write of %d bytes at %#x", length, address)
        result = await env.read(1, address, length, arid=2)
        if result.resp != RESP_DECERR:
            env.scoreboard.error(f"read at {address:#x} answered {result.resp}, expected DECERR")
        result = await env.write(2, address, bytes(length), awid=3)
        if result.resp != RESP_DECERR:
            env.scoreboard.error(f"write at {address:#x} answered {result.resp}, expected DECERR")
    await env.drain()
    await env.cycles(200)
    if column_commands(env) != before:
        env.scoreboard.error(f"DECERR bursts caused {column_commands(env) - before} column commands")
    result = await env.read(3, capacity - LINE, LINE, arid=4)
    if result.resp != RESP_OKAY or result.data != bytes(range(64)):
        env.scoreboard.error("the last line below the capacity did not read back")
    await env.drain()
    env.finish()


@cocotb.test()
async def slave_error_fixed_wrap_size(dut):
    """SLVERR for FIXED, WRAP, AxSIZE above 5 and INCR across 4 KB, with no DRAM access."""
    env = await started(dut, "slverr")
    await env.drain()
    await env.wait_idle()
    before = column_commands(env)
    cases = (
        (BURST_FIXED, 5, 3, 0x800000),
        (BURST_WRAP, 5, 3, 0x800000),
        (BURST_WRAP, 4, 7, 0x800040),
        (BURST_INCR, 6, 1, 0x800000),
        (BURST_INCR, 7, 0, 0x800000),
        (3, 5, 1, 0x800000),
        (BURST_INCR, 5, 3, 0x800FC0),
        (BURST_INCR, 0, 1, 0x800FFF),
    )
    for port, (burst, size, length, address) in enumerate(cases):
        port %= 4
        env.log.info("burst type %d size %d len %d at %#x on port %d", burst, size, length, address, port)
        await env.raw_read(port, address, length, size, burst)
        beats = [(0xA5A5, (1 << 32) - 1)] * (length + 1)
        await env.raw_write(port, address, length, size, burst, beats)
        await env.cycles(100)
    await env.drain()
    await env.cycles(200)
    if column_commands(env) != before:
        env.scoreboard.error(f"SLVERR bursts caused {column_commands(env) - before} column commands")
    counts = sum(p.completed_reads + p.completed_writes for p in env.scoreboard.ports)
    if counts != 2 * len(cases):
        env.scoreboard.error(f"{counts} of {2 * len(cases)} error bursts completed")
    for address in (0x800000, 0x800040, 0x800FC0, 0x801000):
        result = await env.read(0, address, LINE, arid=1)
        if result.data != bytes(LINE):
            env.scoreboard.error(f"a SLVERR write changed the line at {address:#x}")
    await env.drain()
    env.finish()


@cocotb.test()
async def exclusive_is_normal(dut):
    """Exclusive accesses answer OKAY and act as normal accesses."""
    env = await started(dut, "exclusive")
    data = bytes(range(100, 164))
    result = await env.write(0, 0x900000, data, awid=5, lock=1)
    if result.resp != RESP_OKAY:
        env.scoreboard.error(f"exclusive write answered {result.resp}, expected OKAY")
    result = await env.read(1, 0x900000, LINE, arid=5, lock=1)
    if result.resp != RESP_OKAY or result.data != data:
        env.scoreboard.error(f"exclusive read answered {result.resp} or other data")
    await env.drain()
    env.finish()


@cocotb.test()
async def held_until_enable(dut):
    """Requests accepted in the first cycles after reset wait for CTRL.ENABLE."""
    env = Env(dut, "held")
    reset_task = cocotb.start_soon(env.apply_reset())
    await env.cycles(3)
    read_task = cocotb.start_soon(env.read(0, 0xA00000, LINE, arid=1))
    write_task = cocotb.start_soon(env.write(1, 0xA00040, bytes(range(64)), awid=2))
    await reset_task
    released = env.now()
    await env.cycles(20)
    accepted = [b.accepted for p in env.scoreboard.ports for b in list(p.reads) + list(p.writes)]
    env.log.info("reset ended at cycle %d, requests accepted at cycles %s", released, accepted)
    await env.cycles(100)
    if env.phy.first_command_cycle is not None:
        env.scoreboard.error(f"DFI command at cycle {env.phy.first_command_cycle} before enable")
    await env.bring_up(reset=False)
    for task in (read_task, write_task):
        await task
    result = await env.read(2, 0xA00040, LINE, arid=3)
    if result.data != bytes(range(64)):
        env.scoreboard.error("the write held before enable did not land")
    await env.drain()
    env.finish()


@cocotb.test()
async def phy_read_delay(dut):
    """A PHY that returns read data two cycles late needs no register change."""
    env = await started(dut, "read_delay", read_delay_cycles=2)
    rng = random.Random(61)
    for port in range(4):
        address = 0xB00000 + port * 0x1000
        data = random_bytes(rng, 4 * LINE)
        await env.write(port, address, data, awid=port)
        result = await env.read((port + 1) % 4, address, 4 * LINE, arid=port)
        if result.data != data:
            env.scoreboard.error(f"read at {address:#x} with a late PHY returned other data")
    await env.drain()
    env.finish()

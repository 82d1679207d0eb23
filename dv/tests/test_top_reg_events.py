"""Refused settings, strobed static writes and RETIRE lanes seen at the ports."""

import random

import cocotb

from mdc_tb.env import Env
from mdc_tb.faults import LINE, fault_mask, line_at, start
from mdc_tb.traffic import random_bytes


def lane_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


async def expect_irq(env, level, what):
    await env.cycles(2)
    if int(env.dut.irq.value) != level:
        env.scoreboard.error(f"irq {int(env.dut.irq.value)} {what}, expected {level}")


@cocotb.test()
async def retire_with_unused_lanes_does_nothing(dut):
    """A RETIRE write that strobes only lanes 2 and 3, which hold no field, retires nothing."""
    bench = await start(dut, "retire_unused_lanes", mark_count=0)
    env = bench.env
    regmap = env.regmap
    rng = random.Random(5401)
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", DEV_RETIRED=1))

    # RETIRE holds its reset value, which names device 0 of sub-channel A rank 0, a free slot
    for strobe in (0b1100, 0b0100, 0b1000):
        value = 0xFFFF0000 | regmap.pack("RETIRE", SUBCH=1, RANK=1, DEVICE=9)
        env.log.info("write RETIRE = %#010x with PSTRB %s", value, format(strobe, "04b"))
        _, error = await env.apb_access(regmap.offset("RETIRE"), True, value, strobe)
        if error:
            env.scoreboard.error(f"RETIRE with PSTRB {strobe:04b} was refused")
        await expect_irq(env, 0, f"after RETIRE with PSTRB {strobe:04b}")
        readback = regmap.unpack("RETIRE", await env.read_reg("RETIRE"))
        if any(readback.values()):
            env.scoreboard.error(f"RETIRE reads {readback} after PSTRB {strobe:04b}, expected its reset value")
        await bench.observer.check_devices()
        await bench.observer.check_interrupts()

    # Device 0 of that slot is still decoded normally, so its fault is corrected and logged
    lines = [line_at(env, subch=0, rank=0, bg=k, bank=1, row=410, col=k) for k in range(4)]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))
        bench.corrupt(line, fault_mask(rng, [0], "corrected"))
    for index, line in enumerate(lines):
        await env.read(index, line * LINE, LINE, arid=index)
    await bench.check_all()
    env.finish()


# Region settings the specification refuses, as (what, base, size, CFG fields)
REFUSED_REGIONS = (
    ("size 0", 0, 0, {"TILED": 0}),
    ("pitch 0", 0, 1024, {"TILED": 1, "TILE_W_LOG2": 2, "TILE_H_LOG2": 2, "PITCH": 0}),
    ("tile width plus height above 11", 0, 1 << 14, {"TILED": 1, "TILE_W_LOG2": 6, "TILE_H_LOG2": 6, "PITCH": 64}),
    ("pitch not a multiple of the tile width", 0, 1024, {"TILED": 1, "TILE_W_LOG2": 3, "TILE_H_LOG2": 2,
                                                         "PITCH": 36}),
    ("size not a multiple of pitch times tile height", 0, 1000, {"TILED": 1, "TILE_W_LOG2": 2, "TILE_H_LOG2": 2,
                                                                  "PITCH": 16}),
    ("base not aligned to the tile", 64, 1024, {"TILED": 1, "TILE_W_LOG2": 3, "TILE_H_LOG2": 3, "PITCH": 32}),
)


async def program_region(env, index, base, size, fields):
    regmap = env.regmap
    await env.write_reg(f"REGION{index}_BASE_LO", (base << 6) & 0xFFFFFFFF)
    await env.write_reg(f"REGION{index}_BASE_HI", base >> 26)
    await env.write_reg(f"REGION{index}_SIZE", size)
    await env.write_reg(f"REGION{index}_CFG", regmap.pack(f"REGION{index}_CFG", ENABLE=1, **fields))
    await env.poll_field(f"REGION{index}_STATUS", "READY", 1)
    return regmap.get_field(f"REGION{index}_STATUS", "CFG_ERR", await env.read_reg(f"REGION{index}_STATUS"))


@cocotb.test()
async def refused_region_raises_cfg_err_irq(dut):
    """Every kind of refused region setting sets INT_STATUS.CFG_ERR and raises irq when enabled."""
    env = Env(dut, "cfg_err_regions")
    regmap = env.regmap
    await env.apply_reset()
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", CFG_ERR=1))

    for index, (what, base, size, fields) in enumerate(REFUSED_REGIONS):
        region = index % 8
        env.log.info("region %d: %s", region, what)
        refused = await program_region(env, region, base, size, fields)
        interrupts = regmap.unpack("INT_STATUS", await env.read_reg("INT_STATUS"))
        if not refused:
            env.scoreboard.error(f"region {region} with {what} was not refused")
        if not interrupts["CFG_ERR"]:
            env.scoreboard.error(f"INT_STATUS.CFG_ERR clear after region {region} with {what} was refused")
        await expect_irq(env, 1, f"after region {region} with {what} was refused")
        await env.write_reg("INT_STATUS", regmap.pack("INT_STATUS", CFG_ERR=1))
        await expect_irq(env, 0, "after CFG_ERR was cleared")

    # A legal setting leaves the bit clear, and a masked refusal sets it without irq
    legal = await program_region(env, 7, 0, 1024, {"TILED": 1, "TILE_W_LOG2": 3, "TILE_H_LOG2": 2, "PITCH": 32})
    if legal:
        env.scoreboard.error("a legal tiled region was refused")
    if regmap.get_field("INT_STATUS", "CFG_ERR", await env.read_reg("INT_STATUS")):
        env.scoreboard.error("INT_STATUS.CFG_ERR set by a legal region")
    await env.write_reg("INT_ENABLE", 0)
    await program_region(env, 6, 0, 0, {"TILED": 0})
    if not regmap.get_field("INT_STATUS", "CFG_ERR", await env.read_reg("INT_STATUS")):
        env.scoreboard.error("INT_STATUS.CFG_ERR clear after a refusal with the interrupt disabled")
    await expect_irq(env, 0, "with INT_ENABLE.CFG_ERR clear")
    env.finish()


# One static or configuration register per window, with two values of every writable bit
STROBED_REGISTERS = (
    ("REGION3_BASE_LO", 0x12345640, 0xEDCBA980),
    ("REFRESH", 0x00000441, 0x00000FF2),
    ("REPLAY_CFG", 0x00000310, 0x00000C2F),
    ("REPLAY_CLEAR", 0x00005A3C, 0x0000A5C3),
    ("SCRUB_ROWS", 0x00012345, 0x0002DCBA),
    ("ERR_CTRL", 0x00000010, 0x000001EF),
    ("SEQ0_ENTRY", 0x13579BDF, 0xECA86420),
    ("SR_IDLE", 0x00123456, 0x00EDCBA9),
    ("PERF_CTRL", 0x00000000, 0x00000001),
)


@cocotb.test()
async def partial_strobes_on_each_window(dut):
    """A write with some lanes strobed changes only those bytes, in every register window."""
    env = Env(dut, "static_strobes")
    regmap = env.regmap
    await env.apply_reset()
    for name, first, second in STROBED_REGISTERS:
        writable = regmap[name].writable_mask
        for strobe in (0b0001, 0b0010, 0b0100, 0b1000, 0b0101, 0b1010, 0b0110):
            await env.write_reg(name, first)
            await env.write_reg(name, second, strobe=strobe)
            expected = ((first & ~lane_mask(strobe)) | (second & lane_mask(strobe))) & writable
            seen = await env.read_reg(name) & writable
            if seen != expected:
                env.scoreboard.error(f"{name} reads {seen:#010x} after {first:#010x} and then {second:#010x} "
                                     f"with PSTRB {strobe:04b}, expected {expected:#010x}")
        env.log.info("%s: seven strobe patterns checked", name)
    env.finish()

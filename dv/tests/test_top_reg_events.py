"""Refused settings, strobed static writes and RETIRE lanes seen at the ports."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from mdc_tb.commands import line_address
from mdc_tb.ddr5 import PHASES, Cmd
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

    # Write lanes 2 and 3 while RETIRE still names device 0 of the free slot A rank 0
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

    # Read faults on device 0, which must still be corrected normally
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


def base_words(regmap, index, base):
    """REGIONn_BASE_LO and REGIONn_BASE_HI for a base given in lines."""
    low = regmap[f"REGION{index}_BASE_LO"].field("ADDR").width
    return (regmap.pack(f"REGION{index}_BASE_LO", ADDR=base & ((1 << low) - 1)),
            regmap.pack(f"REGION{index}_BASE_HI", ADDR=base >> low))


async def program_region(env, index, base, size, fields):
    regmap = env.regmap
    base_lo, base_hi = base_words(regmap, index, base)
    await env.write_reg(f"REGION{index}_BASE_LO", base_lo)
    await env.write_reg(f"REGION{index}_BASE_HI", base_hi)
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

    # Check a legal setting, then a refusal with the interrupt disabled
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
    ("T_RCD", 0x00001234, 0x0000EDCB),
    ("REGION3_BASE_LO", 0x12345640, 0xEDCBA980),
    ("FOLD_BG0", 0x00012345, 0x0006DCBA),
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


@cocotb.test()
async def refused_static_write_is_no_cfg_err(dut):
    """A static write refused with PSLVERR while enabled or stopping leaves INT_STATUS.CFG_ERR and irq low."""
    env = Env(dut, "static_refused")
    regmap = env.regmap
    await env.bring_up()
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", CFG_ERR=1))
    for name in ("T_CL", "GEOMETRY", "REFRESH", "REGION0_SIZE", "FOLD_SUBCH", "REPLAY_CFG", "REPLAY_CLEAR"):
        await env.write_reg(name, regmap[name].reset, expect_error=True)
        await expect_irq(env, 0, f"after {name} was refused while enabled")

    # Clear ENABLE and write a static register at once, while STOPPING holds
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1))
    env.phy.dimm.stop_scheduling(env.now())
    env.enabled = False
    status = regmap.unpack("STATUS", await env.read_reg("STATUS"))
    _, error = await env.apb_access(regmap.offset("REPLAY_CFG"), True, regmap["REPLAY_CFG"].reset)
    env.log.info("REPLAY_CFG written with STATUS %s: PSLVERR %d", status, error)
    if status["STOPPING"] and not error:
        env.scoreboard.error("REPLAY_CFG written while STOPPING was accepted")
    await expect_irq(env, 0, "after a static write while stopping")
    if regmap.get_field("INT_STATUS", "CFG_ERR", await env.read_reg("INT_STATUS")):
        env.scoreboard.error("INT_STATUS.CFG_ERR set by refused static writes")
    await env.poll_field("STATUS", "STOPPING", 0)
    await env.resume_scheduling()
    env.finish()


async def status_reads(env, name, first, last):
    """Read a register back to back with access phases from edge first; the edges and values read."""
    while env.now() < first - 2:
        await RisingEdge(env.dut.clk)
    seen = []
    while env.now() < last:
        value = await env.read_reg(name)
        seen.append((env.now(), value))
    return seen


async def first_irq(env, limit):
    """The first edge, within limit cycles, at which irq is sampled high."""
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if env.dut.irq.value == 1:
            return env.now()
    return None


async def read_latency(env):
    """Cycles by which a register read lags the register, found from POWER_STATUS around PDEs.

    POWER_STATUS changes in the cycle after the entry command, so each PDE seen at the DFI places the
    first read that shows it, and reads every two cycles on both parities leave one latency.
    """
    regmap = env.regmap
    fields = {(0, 0): "A_RANK0", (0, 1): "A_RANK1", (1, 0): "B_RANK0", (1, 1): "B_RANK1"}
    entries = {}

    def on_command(subch, t, command):
        if command.kind == Cmd.PDE:
            entries[(subch, command.rank)] = t // PHASES

    env.phy.command_listeners.append(on_command)
    latencies = {0, 1, 2}
    for parity in (0, 1):
        entries.clear()
        for port, (subch, rank) in enumerate(fields):
            await env.read(port, line_address(subch=subch, rank=rank, row=parity + 1), LINE, arid=port)
        await env.drain()
        await env.cycles(parity)
        reads = await status_reads(env, "POWER_STATUS", env.now() + 2, env.now() + 400)
        for key, name in fields.items():
            if key not in entries:
                continue
            shown = [edge for edge, value in reads if regmap.get_field("POWER_STATUS", name, value) == 1
                     and edge > entries[key]]
            before = [edge for edge, value in reads if edge < shown[0]] if shown else []
            if shown and before:
                latencies &= {lag for lag in (0, 1, 2) if before[-1] < entries[key] + 1 + lag <= shown[0]}
    env.phy.command_listeners.remove(on_command)
    env.log.info("register reads lag the register by %s cycles", sorted(latencies))
    if len(latencies) != 1:
        env.scoreboard.error(f"the PDEs left read latencies {sorted(latencies)}, expected one")
        return 0
    return latencies.pop()


@cocotb.test()
async def cfg_err_follows_refused_check_by_one_cycle(dut):
    """INT_STATUS.CFG_ERR holds 1 from the cycle after REGIONn_STATUS first shows READY and CFG_ERR."""
    env = Env(dut, "cfg_err_cycle")
    regmap = env.regmap
    await env.bring_up(registers={"PD_IDLE": 16})
    lag = await read_latency(env)
    await env.write_reg("PD_IDLE", 0)
    await env.stop_scheduling()
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", CFG_ERR=1))
    refused = REFUSED_REGIONS[3]

    # Read the status on even and then odd edges to find the verdict's cycle
    verdicts = []
    irqs = []
    for parity in (0, 1):
        _, base, size, fields = refused
        await env.write_reg("REGION5_BASE_LO", base_words(env.regmap, 5, base)[0])
        await env.write_reg("REGION5_SIZE", size)
        await env.write_reg("REGION5_CFG", regmap.pack("REGION5_CFG", ENABLE=1, **fields))
        written = env.now()
        watcher = cocotb.start_soon(first_irq(env, 200))
        reads = await status_reads(env, "REGION5_STATUS", written + 2 + parity, written + 120)
        shown = [edge for edge, value in reads
                 if regmap.get_field("REGION5_STATUS", "READY", value)
                 and regmap.get_field("REGION5_STATUS", "CFG_ERR", value)]
        if shown:
            verdicts.append(shown[0] - written - lag)
        rise = await watcher
        if rise is not None:
            irqs.append(rise - written)

        # Leave the region with a legal setting, so that the next check starts from a clear CFG_ERR
        await env.write_reg("REGION5_CFG", regmap.pack("REGION5_CFG", ENABLE=0))
        await env.poll_field("REGION5_STATUS", "READY", 1)
        await env.write_reg("INT_STATUS", regmap.pack("INT_STATUS", CFG_ERR=1))
        await expect_irq(env, 0, "after CFG_ERR was cleared")
    env.log.info("verdict first held %s cycles and irq first high %s cycles after the CFG write", verdicts, irqs)
    if len(verdicts) != 2 or len(irqs) != 2 or len(set(irqs)) != 1:
        env.scoreboard.error(f"verdict reads {verdicts} and irq rises {irqs} of two equal checks")
    elif irqs[0] != min(verdicts) + 1:
        env.scoreboard.error(f"irq first high {irqs[0]} cycles after the CFG write, expected one cycle after the "
                             f"verdict first held, at {min(verdicts)}")
    env.finish()


@cocotb.test()
async def later_cfg_write_discards_verdict(dut):
    """A REGIONn_CFG write during a check discards its verdict, so only the last setting can raise CFG_ERR."""
    env = Env(dut, "cfg_err_discard")
    regmap = env.regmap
    await env.apply_reset()
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", CFG_ERR=1))
    _, base, size, bad = REFUSED_REGIONS[3]
    good = {"TILED": 1, "TILE_W_LOG2": 3, "TILE_H_LOG2": 2, "PITCH": 32}

    # Replace a refused setting by a legal one during its check
    await env.write_reg("REGION4_BASE_LO", base_words(env.regmap, 4, base)[0])
    await env.write_reg("REGION4_SIZE", size)
    await env.write_reg("REGION4_CFG", regmap.pack("REGION4_CFG", ENABLE=1, **bad))
    await env.write_reg("REGION4_CFG", regmap.pack("REGION4_CFG", ENABLE=1, **good))
    await env.poll_field("REGION4_STATUS", "READY", 1)
    await env.cycles(4)
    status = regmap.unpack("REGION4_STATUS", await env.read_reg("REGION4_STATUS"))
    interrupts = regmap.get_field("INT_STATUS", "CFG_ERR", await env.read_reg("INT_STATUS"))
    env.log.info("refused then legal: REGION4_STATUS %s, INT_STATUS.CFG_ERR %d", status, interrupts)
    if status["CFG_ERR"] or interrupts:
        env.scoreboard.error(f"a refused setting replaced by a legal one during its check left REGION4_STATUS "
                             f"{status} and INT_STATUS.CFG_ERR {interrupts}")
    await expect_irq(env, 0, "after the legal setting replaced the refused one")

    # Replace a legal setting by a refused one, queued behind another region
    await env.write_reg("REGION3_SIZE", 1024)
    await env.write_reg("REGION3_CFG", regmap.pack("REGION3_CFG", ENABLE=1, **good))
    await env.write_reg("REGION4_CFG", regmap.pack("REGION4_CFG", ENABLE=1, **good))
    await env.write_reg("REGION4_CFG", regmap.pack("REGION4_CFG", ENABLE=1, **bad))
    await env.poll_field("REGION4_STATUS", "READY", 1)
    await env.poll_field("STATUS", "DIV_BUSY", 0)
    await env.cycles(4)
    status = regmap.unpack("REGION4_STATUS", await env.read_reg("REGION4_STATUS"))
    interrupts = regmap.get_field("INT_STATUS", "CFG_ERR", await env.read_reg("INT_STATUS"))
    env.log.info("legal then refused: REGION4_STATUS %s, INT_STATUS.CFG_ERR %d", status, interrupts)
    if not status["CFG_ERR"] or not interrupts:
        env.scoreboard.error(f"a legal setting replaced by a refused one left REGION4_STATUS {status} and "
                             f"INT_STATUS.CFG_ERR {interrupts}")
    await expect_irq(env, 1, "after the refused setting replaced the legal one")
    env.finish()

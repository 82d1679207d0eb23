"""Byte strobes on register writes with side effects."""

import random

import cocotb

from mdc_tb.env import Env
from mdc_tb.faults import LINE, fault_mask, line_at, retire, start
from mdc_tb.refmodel import SOURCE_READ
from mdc_tb.scoreboard import ERROR_INTERRUPTS
from mdc_tb.traffic import random_bytes

async def write_strobed(env, name, value, strobe):
    """Write a register with the given PSTRB and report it."""
    env.log.info("write %s = %#010x with PSTRB %s", name, value, format(strobe, "04b"))
    await env.write_reg(name, value, strobe=strobe)


async def expect_register(env, name, fields, what):
    value = env.regmap.unpack(name, await env.read_reg(name))
    for field, wanted in fields.items():
        if value[field] != wanted:
            env.scoreboard.error(f"{name}.{field} is {value[field]}, expected {wanted} {what}")


@cocotb.test()
async def log_status_acts_on_strobed_lanes(dut):
    """LOG_STATUS.POP and OVERFLOW act only when their byte lane is strobed."""
    bench = await start(dut, "strobe_log", mark_count=0)
    env = bench.env
    regmap = env.regmap
    rng = random.Random(4101)

    # Fill the log past its depth with corrected reads
    lines = [line_at(env, subch=k % 2, rank=0, bg=k % 8, bank=1, row=700, col=k) for k in range(20)]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))
        bench.corrupt(line, fault_mask(rng, [rng.randrange(10)], "corrected"))
    for index, line in enumerate(lines):
        await env.read(index % 4, line * LINE, LINE, arid=1)
    await bench.settle()
    env.log.info("model log: %d entries, overflow %s", len(bench.model.log), bench.model.overflow)
    if not bench.model.overflow:
        env.scoreboard.error("the reads did not overflow the model's log")

    # Strobe no lane, then only the lanes without POP and OVERFLOW
    both = regmap.pack("LOG_STATUS", OVERFLOW=1, POP=1)
    for strobe in (0b0000, 0b0001, 0b1000, 0b1001):
        await write_strobed(env, "LOG_STATUS", both, strobe)
        await expect_register(env, "LOG_STATUS", {"COUNT": len(bench.model.log), "OVERFLOW": 1},
                              f"after PSTRB {strobe:04b}")

    # Strobe the POP lane alone: one entry goes and OVERFLOW stays
    await write_strobed(env, "LOG_STATUS", both, 0b0100)
    bench.model.pop_log()
    await expect_register(env, "LOG_STATUS", {"COUNT": len(bench.model.log), "OVERFLOW": 1},
                          "after a pop with the OVERFLOW lane not strobed")

    # Strobe the OVERFLOW lane alone: the flag clears and nothing is popped
    await write_strobed(env, "LOG_STATUS", both, 0b0010)
    bench.model.overflow = False
    await expect_register(env, "LOG_STATUS", {"COUNT": len(bench.model.log), "OVERFLOW": 0},
                          "after clearing OVERFLOW with the POP lane not strobed")

    # The remaining entries are the model's, oldest first
    await bench.check_all(expect_overflow=False)
    env.finish()


@cocotb.test()
async def int_status_clears_on_strobed_lanes(dut):
    """INT_STATUS bits clear only through strobed byte lanes."""
    bench = await start(dut, "strobe_int", mark_count=2)
    env = bench.env
    regmap = env.regmap
    rng = random.Random(4201)

    # Set DEV_RETIRED, then UNCORR, POISON and DEV_CANDIDATE with a second faulty device
    await retire(bench, 1, 1, 1)
    env.phy.dimm.subch[1].set_device_fault(1, 5, "flip", 0x3)
    lines = [line_at(env, subch=1, rank=1, bg=k, bank=2, row=80, col=k) for k in range(2)]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))
        bench.fail(line)
    for line in lines:
        await env.read(0, line * LINE, LINE, arid=2)
        await env.cycles(20)
    await bench.settle()
    env.phy.dimm.subch[1].clear_device_faults()

    # Set CORR and DEV_MARKED with two lines localized at one device of sub-channel A rank 0
    for col in (4, 5):
        line = line_at(env, subch=0, rank=0, bg=3, bank=0, row=81, col=col)
        bench.preload(line, random_bytes(rng, LINE))
        bench.corrupt(line, fault_mask(rng, [4], "corrected"))
        await env.read(2, line * LINE, LINE, arid=2)
    await bench.settle()
    env.log.info("model interrupts before the strobed clears: %s", sorted(bench.model.interrupts))
    missing = {"DEV_RETIRED", "DEV_CANDIDATE", "DEV_MARKED", "CORR", "UNCORR", "POISON"} - bench.model.interrupts
    if missing:
        env.scoreboard.error(f"the stimulus did not set {sorted(missing)} in the model")
    await bench.observer.check_interrupts(clear=False)

    # Clear everything through lanes 2 and 3, then lane 1 alone, then lane 0 alone
    every = regmap.pack("INT_STATUS", **{name: 1 for name in ERROR_INTERRUPTS})
    await write_strobed(env, "INT_STATUS", every, 0b1100)
    await bench.observer.check_interrupts(clear=False)
    await write_strobed(env, "INT_STATUS", every, 0b0010)
    bench.model.clear_interrupts(["DEV_CANDIDATE"])
    await bench.observer.check_interrupts(clear=False)
    await write_strobed(env, "INT_STATUS", every, 0b0001)
    bench.model.clear_interrupts(ERROR_INTERRUPTS)
    await bench.observer.check_interrupts(clear=False)

    await bench.check_all()
    env.finish()


@cocotb.test()
async def retire_acts_on_strobed_lanes(dut):
    """RETIRE takes its fields from strobed lanes only, and does nothing without lane 0 or 1."""
    bench = await start(dut, "strobe_retire", mark_count=0)
    env = bench.env
    regmap = env.regmap
    address = regmap.offset("RETIRE")
    held = {"SUBCH": 0, "RANK": 0, "DEVICE": 0}

    # Each step: written fields, strobes, and whether the slot it names is refused (None: no action)
    steps = (
        ({"SUBCH": 1, "RANK": 1, "DEVICE": 5}, 0b0000, None),
        ({"SUBCH": 1, "RANK": 1, "DEVICE": 5}, 0b0001, False),
        ({"SUBCH": 1, "RANK": 1, "DEVICE": 7}, 0b0010, False),
        ({"SUBCH": 0, "RANK": 1, "DEVICE": 2}, 0b1100, None),
        ({"SUBCH": 0, "RANK": 1, "DEVICE": 3}, 0b1111, False),
    )
    for fields, strobe, refused in steps:
        value = regmap.pack("RETIRE", **fields)
        env.log.info("write RETIRE = %#010x with PSTRB %s", value, format(strobe, "04b"))
        _, error = await env.apb_access(address, True, value, strobe)

        # Take the fields of strobed lanes, DEVICE in lane 0 and RANK and SUBCH in lane 1
        named = dict(held)
        if strobe & 0b0001:
            named["DEVICE"] = fields["DEVICE"]
        if strobe & 0b0010:
            named["RANK"] = fields["RANK"]
            named["SUBCH"] = fields["SUBCH"]
        if refused is None:
            if error:
                env.scoreboard.error(f"RETIRE with PSTRB {strobe:04b} was refused")
        else:
            applied = bench.observer.retire(named["SUBCH"], named["RANK"], named["DEVICE"], env.now())
            if applied == refused or bool(error) != refused:
                env.scoreboard.error(f"RETIRE naming {named} with PSTRB {strobe:04b}: PSLVERR {error}, "
                                     f"expected {int(refused)}")
            if not refused:
                held = named
        await env.cycles(8)
        readback = regmap.unpack("RETIRE", await env.read_reg("RETIRE"))
        if readback != held:
            env.scoreboard.error(f"RETIRE reads {readback} after PSTRB {strobe:04b}, expected {held}")
        await bench.observer.check_devices()
        await bench.observer.check_interrupts()
    await bench.check_all()
    env.finish()


@cocotb.test()
async def trigger_fields_act_on_strobed_lanes(dut):
    """PERF_CTRL, MRW_CMD and INIT_CTRL.SKIP do nothing without their byte lane."""
    bench = await start(dut, "strobe_trigger")
    env = bench.env
    regmap = env.regmap
    dimm = env.phy.dimm

    # Snapshot, then strobe every lane but the one holding FREEZE, CLEAR and SNAPSHOT
    await env.write_reg("PERF_CTRL", regmap.pack("PERF_CTRL", SNAPSHOT=1))
    first = await env.read_reg("CYCLES_LO")
    triggers = regmap.pack("PERF_CTRL", FREEZE=1, CLEAR=1, SNAPSHOT=1)
    await write_strobed(env, "PERF_CTRL", triggers, 0b1110)
    await env.cycles(200)
    unchanged = await env.read_reg("CYCLES_LO")
    if unchanged != first:
        env.scoreboard.error(f"CYCLES snapshot {unchanged} after SNAPSHOT without its lane, expected {first}")
    await expect_register(env, "PERF_CTRL", {"FREEZE": 0}, "after FREEZE without its lane")
    await env.write_reg("PERF_CTRL", regmap.pack("PERF_CTRL", SNAPSHOT=1))
    second = await env.read_reg("CYCLES_LO")
    env.log.info("CYCLES snapshots %d and %d", first, second)
    if second < first + 200:
        env.scoreboard.error(f"CYCLES went from {first} to {second} over 200 cycles, so it was cleared or frozen")

    # An MRW_CMD write with no lane strobed issues no MRW
    mode_writes = sum(sub.stats["MRW"] for sub in dimm.subch)
    command = regmap.pack("MRW_CMD", DATA=0x2C, ADDR=0x0D, RANKS=1, SUBCH=1)
    env.log.info("write MRW_CMD = %#010x with PSTRB 0000", command)
    _, error = await env.apb_access(regmap.offset("MRW_CMD"), True, command, 0b0000)
    if error:
        env.scoreboard.error("MRW_CMD with every strobe clear was refused")
    await env.cycles(200)
    await expect_register(env, "MRW_STATUS", {"BUSY": 0}, "after MRW_CMD with no lane strobed")
    issued = sum(sub.stats["MRW"] for sub in dimm.subch) - mode_writes
    if issued:
        env.scoreboard.error(f"{issued} MRW commands after an MRW_CMD write with no lane strobed")

    # SKIP written as 0 in an unstrobed lane stays 1, whether or not the write is refused
    env.log.info("write INIT_CTRL = 0 with PSTRB 1110 while scheduling on SKIP")
    _, error = await env.apb_access(regmap.offset("INIT_CTRL"), True, 0, 0b1110)
    env.log.info("PSLVERR %d", error)
    await expect_register(env, "INIT_CTRL", {"SKIP": 1}, "after writing it as 0 without its lane")
    rng = random.Random(4401)
    bench.observer.tag(0x8000 // LINE, SOURCE_READ)
    await env.write(2, 0x8000, random_bytes(rng, LINE), awid=1)
    await env.read(3, 0x8000, LINE, arid=1)
    await env.drain()
    env.finish()


@cocotb.test()
async def init_start_acts_on_its_lane(dut):
    """INIT_CTRL.START without its byte lane does not run the command list."""
    env = Env(dut, "strobe_init")
    regmap = env.regmap

    # Bring up without SKIP, so the list has not run
    await env.bring_up(skip_init=False)
    await expect_register(env, "INIT_STATUS", {"BUSY": 0, "DONE": 0}, "before any start")
    start_value = regmap.pack("INIT_CTRL", START=1)
    await write_strobed(env, "INIT_CTRL", start_value, 0b1110)
    await env.cycles(50)
    await expect_register(env, "INIT_STATUS", {"BUSY": 0, "DONE": 0}, "after START without its lane")

    # The full write runs the empty list, whose entry 0 is DONE
    await env.write_reg("INIT_CTRL", start_value)
    await env.poll_field("INIT_STATUS", "DONE", 1)
    await env.write(0, 0x4000, random_bytes(random.Random(4301), LINE), awid=1)
    await env.read(1, 0x4000, LINE, arid=1)
    await env.drain()
    env.finish()


def field_lanes(reg):
    """Byte lanes that hold a field of the register, bit n for lane n."""
    return sum(1 << lane for lane in range(4) if any((field.mask >> (8 * lane)) & 0xFF for field in reg.fields))


def lane_bits(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


@cocotb.test()
async def mrw_cmd_acts_on_its_field_lanes(dut):
    """MRW_CMD with only its unused lane strobed issues nothing, and acts with any lane that holds a field."""
    env = Env(dut, "strobe_mrw")
    regmap = env.regmap
    reg = regmap["MRW_CMD"]
    lanes = field_lanes(reg)
    unused = 0xF & ~lanes
    env.log.info("MRW_CMD fields sit in lanes %s, unused lanes %s", format(lanes, "04b"), format(unused, "04b"))
    if not unused:
        env.scoreboard.error("MRW_CMD has no unused lane to strobe")
    await env.bring_up()
    dimm = env.phy.dimm

    async def write_and_check(value, strobe, held):
        """Write with the given strobes; the fields of unstrobed lanes come from the held value."""
        seen = [len(sub.mode_writes) for sub in dimm.subch]
        env.log.info("write MRW_CMD = %#010x with PSTRB %s", value, format(strobe, "04b"))
        _, error = await env.apb_access(regmap.offset("MRW_CMD"), True, value, strobe)
        acts = bool(strobe & lanes)
        merged = ((value & lane_bits(strobe)) | (held & ~lane_bits(strobe))) & reg.writable_mask
        if error:
            env.scoreboard.error(f"MRW_CMD = {value:#010x} with PSTRB {strobe:04b} was refused")
        if acts:
            await env.poll_field("MRW_STATUS", "BUSY", 0)
        else:
            await env.cycles(200)
            await expect_register(env, "MRW_STATUS", {"BUSY": 0}, f"after PSTRB {strobe:04b}")
        for subch in range(2):
            got = [entry[1:] for entry in dimm.subch[subch].mode_writes[seen[subch]:]]
            got = [(rank, int(rcd), address, data) for rank, rcd, address, data in got]
            wanted = []
            if acts and regmap.get_field("MRW_CMD", "SUBCH", merged) >> subch & 1:
                fields = regmap.unpack("MRW_CMD", merged)
                wanted = [(rank, fields["RCD"], fields["ADDR"], fields["DATA"]) for rank in range(2)
                          if fields["RANKS"] >> rank & 1]
            if got != wanted:
                env.scoreboard.error(f"PSTRB {strobe:04b}: sub-channel {subch} issued {got}, expected {wanted}")
        readback = await env.read_reg("MRW_CMD")
        if readback != merged:
            env.scoreboard.error(f"MRW_CMD reads {readback:#010x} after PSTRB {strobe:04b}, expected {merged:#010x}")
        return merged

    # Only the unused lane: the held word names no rank, which would be refused if it acted
    first = regmap.pack("MRW_CMD", DATA=0x3C, ADDR=0x0D, RANKS=3, SUBCH=3)
    held = await write_and_check(first | 0x00FF0000, unused, 0)

    # Every field lane, then one field lane at a time over the held word
    held = await write_and_check(first, lanes, held)
    second = regmap.pack("MRW_CMD", DATA=0xA5, ADDR=0x2B, RANKS=1, SUBCH=2)
    for lane in range(4):
        if lanes >> lane & 1:
            held = await write_and_check(second, 1 << lane | unused, held)
    env.log.info("MRW_CMD acted on each field lane and never on its unused lane")
    await env.drain()
    env.finish()


@cocotb.test()
async def region_check_needs_a_field_lane(dut):
    """A REGION_CFG write with no lane strobed starts no region check; any strobed lane starts one."""
    env = Env(dut, "strobe_region")
    regmap = env.regmap
    await env.apply_reset()

    # Program a region that the check refuses, then clear its interrupt
    await env.write_reg("REGION2_BASE_LO", 0)
    await env.write_reg("REGION2_SIZE", 1024)
    refused = regmap.pack("REGION2_CFG", ENABLE=1, TILED=1, TILE_W_LOG2=3, TILE_H_LOG2=2, PITCH=36)
    await env.write_reg("REGION2_CFG", refused)
    await env.poll_field("REGION2_STATUS", "READY", 1)
    await expect_register(env, "REGION2_STATUS", {"CFG_ERR": 1}, "after a refused setting")
    await env.write_reg("INT_STATUS", regmap.pack("INT_STATUS", CFG_ERR=1))
    await expect_register(env, "INT_STATUS", {"CFG_ERR": 0}, "after clearing it")

    # No lane: no check, so neither DIV_BUSY nor CFG_ERR
    env.log.info("write REGION2_CFG with PSTRB 0000")
    _, error = await env.apb_access(regmap.offset("REGION2_CFG"), True, refused, 0b0000)
    if error:
        env.scoreboard.error("REGION2_CFG with PSTRB 0000 was refused while the controller is disabled")
    await expect_register(env, "STATUS", {"DIV_BUSY": 0}, "right after PSTRB 0000")
    await env.cycles(100)
    await expect_register(env, "INT_STATUS", {"CFG_ERR": 0}, "after PSTRB 0000")
    await expect_register(env, "REGION2_STATUS", {"READY": 1, "CFG_ERR": 1}, "after PSTRB 0000")

    # Each lane alone checks the region again and refuses it again
    for lane in range(4):
        strobe = 1 << lane
        await write_strobed(env, "REGION2_CFG", refused, strobe)
        await env.poll_field("INT_STATUS", "CFG_ERR", 1)
        await env.poll_field("STATUS", "DIV_BUSY", 0)
        await env.write_reg("INT_STATUS", regmap.pack("INT_STATUS", CFG_ERR=1))
    env.log.info("REGION2_CFG checked on every single lane and not without one")
    env.finish()

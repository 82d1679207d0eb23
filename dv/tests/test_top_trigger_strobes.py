"""Byte strobes on trigger, write-one-to-clear and acting register writes."""

import random

import cocotb

from mdc_tb.alert import ClearWordLog, hold_alert, phase_mask
from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64


def refresh_off(env):
    return {"REFRESH": env.regmap.pack("REFRESH", ENABLE=0, POSTPONE_MAX=4, PULLIN_MAX=4)}


def bits(value):
    return [index for index in range(value.bit_length()) if (value >> index) & 1]


async def strobed_write(env, name, value, strobe, fields=None):
    shown = "" if fields is None else f" ({fields})"
    env.log.info("write %s = %#010x%s with PSTRB %s", name, value, shown, format(strobe, "04b"))
    _, error = await env.apb_access(env.regmap.offset(name), True, value, strobe)
    if error:
        env.scoreboard.error(f"{name} write with PSTRB {strobe:04b} was refused")


async def expect_fields(env, name, expected, what):
    seen = env.regmap.unpack(name, await env.read_reg(name))
    for field, value in expected.items():
        if seen[field] != value:
            env.scoreboard.error(f"{name}.{field} is {seen[field]}, expected {value} {what}")


async def expect_irq(env, level, what):
    await env.cycles(2)
    if int(env.dut.irq.value) != level:
        env.scoreboard.error(f"irq {int(env.dut.irq.value)} {what}, expected {level}")


async def show_first_command(env):
    """Send one line through, because the block ignores ALERT until it has shown a command.

    The line is on rank 1, so that the clear word, an MRW to rank 0, finds every bank of its rank closed
    in the device model, which stands in for the RCD here.
    """
    await line_round_trip(env, random.Random(4602), line_address(subch=0, rank=1, bg=1, bank=0, row=7, col=2))
    await env.drain()


async def line_round_trip(env, rng, address):
    data = random_bytes(rng, LINE)
    await env.write(0, address, data, awid=1)
    result = await env.read(1, address, LINE, arid=1)
    if result.data != data:
        env.scoreboard.error(f"line {address:#x} read back other data")


@cocotb.test()
async def mrw_cmd_acts_on_each_field_lane(dut):
    """An MRW_CMD write acts with any one field lane strobed, taking the other fields from the held value, and not with lane 2 alone."""
    env = Env(dut, "strobe_mrw_lanes")
    regmap = env.regmap
    await env.bring_up(registers=refresh_off(env))
    log = CommandLog(env)

    # DATA is lane 0, ADDR lane 1, lane 2 holds no field, RANKS, SUBCH and RCD are lane 3
    lanes = {0: ("DATA",), 1: ("ADDR",), 2: (), 3: ("RANKS", "SUBCH", "RCD")}
    held = {"DATA": 0x11, "ADDR": 0x22, "RANKS": 0b01, "SUBCH": 0b01, "RCD": 0}
    written = {"DATA": 0x33, "ADDR": 0x44, "RANKS": 0b10, "SUBCH": 0b10, "RCD": 0}
    steps = [(held, 0b1111), (written, 0b0001), (written, 0b0100), (written, 0b1000), (written, 0b0010)]
    for fields, strobe in steps:
        for lane, names in lanes.items():
            if strobe >> lane & 1:
                held = {**held, **{name: fields[name] for name in names}}
        mark = 4 * env.now()
        await strobed_write(env, "MRW_CMD", regmap.pack("MRW_CMD", **fields), strobe, fields)
        await env.poll_field("MRW_STATUS", "BUSY", 0)
        await env.cycles(20)

        # Each selected rank and sub-channel gets exactly one MRW with the held address and data
        acts = any(strobe >> lane & 1 for lane, names in lanes.items() if names)
        expected = sorted((subch, rank, held["ADDR"], held["DATA"])
                          for subch in bits(held["SUBCH"]) for rank in bits(held["RANKS"]) if acts)
        seen = sorted((subch, command.rank, command.mr_addr, command.mr_data)
                      for subch, _, command in log.select((Cmd.MRW,), since=mark))
        env.log.info("PSTRB %s: MRWs %s, expected %s", format(strobe, "04b"), seen, expected)
        if seen != expected:
            env.scoreboard.error(f"MRW_CMD with PSTRB {strobe:04b} issued {seen}, expected {expected}")
        await expect_fields(env, "MRW_CMD", held, f"after PSTRB {strobe:04b}")

    await line_round_trip(env, random.Random(4601), line_address(subch=1, rank=1, bg=2, bank=3, row=9, col=4))
    await env.drain()
    env.finish()


@cocotb.test()
async def perf_ctrl_acts_on_lane_zero_alone(dut):
    """SNAPSHOT, CLEAR and FREEZE act with only byte lane 0 strobed."""
    env = Env(dut, "strobe_perf_lane")
    regmap = env.regmap
    await env.bring_up(registers=refresh_off(env))

    # Snapshot with lane 0 alone
    await env.cycles(200)
    await strobed_write(env, "PERF_CTRL", regmap.pack("PERF_CTRL", SNAPSHOT=1), 0b0001)
    first = await env.read_reg("CYCLES_LO")
    env.log.info("CYCLES snapshot %d", first)
    if first < 200:
        env.scoreboard.error(f"CYCLES snapshot {first} after more than 200 running cycles")

    # Clear with lane 0 alone, then snapshot after a known wait
    await strobed_write(env, "PERF_CTRL", regmap.pack("PERF_CTRL", CLEAR=1), 0b0001)
    cleared = env.now()
    await env.cycles(300)
    await strobed_write(env, "PERF_CTRL", regmap.pack("PERF_CTRL", SNAPSHOT=1), 0b0001)
    elapsed = env.now() - cleared
    second = await env.read_reg("CYCLES_LO")
    env.log.info("CYCLES snapshot %d, %d cycles after the clear", second, elapsed)
    if not elapsed - 8 <= second <= elapsed + 4:
        env.scoreboard.error(f"CYCLES snapshot {second} {elapsed} cycles after CLEAR with lane 0 alone")

    # Freeze with lane 0 alone: two snapshots apart in time agree
    await strobed_write(env, "PERF_CTRL", regmap.pack("PERF_CTRL", FREEZE=1), 0b0001)
    await expect_fields(env, "PERF_CTRL", {"FREEZE": 1}, "after FREEZE with lane 0 alone")
    await env.cycles(10)
    await strobed_write(env, "PERF_CTRL", regmap.pack("PERF_CTRL", FREEZE=1, SNAPSHOT=1), 0b0001)
    frozen = await env.read_reg("CYCLES_LO")
    await env.cycles(200)
    await strobed_write(env, "PERF_CTRL", regmap.pack("PERF_CTRL", FREEZE=1, SNAPSHOT=1), 0b0001)
    still = await env.read_reg("CYCLES_LO")
    env.log.info("frozen CYCLES snapshots %d and %d", frozen, still)
    if still != frozen:
        env.scoreboard.error(f"CYCLES moved from {frozen} to {still} while frozen through lane 0")
    await strobed_write(env, "PERF_CTRL", 0, 0b0001)
    await expect_fields(env, "PERF_CTRL", {"FREEZE": 0}, "after FREEZE written 0 with lane 0 alone")
    env.finish()


@cocotb.test()
async def int_status_lane_zero_bits(dut):
    """CFG_ERR and REPLAY_FAIL clear only with lane 0 strobed and a 1 written to them."""
    env = Env(dut, "strobe_int_lane_zero")
    regmap = env.regmap
    await env.apply_reset()
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", CFG_ERR=1, REPLAY_FAIL=1))

    # Set CFG_ERR with a refused region of size 0
    await env.write_reg("REGION1_SIZE", 0)
    await env.write_reg("REGION1_CFG", regmap.pack("REGION1_CFG", ENABLE=1))
    await env.poll_field("REGION1_STATUS", "READY", 1)
    await expect_fields(env, "REGION1_STATUS", {"CFG_ERR": 1}, "after a region of size 0")

    # Set REPLAY_FAIL with one ALERT while the limit is 1 and nothing is in flight
    registers = {**refresh_off(env), "REPLAY_CFG": regmap.pack("REPLAY_CFG", ALERT_LATENCY=16, ALERT_LIMIT=1)}
    await env.bring_up(registers=registers, reset=False)
    await show_first_command(env)
    alert = await hold_alert(env, phase_mask(1))
    env.log.info("ALERT in phase 1 of cycle %d", alert)
    await env.cycles(20)
    await expect_fields(env, "REPLAY_STATUS", {"FAILED": 1}, "after an ALERT with ALERT_LIMIT 1")
    both = {"CFG_ERR": 1, "REPLAY_FAIL": 1}
    await expect_fields(env, "INT_STATUS", both, "before any clear")
    await expect_irq(env, 1, "with CFG_ERR and REPLAY_FAIL set")

    # Lanes 1 to 3 only, then lane 0 with zeros in it
    every = regmap.pack("INT_STATUS", **{field.name: 1 for field in regmap["INT_STATUS"].fields})
    await strobed_write(env, "INT_STATUS", every, 0b1110)
    await expect_fields(env, "INT_STATUS", both, "after writing ones without lane 0")
    await expect_irq(env, 1, "after writing ones without lane 0")
    await strobed_write(env, "INT_STATUS", regmap.pack("INT_STATUS", DEV_CANDIDATE=1), 0b0011)
    await expect_fields(env, "INT_STATUS", both, "after writing zeros in lane 0")

    # Lane 0 with one bit each
    await strobed_write(env, "INT_STATUS", regmap.pack("INT_STATUS", REPLAY_FAIL=1), 0b0001)
    await expect_fields(env, "INT_STATUS", {"CFG_ERR": 1, "REPLAY_FAIL": 0}, "after clearing REPLAY_FAIL")
    await expect_irq(env, 1, "with CFG_ERR still set")
    await strobed_write(env, "INT_STATUS", regmap.pack("INT_STATUS", CFG_ERR=1), 0b0001)
    await expect_fields(env, "INT_STATUS", {"CFG_ERR": 0, "REPLAY_FAIL": 0}, "after clearing CFG_ERR")
    await expect_irq(env, 0, "after both were cleared")
    env.finish()


@cocotb.test()
async def ctrl_enable_changes_only_with_lane_zero(dut):
    """CTRL written 0 without lane 0 leaves the block running, and lane 0 alone stops it."""
    env = Env(dut, "strobe_ctrl")
    regmap = env.regmap
    rng = random.Random(4701)
    await env.bring_up(registers=refresh_off(env))
    log = CommandLog(env)

    # Write 0 through lanes 1 to 3
    await strobed_write(env, "CTRL", 0, 0b1110)
    await env.cycles(200)
    await expect_fields(env, "STATUS", {"RUNNING": 1, "STOPPING": 0}, "after CTRL written 0 without lane 0")
    await expect_fields(env, "CTRL", {"ENABLE": 1, "INIT_START": 1, "DRAM_RESET_N": 1}, "after the same write")
    entries = log.select((Cmd.SRE, Cmd.PDE))
    if entries:
        env.scoreboard.error(f"{len(entries)} power entries after CTRL written 0 without lane 0")
    await line_round_trip(env, rng, line_address(subch=0, rank=1, bg=4, bank=0, row=21, col=7))

    # Clear ENABLE through lane 0 alone: every rank enters self-refresh
    await strobed_write(env, "CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1), 0b0001)
    env.phy.dimm.stop_scheduling(env.now())
    env.enabled = False
    await env.poll_field("STATUS", "STOPPING", 0)
    await expect_fields(env, "STATUS", {"RUNNING": 0}, "after ENABLE cleared with lane 0 alone")
    entered = sorted({(subch, command.rank) for subch, _, command in log.select((Cmd.SRE,))})
    env.log.info("self-refresh entered on %s", entered)
    if entered != [(0, 0), (0, 1), (1, 0), (1, 1)]:
        env.scoreboard.error(f"self-refresh entered on {entered} after ENABLE was cleared, expected every rank")

    # Enable again through lane 0 and check traffic
    await strobed_write(env, "CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1, ENABLE=1), 0b0001)
    env.phy.dimm.resume_scheduling(env.now())
    env.enabled = True
    await line_round_trip(env, rng, line_address(subch=1, rank=0, bg=1, bank=2, row=22, col=8))
    await env.drain()
    env.finish()


@cocotb.test()
async def replay_clear_word_from_strobed_lanes(dut):
    """The clear word after an ALERT carries REPLAY_CLEAR as a full and then a strobed write left it."""
    env = Env(dut, "strobe_clear_word")
    regmap = env.regmap
    words = ClearWordLog(env)

    # Each step: the second write, its strobes and the word expected at the ALERT
    first = (0x5A, 0x3C)
    steps = (
        ((0xA5, 0xC3), 0b0010, (0x5A, 0xC3)),
        ((0x77, 0x88), 0b0001, (0x77, 0x3C)),
        ((0xEE, 0xFF), 0b1100, (0x5A, 0x3C)),
    )
    for number, ((address, data), strobe, (word_address, word_data)) in enumerate(steps):
        await env.apply_reset()
        await env.write_reg("REPLAY_CLEAR", regmap.pack("REPLAY_CLEAR", ADDR=first[0], DATA=first[1]))
        await strobed_write(env, "REPLAY_CLEAR", regmap.pack("REPLAY_CLEAR", ADDR=address, DATA=data), strobe)
        await env.bring_up(registers=refresh_off(env), reset=False)
        await show_first_command(env)
        await env.cycles(20)

        # One ALERT with nothing in flight: the clear word goes out in phase 2 of cycle A + 2
        alert = await hold_alert(env, phase_mask(1))
        await env.cycles(40)
        seen = words.since(alert)
        expected = [(subch, alert + 2, 2, 0, word_address, word_data) for subch in range(2)]
        env.log.info("step %d: ALERT at cycle %d, clear words %s", number, alert, seen)
        if sorted(seen) != expected:
            env.scoreboard.error(f"step {number}: clear words {seen} after the ALERT of cycle {alert}, "
                                 f"expected {expected}")
        await env.poll_field("REPLAY_STATUS", "ACTIVE", 0)
        alerts = await env.read_reg("REPLAY_ALERTS")
        if alerts != 1:
            env.scoreboard.error(f"step {number}: REPLAY_ALERTS reads {alerts}, expected 1")
    env.finish()

"""ALERT around the end of reset."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from mdc_tb.alert import ALERT_HIGH, ClearWordLog, phase_mask
from mdc_tb.commands import line_address
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64

# Each case: name, dfi_alert_n through reset, in the first cycle after it, and the ALERTs acted on.
# No command has been shown yet, so the block ignores every one of them.
CASES = (
    ("low through reset only", 0, ALERT_HIGH, 0),
    ("phase 0 low in the first cycle", ALERT_HIGH, ALERT_HIGH & ~phase_mask(0), 0),
    ("low through reset and the first cycle", 0, 0, 0),
    ("phase 3 low in the first cycle", 0, ALERT_HIGH & ~phase_mask(3), 0),
)


async def reset_with_alert(env, during, first):
    """Hold dfi_alert_n at one value through reset and at another in the first cycle after it."""
    dut = env.dut
    dut.dfi_alert_n.value = during
    await env.apply_reset()
    dut.dfi_alert_n.value = first
    await RisingEdge(dut.clk)
    dut.dfi_alert_n.value = ALERT_HIGH


@cocotb.test()
async def alert_in_first_cycle_after_reset(dut):
    """ALERT before the first command after reset is ignored, whether low in reset or in the first cycle after it."""
    env = Env(dut, "reset_alert")
    regmap = env.regmap
    rng = random.Random(4801)
    words = ClearWordLog(env)
    refresh = regmap.pack("REFRESH", ENABLE=0, POSTPONE_MAX=4, PULLIN_MAX=4)

    for number, (name, during, first, expected) in enumerate(CASES):
        env.log.info("case %d: %s", number, name)
        await reset_with_alert(env, during, first)
        released = env.now()
        await env.cycles(100)

        # Count the ALERTs and check that the replay, if any, completed without failing
        alerts = await env.read_reg("REPLAY_ALERTS")
        status = regmap.unpack("REPLAY_STATUS", await env.read_reg("REPLAY_STATUS"))
        env.log.info("case %d: REPLAY_ALERTS %d, REPLAY_STATUS %s, clear words since reset %s", number, alerts,
                     status, words.since(released))
        if alerts != expected:
            env.scoreboard.error(f"case {number} ({name}): REPLAY_ALERTS reads {alerts}, expected {expected}")
        if words.since(released):
            env.scoreboard.error(f"case {number} ({name}): clear words {words.since(released)} before any command")
        if status != {"FAILED": 0, "ACTIVE": 0, "CONSECUTIVE": 0}:
            env.scoreboard.error(f"case {number} ({name}): REPLAY_STATUS {status} 100 cycles after reset")

        # Bring the block up and check that a line goes through
        await env.bring_up(registers={"REFRESH": refresh}, reset=False)
        address = line_address(subch=number % 2, rank=number % 2, bg=number, bank=1, row=30 + number, col=number)
        data = random_bytes(rng, LINE)
        await env.write(0, address, data, awid=1)
        result = await env.read(1, address, LINE, arid=1)
        if result.data != data:
            env.scoreboard.error(f"case {number} ({name}): line {address:#x} read back other data")
        await env.drain()
        if await env.read_reg("REPLAY_ALERTS") != expected:
            env.scoreboard.error(f"case {number} ({name}): REPLAY_ALERTS changed during bring-up")
    env.finish()

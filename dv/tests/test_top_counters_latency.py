"""Read latency counters at saturation."""

import cocotb

from mdc_tb import counters
from mdc_tb.env import Env
from mdc_tb.scoreboard import COMPLETION_LIMIT

LINE = 64
LAT_MAX_LIMIT = 65535


@cocotb.test()
async def latency_max_saturates(dut):
    """A read held for more than 65,535 cycles before the enable leaves LAT_MAX at 65,535 and LAT_SUM exact."""
    env = Env(dut, "latency_max")

    # Bring the models up once, then start again from reset without the enable
    await env.bring_up()
    await env.apply_reset()
    regmap = env.regmap
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1))
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1))
    await env.poll_field("STATUS", "INIT_COMPLETE", 1)

    # The completion bound holds only while the block is enabled, so the watchdog stops here
    env._watchdog.cancel()

    # Hold one read past the saturation point, then enable
    event = env.masters[1].init_read(0x4000, LINE, arid=3)
    hold = LAT_MAX_LIMIT + 100
    env.log.info("holding one read on port 1 for %d cycles before the enable", hold)
    await env.cycles(hold)
    enabled_at = env.now()
    await env.enable()
    await event.wait()
    latency = env.scoreboard.read_latencies[-1]
    env.log.info("the read returned %d cycles after its AR, %d after the enable", latency, env.now() - enabled_at)
    if env.now() - enabled_at > COMPLETION_LIMIT:
        env.scoreboard.error(f"the read took {env.now() - enabled_at} cycles after the enable")
    await env.drain()
    await env.wait_idle()

    # Compare with the block idle
    await counters.take_snapshot(env)
    values = await counters.read_snapshot(env)
    check = counters.CounterCheck(env, "latency")
    check.compare("port 1 LAT_MAX", values[(1, "LAT_MAX")], min(latency, LAT_MAX_LIMIT), 0)
    check.compare("port 1 LAT_SUM", values[(1, "LAT_SUM")], latency, 0)
    check.compare("port 1 RD_LINES", values[(1, "RD_LINES")], 1, 0)
    for port in (0, 2, 3):
        check.compare(f"port {port} LAT_SUM", values[(port, "LAT_SUM")], 0, 0)
    for line in check.lines:
        env.log.info("%s", line)
    env.finish()

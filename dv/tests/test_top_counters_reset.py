"""Performance counters counted from reset."""

import random

import cocotb

from mdc_tb import counters
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64
BASE = 0x20000000


@cocotb.test()
async def counts_from_reset_without_clear(dut):
    """Counters start at 0 after reset: a snapshot taken with no CLEAR matches the monitors."""
    env = Env(dut, "counters_reset")
    rng = random.Random(611)

    # Count the device model's commands from the reset on
    await env.apply_reset()
    reset_end = env.now()
    before = counters.model_stats(env)
    await env.bring_up(reset=False)

    # Write lines and read them back, one burst at a time, on every port
    latencies = {port: [] for port in range(4)}
    read_lines = {port: 0 for port in range(4)}
    write_lines = {port: 0 for port in range(4)}
    for port in range(4):
        base = BASE + port * 0x10000
        count = 2 + port
        for index in range(count):
            await env.write(port, base + index * LINE, random_bytes(rng, LINE), awid=1)
            write_lines[port] += 1
        bursts = [(base + index * LINE, LINE) for index in range(count)] + [(base, count * LINE)]
        for address, length in bursts:
            first = len(env.scoreboard.read_latencies)
            await env.read(port, address, length, arid=2)
            latencies[port] += env.scoreboard.read_latencies[first:]
            read_lines[port] += length // LINE
        env.log.info("port %d: %d lines written, %d read in %d bursts, latencies %s", port, write_lines[port],
                     read_lines[port], len(bursts), latencies[port])

    # Snapshot once the block is idle; refresh may still issue in the last 8 cycles
    await env.drain()
    await env.wait_idle()
    early = counters.model_stats(env)
    await env.cycles(8)
    snapshot = await counters.take_snapshot(env)
    after = counters.model_stats(env)
    window = max(sum(after[subch].values()) - sum(early[subch].values()) for subch in range(2))
    values = await counters.read_snapshot(env)

    # Compare every counter with the monitors
    check = counters.CounterCheck(env, "from reset")
    check.commands(values, before, after, tolerance=window)
    for port in range(4):
        check.compare(f"port {port} RD_LINES", values[(port, "RD_LINES")], read_lines[port], 0)
        check.compare(f"port {port} WR_LINES", values[(port, "WR_LINES")], write_lines[port], 0)
        check.compare(f"port {port} LAT_SUM", values[(port, "LAT_SUM")], sum(latencies[port]), 0)
        check.compare(f"port {port} LAT_MAX", values[(port, "LAT_MAX")], max(latencies[port]), 0)
    check.compare("CYCLES", values["CYCLES"], snapshot - reset_end, 8)
    for line in check.lines:
        env.log.info("%s", line)
    env.finish()

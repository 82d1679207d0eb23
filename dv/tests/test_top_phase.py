"""Top-level tests of the DFI data timing at every phase offset of CL and CWL."""

import random

import cocotb

from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64

# Every phase offset of CL and of CWL, at DDR5-4800 latencies and at short ones
LATENCIES = [(40, 38), (41, 39), (42, 40), (43, 41), (22, 16), (23, 17), (24, 18), (25, 19)]


async def write_and_read_back(env, rng, lines):
    """Write random data to lines on every port and both sub-channels, then read it back."""
    expected = {}
    for index in range(lines):
        port = index % 4
        address = 0x400000 + 0x10000 * port + LINE * index
        data = random_bytes(rng, LINE)
        await env.write(port, address, data, awid=port)
        expected[address] = (port, data)
    for address, (port, data) in expected.items():
        result = await env.read(port, address, LINE, arid=port)
        if result.data != data:
            env.scoreboard.error(f"line {address:#x} read back other data with CL and CWL as set")


@cocotb.test()
async def every_phase_offset(dut):
    """Write and read back lines with CL and CWL at each of the four phase offsets."""
    rng = random.Random(61)
    env = Env(dut, "phase_offsets")
    for cl, cwl in LATENCIES:
        await env.bring_up(registers={"T_CL": cl, "T_CWL": cwl})
        env.log.info("CL %d and CWL %d: phase offsets %d and %d", cl, cwl, cl % 4, cwl % 4)
        await write_and_read_back(env, rng, 16)
        await env.drain()
        await env.wait_idle()
        env.check_device_contents()
    env.finish()


@cocotb.test()
async def partial_writes_at_odd_offsets(dut):
    """Read-modify-writes with CL and CWL both at phase offset 3."""
    env = Env(dut, "partial_odd")
    await env.bring_up(registers={"T_CL": 43, "T_CWL": 39})
    rng = random.Random(67)
    for index in range(12):
        port = index % 4
        address = 0x500000 + LINE * index
        full = random_bytes(rng, LINE)
        await env.write(port, address, full, awid=port)
        offset = rng.randrange(1, LINE - 8)
        patch = random_bytes(rng, 8)
        await env.write(port, address + offset, patch, awid=port)
        expected = full[:offset] + patch + full[offset + 8:]
        result = await env.read(port, address, LINE, arid=port)
        if result.data != expected:
            env.scoreboard.error(f"line {address:#x} did not merge its partial write")
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    env.finish()

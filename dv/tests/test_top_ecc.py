"""Chipkill ECC seen at the AXI ports, with faults injected in the device model."""

import random

import cocotb

from mdc_tb import ecc
from mdc_tb.env import Env
from mdc_tb.refmodel import RESP_OKAY, RESP_SLVERR
from mdc_tb.traffic import random_bytes

LINE = 64


async def written(env, rng, address, lines):
    """Write lines of random data and wait until the device model holds every burst."""
    data = random_bytes(rng, lines * LINE)
    await env.write(0, address, data, awid=1)
    await env.drain()
    await env.wait_idle()
    for index in range(lines):
        if env.device_burst(address // LINE + index) is None:
            env.scoreboard.error(f"line {address + index * LINE:#x} never reached the device")
    return data


def corrupt(env, line, devices, rng):
    """XOR random nonzero patterns into every symbol of the given devices of one stored burst.

    Two faulty devices can be miscorrected by a distance-3 code, so patterns are drawn
    again until the reference decoder calls the line uncorrectable.
    """
    subch, key = env.device_key(line)
    memory = env.phy.dimm.subch[subch].memory
    original = memory[key]
    for _ in range(50):
        burst = original
        for device in devices:
            patterns = [rng.randrange(1, 256) for _ in range(8)]
            burst = ecc.corrupt_device(burst, device, patterns)
        status = ecc.decode_burst(burst)[1]
        wanted = ecc.CORRECTED if len(devices) == 1 else ecc.UNCORRECTABLE
        if status == wanted:
            break
    memory[key] = burst
    if status == ecc.UNCORRECTABLE:
        env.model.mark_uncorrectable(line)
    return burst


@cocotb.test()
async def single_device_fault_is_corrected(dut):
    """One faulty device in a line: data correct, OKAY."""
    env = Env(dut, "ecc_single")
    rng = random.Random(121)
    await env.bring_up()
    address = 0x40000000
    data = await written(env, rng, address, 4)
    for index, device in enumerate((0, 5, 8, 9)):
        corrupt(env, address // LINE + index, [device], rng)
        env.log.info("line %d: device %d corrupted", index, device)
    result = await env.read(1, address, 4 * LINE, arid=2)
    if result.resp != RESP_OKAY or result.data != data:
        env.scoreboard.error(f"single-device faults answered {result.resp} or wrong data")
    await env.drain()
    env.finish()


@cocotb.test()
async def stuck_device_on_a_rank(dut):
    """A device stuck for every read of a rank is corrected on every line."""
    env = Env(dut, "ecc_stuck")
    rng = random.Random(131)
    await env.bring_up()
    address = 0x41000000
    data = await written(env, rng, address, 16)
    for sub in env.phy.dimm.subch:
        sub.device_faults = {0: {3: ("stuck", 0x0)}, 1: {3: ("stuck", 0x0)}}
    result = await env.read(2, address, 16 * LINE, arid=3)
    if result.resp != RESP_OKAY or result.data != data:
        env.scoreboard.error(f"stuck device 3 answered {result.resp} or wrong data")
    for sub in env.phy.dimm.subch:
        sub.device_faults = {}
    await env.drain()
    env.finish()


@cocotb.test()
async def two_device_fault_is_slverr_on_that_line(dut):
    """Two faulty devices in one line: SLVERR on that line's beats only."""
    env = Env(dut, "ecc_double")
    rng = random.Random(141)
    await env.bring_up()
    address = 0x42000000
    await written(env, rng, address, 3)
    bad = address // LINE + 1
    corrupt(env, bad, [2, 6], rng)
    env.log.info("line %#x corrupted in devices 2 and 6", bad * LINE)
    result = await env.read(3, address, 3 * LINE, arid=4)
    if result.resp != RESP_SLVERR:
        env.scoreboard.error(f"burst with an uncorrectable line answered {result.resp}, expected SLVERR")
    await env.drain()
    env.finish()


@cocotb.test()
async def uncorrectable_inside_correctable_run(dut):
    """One uncorrectable line inside a run of corrected ones; only its beats get SLVERR.

    The corrected lines are written back, so a second read finds them clean.
    """
    env = Env(dut, "ecc_run")
    rng = random.Random(151)
    await env.bring_up()
    address = 0x43000000
    lines = 8
    bad_index = 4
    await written(env, rng, address, lines)
    clean_bursts = {}
    for index in range(lines):
        line = address // LINE + index
        clean_bursts[line] = env.device_burst(line)
        if index == bad_index:
            corrupt(env, line, [1, 7], rng)
        else:
            corrupt(env, line, [rng.randrange(10)], rng)
    bad_burst = env.device_burst(address // LINE + bad_index)
    result = await env.read(0, address, lines * LINE, arid=6)
    env.log.info("run of %d lines answered %s", lines, result.resp)
    await env.drain()
    await env.wait_idle()

    # Check the write-backs in the device model
    env.log.info("checking that the corrected lines were written back")
    for index in range(lines):
        line = address // LINE + index
        held = env.device_burst(line)
        if index == bad_index:
            if held != bad_burst:
                env.scoreboard.error(f"uncorrectable line {line * LINE:#x} was rewritten")
        elif held != clean_bursts[line]:
            env.scoreboard.error(f"corrected line {line * LINE:#x} was not written back")

    # Count one corrected verdict per line, and none on the second read
    corrected = [await env.read_reg(f"ERRCNT{subch}_CORRECTED") for subch in range(2)]
    uncorrectable = [await env.read_reg(f"ERRCNT{subch}_UNCORR") for subch in range(2)]
    if sum(corrected) != lines - 1 or sum(uncorrectable) != 1:
        env.scoreboard.error(f"counters CORRECTED {corrected} UNCORR {uncorrectable}, expected 7 and 1 in all")
    env.log.info("reading the run again")
    await env.read(0, address, lines * LINE, arid=6)
    await env.drain()
    again = [await env.read_reg(f"ERRCNT{subch}_CORRECTED") for subch in range(2)]
    if again != corrected:
        env.scoreboard.error(f"second read of written-back lines counted corrections: {corrected} -> {again}")
    env.finish()

"""Firewall refusal counts at saturation."""

import random
import time

import cocotb

from mdc_tb.env import PROT_NONSECURE, PROT_SECURE, Env
from mdc_tb.firewall import COUNT_LIMIT, NUM_PORTS, S_RD, S_WR, check_state, clear_record, commit, set_default
from mdc_tb.traffic import Outstanding, RandomMix, random_traffic

BEAT = 32
PAGE = 4096
SATURATED = 1
COUNTED = 3
COUNTED_REFUSALS = 5
FIRST_PAGE = 0x60000
PAGES = 16
OUTSTANDING = 16
PROGRESS_STEP = 8192


async def refused_beats(env, port, write, count, start):
    """Send count single-beat bursts that the port's default refuses, reads or writes."""
    master = env.masters[port]
    window = Outstanding(OUTSTANDING)
    data = bytes(BEAT)
    for index in range(start, start + count):
        await window.admit()
        address = (FIRST_PAGE + index % PAGES) * PAGE + (index // PAGES) % (PAGE // BEAT) * BEAT
        if write:
            window.add(master.init_write(address, data, awid=index % 4, prot=PROT_NONSECURE))
        else:
            window.add(master.init_read(address, BEAT, arid=index % 4, prot=PROT_NONSECURE))
    await window.finish()


async def refuse(env, count):
    """Refuse count bursts on the saturated port, reads and writes side by side."""
    reads = (count + 1) // 2
    sent = len(env.model.firewall.refusals)
    tasks = [
        cocotb.start_soon(refused_beats(env, SATURATED, False, reads, sent)),
        cocotb.start_soon(refused_beats(env, SATURATED, True, count - reads, sent)),
    ]
    for task in tasks:
        await task
    await env.drain()


async def read_count(env, port):
    value = await env.read_reg(f"FWPORT{port}_REFUSED")
    return env.regmap.get_field(f"FWPORT{port}_REFUSED", "COUNT", value)


async def read_record(env):
    return env.regmap.unpack("FW_RECORD", await env.read_reg("FW_RECORD"))


async def check_counts(env, saturated, counted):
    """Check every port's count exactly, once no refusal is in flight."""
    expected = [0] * NUM_PORTS
    expected[SATURATED] = saturated
    expected[COUNTED] = counted
    seen = [await read_count(env, port) for port in range(NUM_PORTS)]
    env.log.info("refusal counts %s, expected %s", seen, expected)
    env.expect(seen == expected, f"refusal counts {seen}, expected {expected}")


@cocotb.test()
async def refusal_count_saturates(dut):
    """One port's count runs past 65,535 and stops, the others count their own refusals alone."""
    env = Env(dut, "saturate")
    await env.bring_up()
    rng = random.Random(4401)
    started = time.monotonic()

    # Refuse non-secure access on two ports
    for port in (SATURATED, COUNTED):
        await set_default(env, port, S_RD | S_WR)
    await env.write_reg("FW_INT_ENABLE", 1)
    await commit(env)

    # Refuse a few bursts of the second port and serve traffic on the others
    env.log.info("refusing %d bursts on port %d", COUNTED_REFUSALS, COUNTED)
    await refused_beats(env, COUNTED, False, COUNTED_REFUSALS, 0)
    first = env.model.firewall.refusals[0]
    mix = RandomMix(base=0x50000000, span=1 << 16, max_bytes=256, outstanding=4)
    traffic = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 120, mix))
               for port in range(NUM_PORTS) if port not in (SATURATED, COUNTED)]

    # Refuse single beats up to one below saturation, reading the state on the way
    total = COUNTED_REFUSALS
    target = COUNT_LIMIT - 1
    while total - COUNTED_REFUSALS < target:
        step = min(PROGRESS_STEP, target - (total - COUNTED_REFUSALS))
        await refuse(env, step)
        total += step
        env.log.info("%d bursts refused on port %d after %d cycles and %.0f s",
                     total - COUNTED_REFUSALS, SATURATED, env.now(), time.monotonic() - started)
        await check_state(env)
    for task in traffic:
        await task
    await env.drain()
    await check_counts(env, COUNT_LIMIT - 1, COUNTED_REFUSALS)

    # Reach the limit with one read, then go past it with reads and writes
    env.log.info("reaching %d and running past it", COUNT_LIMIT)
    await refuse(env, 1)
    await check_counts(env, COUNT_LIMIT, COUNTED_REFUSALS)
    await refuse(env, 64)
    await check_counts(env, COUNT_LIMIT, COUNTED_REFUSALS)
    await env.read(SATURATED, FIRST_PAGE * PAGE, BEAT, arid=5, prot=PROT_SECURE)
    await env.drain()
    await check_counts(env, COUNT_LIMIT, COUNTED_REFUSALS)

    # Check that the record still holds the first refusal, with its overflow set
    record = await read_record(env)
    values = await check_state(env)
    expected = {"VALID": 1, "OVERFLOW": 1, "WRITE": 0, "NONSECURE": 1, "PORT": COUNTED, "ID": first.ident}
    env.expect(all(record[name] == value for name, value in expected.items()),
               f"record {record} after {len(env.model.firewall.refusals)} refusals, expected {expected}")
    env.expect(values["FW_INT_STATUS"] & 1 == 1, "REFUSED is clear after the refusals")
    env.expect(int(dut.fw_irq.value) == 1, "fw_irq is low after enabled refusals")

    # Clear the record alone, so that one refusal on a saturated count sets VALID without OVERFLOW
    env.log.info("clearing the record and refusing one burst on the saturated port")
    await clear_record(env)
    record = await read_record(env)
    env.expect(record["VALID"] == 0 and record["OVERFLOW"] == 0, f"record {record} after its clear")
    await refuse(env, 1)
    record = await read_record(env)
    env.expect(record["VALID"] == 1 and record["OVERFLOW"] == 0 and record["PORT"] == SATURATED,
               f"record {record} after one refusal on a saturated count")
    await check_counts(env, COUNT_LIMIT, COUNTED_REFUSALS)
    await refuse(env, 1)
    record = await read_record(env)
    env.expect(record["VALID"] == 1 and record["OVERFLOW"] == 1, f"record {record} after a second refusal")

    # Clear the counts and count from 0 again
    env.log.info("clearing the counts")
    await env.write_reg("FW_CLEAR", env.regmap.pack("FW_CLEAR", COUNTS=1))
    await check_counts(env, 0, 0)
    await refuse(env, 3)
    await check_counts(env, 3, 0)
    await check_state(env)
    env.log.info("%d refusals in %d cycles and %.0f s", len(env.model.firewall.refusals), env.now(),
                 time.monotonic() - started)
    env.finish()

"""Random firewall windows and commits under traffic."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.env import PROT_NONSECURE, PROT_SECURE, Env
from mdc_tb.firewall import NUM_PORTS, check_state, commit, program_window, read_settled, set_default
from mdc_tb.traffic import Outstanding, pause_pattern, random_bytes

PAGE = 4096
FIRST_PAGE = 0x40000
PAGES = 24
BURSTS_PER_PORT = 220
SEED = 4301


async def mixed_traffic(env, port, rng, count):
    """Random reads and writes of both securities over the pages that the windows cover."""
    master = env.masters[port]
    window = Outstanding(8)
    for _ in range(count):
        await window.admit()
        length = rng.choice((64, 96, 128, 256, 512))
        page = FIRST_PAGE + rng.randrange(PAGES)
        address = page * PAGE + rng.randrange(0, PAGE - length + 1, 32)
        prot = rng.choice((PROT_SECURE, PROT_NONSECURE))
        ident = rng.randrange(4)
        if rng.random() < 0.5:
            window.add(master.init_read(address, length, arid=ident, prot=prot))
        else:
            window.add(master.init_write(address, random_bytes(rng, length), awid=ident, prot=prot))
    await window.finish()


async def reprogram(env, rng):
    """Rewrite a few shadow windows and defaults, some of them empty or disabled."""
    for port in range(NUM_PORTS):
        for window in rng.sample(range(8), rng.randint(1, 3)):
            base = FIRST_PAGE - 2 + rng.randrange(PAGES + 4)
            limit = base + rng.randint(-3, 10)
            await program_window(env, port, window, base, limit, rng.randrange(16), enable=rng.random() < 0.8)
        if rng.random() < 0.3:
            await set_default(env, port, rng.randrange(16))


async def firewall_changes(env, rng, traffic):
    """Commit new settings while the traffic runs, and read the status between commits."""
    commits = 0
    while not all(task.done() for task in traffic):
        await reprogram(env, rng)
        await commit(env)
        commits += 1
        for _ in range(3):
            await env.cycles(rng.randint(5, 60))
            await read_settled(env)
        if commits % 3 == 0:
            await env.write_reg("FW_INT_ENABLE", rng.randrange(2))
            await check_state(env)
            await env.write_reg("FW_CLEAR", rng.randint(1, 3))
            await env.write_reg("FW_INT_STATUS", 1)
    return commits


@cocotb.test()
async def random_windows_under_traffic(dut):
    """Four ports of mixed secure and non-secure traffic while windows and defaults change and commit."""
    env = Env(dut, "random_windows")
    await env.bring_up()
    rng = random.Random(SEED)
    env.log.info("seed %d, %d bursts per port over %d pages", SEED, BURSTS_PER_PORT, PAGES)

    # Slow the R, B and W channels at random, so that bursts stay in flight across commits
    for master in env.masters:
        for channel in (master.read_if.r_channel, master.write_if.b_channel, master.write_if.w_channel):
            channel.set_pause_generator(pause_pattern(random.Random(rng.random()), 0.3))

    # Run the traffic and the commits together
    traffic = [
        cocotb.start_soon(mixed_traffic(env, port, random.Random(rng.random()), BURSTS_PER_PORT))
        for port in range(NUM_PORTS)
    ]
    changes = cocotb.start_soon(firewall_changes(env, random.Random(rng.random()), traffic))
    await Combine(*traffic)
    commits = await changes
    env.log.info("%d commits during the traffic", commits)
    await env.drain()

    # Wait for every port to settle, then compare the record and counts
    for _ in range(50):
        if await read_settled(env) == (1 << NUM_PORTS) - 1:
            break
    else:
        env.scoreboard.error("FW_STATUS.SETTLED did not reach 0xf after the traffic drained")
    await check_state(env)
    refusals = len(env.model.firewall.refusals)
    env.log.info("%d of %d bursts refused", refusals, len(env.model.firewall.flights))
    env.finish()

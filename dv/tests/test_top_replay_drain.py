"""Draining after a failed replay."""

import random

import cocotb

from mdc_tb import ecc
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import fit, on_command
from mdc_tb.refmodel import LINE_MASK_ALL
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.traffic import Outstanding, random_bytes
from test_top_replay import FailedResponses, bring_up, check_registers, complete_all, line_address, log_events, \
    nth_column, seed, tck, wait_all, wait_for

LINE = 64
PAGE = 4096
LATENCY = 16
BASE = 0x0100_0000
LINES = 4096
IN_FLIGHT = 6
IDS = (0, 1, 2, 3)
FAULT_AFTER_CYCLES = 300
TRAFFIC_CYCLES = 1500
STREAM_FAULTS = (4, 6, 8, 10, 12, 14)
STALL_SEEDS = (5, 6, 7)
STALL_LONGEST = 8
RUN_LONGEST = 12
NEAR_STALL = 0.8
NEAR_AFTER = 5


def random_incr(rng, base=BASE, lines=LINES):
    """An INCR burst of 1 to 16 beats of any size and alignment that stays inside its 4 KB page."""
    size = rng.randrange(6)
    beat = 1 << size
    address = base + rng.randrange(lines * LINE)
    length = rng.randint(1, 16) * beat - address % beat
    length = min(length, PAGE - address % PAGE)
    return address, length, size


async def random_port(env, port, rng, until):
    """Keep six random bursts in flight on a port, half of them reads, until a cycle."""
    master = env.masters[port]
    window = Outstanding(IN_FLIGHT)
    while env.now() < until:
        await window.admit()
        address, length, size = random_incr(rng)
        identifier = rng.choice(IDS)
        if rng.random() < 0.5:
            window.add(master.init_read(address, length, arid=identifier, size=size))
        else:
            window.add(master.init_write(address, random_bytes(rng, length), awid=identifier, size=size))
    await window.finish()


def ready_stalls(rng, near):
    """Pause pattern for RREADY or BREADY: low in stretches of 1 to 8 cycles for about 40 % of the cycles,
    and low nearly throughout while near() holds."""
    while True:
        for _ in range(rng.randint(1, STALL_LONGEST)):
            yield True
        run = rng.randint(1, RUN_LONGEST)
        while run and not (near() and rng.random() < NEAR_STALL):
            run -= 1
            yield False


def preload(env, rng, addresses):
    """Place random clean lines in the device model and the reference model, as if written long ago."""
    lines = {address // LINE: random_bytes(rng, LINE) for address in addresses}
    for line, data in lines.items():
        subch, key = env.device_key(line)
        env.phy.dimm.subch[subch].memory[key] = ecc.encode_line(data)
    records = env.model.start_write(-1, 0, {line: (LINE_MASK_ALL, ecc.line_to_int(data))
                                            for line, data in lines.items()})
    env.model.end_write(records, 0)


async def check_drained(env, rcd, failed, tasks, writes=True):
    """Wait for every burst to complete and check the failure as the ports and registers show it."""
    ended = await wait_for(env, lambda: all(task.done() for task in tasks), COMPLETION_LIMIT,
                           "the completion of every burst sent")
    env.log.info("every burst sent has completed by cycle %d", env.now())
    if ended and await complete_all(env, COMPLETION_LIMIT, "after the traffic stopped"):
        await env.drain()
        await env.wait_idle()
        env.log.info("idle at cycle %d", env.now())
    else:
        await complete_all(env, 16, "after the traffic stopped")

    # Check the failure and the responses after it
    log_events(env, rcd, rcd.epoch())
    env.log.info("after the failure at cycle %s: %d R beats and %d B checked for SLVERR", rcd.failed_at,
                 failed.beats, failed.responses)
    if len(rcd.epoch()) != 1 or not rcd.failed:
        env.scoreboard.error(f"expected the first ALERT to fail the replay, got {len(rcd.epoch())} ALERTs, "
                             f"failed {rcd.failed}")
    if not failed.beats or (writes and not failed.responses):
        env.scoreboard.error(f"only {failed.beats} R beats and {failed.responses} B came after the failure")
    await check_registers(env, rcd)


async def random_case(dut, name, default_seed):
    """Random bursts on four ports, with bad parity on the first command after 300 cycles of traffic."""
    env = Env(dut, name)
    rcd = fit(env, LATENCY, limit=1)
    await bring_up(env, rcd, latency=LATENCY, limit=1)
    failed = FailedResponses(env, rcd)
    await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", REPLAY_FAIL=1))
    run_seed = seed(default_seed)
    env.log.info("seed %d", run_seed)
    rng = random.Random(run_seed)

    # Start the traffic and fail the replay at the first ALERT
    start = env.now()
    until = start + TRAFFIC_CYCLES
    tasks = [cocotb.start_soon(random_port(env, port, random.Random(rng.random()), until)) for port in range(4)]
    rcd.add_fault(on_command(after=tck(env) + PHASES * FAULT_AFTER_CYCLES))
    await wait_for(env, lambda: rcd.failed, 2 * FAULT_AFTER_CYCLES, "the failed replay")
    env.log.info("replay fails at cycle %s with %d bursts outstanding", rcd.failed_at, env.scoreboard.outstanding())

    # Let the traffic run on, then wait for every burst
    await wait_for(env, lambda: env.now() >= until, TRAFFIC_CYCLES, "the end of the traffic")
    env.log.info("traffic stopped at cycle %d with %d bursts outstanding", env.now(), env.scoreboard.outstanding())
    await check_drained(env, rcd, failed, tasks)
    failed.check_flag()
    env.finish()


@cocotb.test()
async def random_bursts_seed_1(dut):
    """Random bursts of 1 to 16 beats on four ports, and the first ALERT fails the replay (seed 1)."""
    await random_case(dut, "drain_seed_1", 1)


@cocotb.test()
async def random_bursts_seed_2(dut):
    """The same on seed 2."""
    await random_case(dut, "drain_seed_2", 2)


@cocotb.test()
async def random_bursts_seed_3(dut):
    """The same on seed 3."""
    await random_case(dut, "drain_seed_3", 3)


@cocotb.test()
async def random_bursts_seed_13(dut):
    """The same on seed 13."""
    await random_case(dut, "drain_seed_13", 13)


@cocotb.test()
async def streamed_reads_of_one_port(dut):
    """Port 1 streams reads from open rows of sub-channel B, and an RD among them fails the replay."""
    env = Env(dut, "drain_one_port")
    rcd = fit(env, LATENCY, limit=1)
    rng = random.Random(3201)
    master = env.masters[1]
    failed = FailedResponses(env, rcd)
    for number, position in enumerate(STREAM_FAULTS):
        await bring_up(env, rcd, latency=LATENCY, limit=1)
        await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", REPLAY_FAIL=1))
        failed.beats = failed.responses = failed.crossed_beats = failed.crossed_responses = 0

        # Fill one row of every bank group of sub-channel B
        row = 100 + number
        addresses = [line_address(subch=1, bg=bg, row=row, col=col) for bg in range(8) for col in range(8)]
        preload(env, rng, addresses)
        rng.shuffle(addresses)

        # Stream the reads and fail the replay on one RD of the stream
        rcd.add_fault(nth_column(Cmd.RD, position, subch=1, start=tck(env)))
        env.log.info("round %d: %d reads of port 1 from row %d, parity error on RD %d of sub-channel B", number,
                     len(addresses), row, position)
        reads = [master.init_read(address, LINE, arid=index % 8) for index, address in enumerate(addresses)]
        await wait_for(env, lambda: rcd.failed, 1000, "the failed replay")
        env.log.info("round %d: replay fails at cycle %s with %d reads of port 1 accepted and not complete", number,
                     rcd.failed_at, env.scoreboard.ports[1].outstanding())
        await check_drained(env, rcd, failed, [cocotb.start_soon(wait_all(reads))], writes=False)
        failed.check_flag()
        env.finish()


@cocotb.test()
async def ready_stalls_across_the_failure(dut):
    """Random bursts with RREADY and BREADY of every port low in random stretches, most of all around the
    failing ALERT, so that beats and B presented before cycle A + 2 are taken after it (seeds 5, 6 and 7)."""
    env = Env(dut, "drain_stalls")
    rcd = fit(env, LATENCY, limit=1)
    failed = FailedResponses(env, rcd)
    channels = failed.r_watch + failed.b_watch
    crossed_beats = crossed_responses = 0

    # Stall hardest from the bad command, when the RCD model learns cycle A, to five cycles after A
    def near():
        return rcd.failed_at is not None and env.now() <= rcd.failed_at + NEAR_AFTER

    for run_seed in sorted({seed(default) for default in STALL_SEEDS}):
        await bring_up(env, rcd, latency=LATENCY, limit=1)
        await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", REPLAY_FAIL=1))
        failed.beats = failed.responses = failed.crossed_beats = failed.crossed_responses = 0
        held_before = [channel.held for channel in channels]
        env.log.info("seed %d", run_seed)
        rng = random.Random(run_seed)

        # Stall RREADY and BREADY of every port
        for master in env.masters:
            master.read_if.r_channel.set_pause_generator(ready_stalls(random.Random(rng.random()), near))
            master.write_if.b_channel.set_pause_generator(ready_stalls(random.Random(rng.random()), near))

        # Start the traffic and fail the replay at the first ALERT
        start = env.now()
        until = start + TRAFFIC_CYCLES
        tasks = [cocotb.start_soon(random_port(env, port, random.Random(rng.random()), until)) for port in range(4)]
        rcd.add_fault(on_command(after=tck(env) + PHASES * FAULT_AFTER_CYCLES))
        await wait_for(env, lambda: rcd.failed, 2 * FAULT_AFTER_CYCLES, "the failed replay")
        env.log.info("seed %d: replay fails at cycle %s with %d bursts outstanding", run_seed, rcd.failed_at,
                     env.scoreboard.outstanding())
        await wait_for(env, lambda: env.now() >= until, TRAFFIC_CYCLES, "the end of the traffic")
        await check_drained(env, rcd, failed, tasks)
        failed.check_flag()

        # Count what crossed cycle A + 2 while held
        held = [channel.held - before for channel, before in zip(channels, held_before)]
        env.log.info("seed %d: %d R beats and %d B presented before cycle A + 2 and taken at or after it", run_seed,
                     failed.crossed_beats, failed.crossed_responses)
        env.log.info("seed %d: taken after waiting for READY, R of ports 0 to 3: %s, B: %s", run_seed,
                     held[:4], held[4:])
        crossed_beats += failed.crossed_beats
        crossed_responses += failed.crossed_responses

    # Fail a run that never held a beat or B across the failure
    env.log.info("over all seeds: %d R beats and %d B crossed cycle A + 2 while held", crossed_beats,
                 crossed_responses)
    if not crossed_beats or not crossed_responses:
        env.scoreboard.error(f"only {crossed_beats} R beats and {crossed_responses} B were presented before cycle "
                             f"A + 2 and taken at or after it, so the held case was not reached")
    env.finish()

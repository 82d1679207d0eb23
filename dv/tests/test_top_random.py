"""Random top-level traffic on fixed seeds, with backpressure, urgency, refresh and tiling."""

import os
import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.env import Env
from mdc_tb.traffic import (
    RandomMix,
    fill_frames,
    map_with_frames,
    pause_pattern,
    random_traffic,
    tile_fetch,
    tiled_frames,
)

SEED = int(os.environ.get("MDC_SEED", "1234"))
SCALE = float(os.environ.get("MDC_SCALE", "1"))


def backpressure(env, rng, share):
    for master in env.masters:
        master.read_if.r_channel.set_pause_generator(pause_pattern(random.Random(rng.random()), share))
        master.write_if.b_channel.set_pause_generator(pause_pattern(random.Random(rng.random()), share))


async def run_mix(env, rng, count, mix_for_port):
    tasks = [
        cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), count, mix_for_port(port)))
        for port in range(4)
    ]
    await Combine(*tasks)


@cocotb.test()
async def random_mixed_four_ports(dut):
    """Four ports, mixed reads and writes, random lengths and sizes, R and B backpressure, port 0 urgent."""
    env = Env(dut, "random")
    rng = random.Random(SEED)
    env.log.info("seed %d", SEED)
    await env.bring_up()
    backpressure(env, rng, 0.3)
    dut.urgent.value = 0b0001
    count = int(60 * SCALE)

    # Share one 64 KB window so that lines collide across ports
    def mix(port):
        return RandomMix(
            base=0x10000000,
            span=1 << 16,
            read_share=0.55,
            max_bytes=256,
            sizes=(0, 2, 3, 4, 5, 5, 5),
            ids=(0, 1, 2, 3),
            outstanding=6,
            lock_share=0.05,
        )

    await run_mix(env, rng, count, mix)
    env.log.info("narrow mix done, %s", env.scoreboard.summary())

    # Spread full-width bursts over a large span
    def wide(port):
        return RandomMix(base=port << 30, span=1 << 30, read_share=0.5, max_bytes=1024, aligned=True, outstanding=8)

    await run_mix(env, rng, count, wide)
    await env.drain()
    dut.urgent.value = 0
    await env.wait_idle()
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def refresh_under_load(dut):
    """Sustained traffic over several refresh intervals; the device model checks the refresh debt."""
    env = Env(dut, "refresh")
    rng = random.Random(SEED + 1)
    await env.bring_up()
    interval = env.phy.dimm.timing.REFI // 4
    until = env.now() + int(6 * interval * SCALE)
    env.log.info("traffic until cycle %d, refresh interval %d cycles", until, interval)

    async def busy(port):
        local = random.Random(rng.random())
        mix = RandomMix(base=port << 28, span=1 << 22, read_share=0.6, max_bytes=512, aligned=True, outstanding=12)
        while env.now() < until:
            await random_traffic(env, port, local, 20, mix)

    await Combine(*[cocotb.start_soon(busy(port)) for port in range(4)])
    await env.drain()
    for sub in env.phy.dimm.subch:
        counts = [rank.refreshes for rank in sub.ranks]
        env.log.info("sub-channel %s refreshes per rank: %s", sub.name, counts)
    env.finish()


@cocotb.test()
async def tiled_region(dut):
    """Frames in tiled regions: write, fetch 2D blocks, and check where each line landed."""
    env = Env(dut, "tiled")
    rng = random.Random(SEED + 2)
    frames = tiled_frames(2, first_line=0x40000, pitch_lines=32, rows=32, tile_w_log2=3, tile_h_log2=4)
    frames += tiled_frames(1, first_line=0x80000, pitch_lines=24, rows=16, tile_w_log2=2, tile_h_log2=2)
    frames[2].region = 2
    fold = [0x00003, 0x0000C, 0x00030, 0x000C0, 0x40300, 0x00C00]
    await env.bring_up(map_cfg=map_with_frames(frames, fold_masks=fold))
    await fill_frames(env, 0, rng, frames)
    env.log.info("frames written, fetching blocks")
    until = env.now() + int(3000 * SCALE)
    tasks = []
    for port in range(4):
        local = random.Random(rng.random())
        tasks.append(cocotb.start_soon(tile_fetch(env, port, local, frames, until, block_rows=8, outstanding=8)))
    await Combine(*tasks)
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    env.finish()

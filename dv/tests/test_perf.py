"""Performance measurements against the stated targets."""

import os
import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb import mapping
from mdc_tb.env import Env
from mdc_tb.rcd import at_random, fit
from mdc_tb.traffic import map_with_frames, motion_fetch, random_lines, tiled_frames

CYCLES = int(os.environ.get("MDC_PERF_CYCLES", "20000"))
WARMUP = 400
LINE = 64


def record(env, name, lines):
    path = env.build / f"perf_{name}.txt"
    path.write_text("\n".join(lines) + "\n", encoding="utf-8")
    for line in lines:
        env.log.info("%s", line)


def verdict(value, target, higher_is_better=True):
    met = value >= target if higher_is_better else value <= target
    return "met" if met else "MISSED"


async def measured_window(env, cycles):
    await env.cycles(WARMUP)
    env.phy.start_measure()
    turnarounds = sum(sub.stats["turnarounds"] for sub in env.phy.dimm.subch)
    await env.cycles(cycles)
    env.phy.stop_measure()
    turnarounds = sum(sub.stats["turnarounds"] for sub in env.phy.dimm.subch) - turnarounds
    return env.phy.utilization, turnarounds


@cocotb.test()
async def perf_tile(dut):
    """Four ports fetch 2D reference blocks from tiled frames with refresh and the hammer limiter on."""
    env = Env(dut, "perf_tile")
    rng = random.Random(201)
    frames = tiled_frames(4, first_line=0x100000, pitch_lines=64, rows=256, tile_w_log2=3, tile_h_log2=4)

    # Limit each bank group to 64 activates in a window of about one refresh interval
    limiter = {
        "HAMMER_WINDOW": env.regmap.pack("HAMMER_WINDOW", SUB_CYCLES=292),
        "HAMMER_LIMIT": env.regmap.pack("HAMMER_LIMIT", ACTS=64),
    }
    await env.bring_up(map_cfg=map_with_frames(frames), registers=limiter)
    until = env.now() + WARMUP + CYCLES
    env.log.info("fetching blocks from %d tiled frames for %d cycles", len(frames), CYCLES)
    tasks = [
        cocotb.start_soon(motion_fetch(env, port, random.Random(rng.random()), frames[port], until))
        for port in range(4)
    ]
    utilization, turnarounds = await measured_window(env, CYCLES)
    await Combine(*tasks)
    await env.drain()
    refreshes = sum(rank.refreshes for sub in env.phy.dimm.subch for rank in sub.ranks)
    record(env, "tile", [
        f"perf_tile: data-bus utilization {100 * utilization:.1f} % over {CYCLES} cycles, "
        f"target >= 85 % ({verdict(utilization, 0.85)})",
        f"perf_tile: {refreshes} all-bank refreshes, {turnarounds} read-write turnarounds, "
        f"at most {max(sub.max_bg_window for sub in env.phy.dimm.subch)} activates per bank group window",
    ])
    env.finish()


@cocotb.test()
async def perf_random(dut):
    """Uniformly random 64-byte reads and writes, two reads per write, on four ports."""
    env = Env(dut, "perf_random")
    rng = random.Random(202)
    await env.bring_up()
    until = env.now() + WARMUP + CYCLES
    capacity = env.model.capacity
    tasks = [
        cocotb.start_soon(random_lines(env, port, random.Random(rng.random()), until, capacity))
        for port in range(4)
    ]
    utilization, turnarounds = await measured_window(env, CYCLES)
    await Combine(*tasks)
    await env.drain()
    record(env, "random", [
        f"perf_random: data-bus utilization {100 * utilization:.1f} % over {CYCLES} cycles, "
        f"target >= 65 % ({verdict(utilization, 0.65)})",
        f"perf_random: {turnarounds} read-write turnarounds, "
        f"{turnarounds / max(CYCLES, 1) * 1000:.1f} per 1000 cycles",
    ])
    env.finish()


def fresh_bank_lines(cfg, candidates, used):
    """Line addresses from candidates whose bank was never touched, with a row-mate for each."""
    for line, mate in candidates:
        location = mapping.map_line(cfg, line)
        bank = (location.subch, location.rank, location.bg, location.bank)
        if bank in used:
            continue
        used.add(bank)
        yield line, mate


async def idle_read(env, port, line):
    await env.drain()
    await env.cycles(50)
    before = len(env.scoreboard.read_latencies)
    await env.read(port, line * LINE, LINE, arid=port)
    return env.scoreboard.read_latencies[before]


@cocotb.test()
async def perf_latency(dut):
    """Idle read latency beyond the device's own, closed bank and open-row hit, linear and tiled."""
    env = Env(dut, "perf_latency")
    frames = tiled_frames(1, first_line=0x200000, pitch_lines=64, rows=256, tile_w_log2=3, tile_h_log2=4)
    refresh_off = env.regmap.pack("REFRESH", ENABLE=0)
    page_open = env.regmap.pack("SCHED", AUTO_PRECHARGE=0)
    await env.bring_up(map_cfg=map_with_frames(frames), registers={"REFRESH": refresh_off, "SCHED": page_open})
    timing = env.phy.dimm.timing
    device_closed = (timing.RCD + timing.CL) / 4
    device_hit = timing.CL / 4

    # Linear lines: vary bank group, bank and rank; the mate is the next column
    linear = []
    for rank in range(2):
        for bank in range(4):
            for bg in range(8):
                line = (bg << 1) | (bank << 11) | (rank << 13) | (1 << 20)
                linear.append((line, line + (1 << 4)))

    # Tiled lines: a frame row's first line; the mate is the horizontally next line
    frame = frames[0]
    tiled = [(frame.base_line + y * frame.pitch_lines + x, frame.base_line + y * frame.pitch_lines + x + 1)
             for y in range(0, 256, 17) for x in range(0, 64, 8)]

    used = set()
    lines = []
    for name, candidates in (("linear", linear), ("tiled", tiled)):
        closed, hits = [], []
        for line, mate in list(fresh_bank_lines(env.map_cfg, candidates, used))[:8]:
            closed.append(await idle_read(env, 0, line) - device_closed)
            hits.append(await idle_read(env, 0, mate) - device_hit)
        for kind, values in (("closed bank", closed), ("open-row hit", hits)):
            worst = max(values)
            lines.append(
                f"perf_latency {name} {kind}: added latency mean {sum(values) / len(values):.1f}, "
                f"max {worst:.1f} cycles over {len(values)} reads, target <= 20 ({verdict(worst, 20, False)})"
            )
    record(env, "latency", lines)
    await env.drain()
    env.finish()


# ALERT replay: cycles from each ALERT to the first replayed command
ALERT_CYCLES = int(os.environ.get("MDC_PERF_ALERT_CYCLES", "3000"))
ALERT_SETTINGS = (
    ("DDR5-4800, L 16", 16, {}),
    ("DDR5-4800, L 1", 1, {}),
    ("DDR5-4800, L 64", 64, {}),
    ("CL 123 and CWL 16, L 64", 64, {"T_CL": 123, "T_CWL": 16, "T_RDWR": 123 - 16 + 8 + 2}),
)


@cocotb.test()
async def perf_alert(dut):
    """Cycles from each ALERT to the first replayed command under random traffic, at several settings."""
    env = Env(dut, "perf_alert")
    rcd = fit(env, 16, limit=15)
    rng = random.Random(204)
    lines = []
    worst = None
    for name, latency, timing in ALERT_SETTINGS:
        # Program L and the timing, then raise random ALERTs under load
        registers = {"REPLAY_CFG": env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=latency, ALERT_LIMIT=15), **timing}
        rcd.configure(latency=latency, limit=15)
        rcd.clear_faults()
        await env.bring_up(registers=registers)
        rcd.add_fault(at_random(rng.random(), 0.01, after=4 * (env.now() + WARMUP), min_gap=400), repeat=True)
        until = env.now() + WARMUP + ALERT_CYCLES
        capacity = env.model.capacity
        tasks = [
            cocotb.start_soon(random_lines(env, port, random.Random(rng.random()), until, capacity))
            for port in range(4)
        ]
        await Combine(*tasks)
        rcd.clear_faults()
        await env.drain()
        for _ in range(1000):
            if not rcd.replaying:
                break
            await env.cycles(1)

        # Collect the figures of this setting
        events = rcd.epoch()
        resumes = [event.resume_cycles for event in events if event.resume_cycles is not None]
        if len(resumes) != len(events) or not events:
            env.phy.dimm.error(f"perf_alert {name}: {len(events)} ALERTs, {len(resumes)} reached a replay")
        if resumes:
            worst = max(resumes) if worst is None else max(worst, max(resumes))
            lines.append(f"perf_alert {name}: {len(resumes)} ALERTs, first replayed command "
                         f"{min(resumes)} to {max(resumes)} cycles after the ALERT")
    rcd.check_done()
    if worst is None:
        lines.append("perf_alert: no ALERT reached a replay, target <= 64 (MISSED)")
    else:
        lines.append(f"perf_alert: traffic resumes at most {worst} cycles after an ALERT, "
                     f"target <= 64 ({verdict(worst, 64, False)})")
        if worst > 64:
            env.phy.dimm.error(f"perf_alert: first replayed command {worst} cycles after an ALERT, target 64")
    record(env, "alert", lines)
    env.finish()

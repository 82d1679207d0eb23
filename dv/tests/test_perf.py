"""Performance measurements against the stated targets."""

import os
import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb import counters, mapping
from mdc_tb.env import Env
from mdc_tb.rcd import at_random, fit
from mdc_tb.traffic import map_with_frames, motion_fetch, random_lines, tiled_frames

CYCLES = int(os.environ.get("MDC_PERF_CYCLES", "20000"))
SEED = os.environ.get("MDC_SEED")
WARMUP = 400
LINE = 64

# Targets of the requirements
TILE_UTILIZATION = 0.85
TILE_WINDOW = 20000
RANDOM_UTILIZATION = 0.65
ADDED_LATENCY = 20


def record(env, name, lines):
    path = env.build / f"perf_{name}.txt"
    path.write_text("\n".join(lines) + "\n", encoding="utf-8")
    for line in lines:
        env.log.info("%s", line)


def seed(default):
    """The fixed seed of a run, or MDC_SEED when it is set."""
    return default if SEED is None else int(SEED)


def verdict(value, target, higher_is_better=True):
    met = value >= target if higher_is_better else value <= target
    return "met" if met else "MISSED"


async def measured_window(env, cycles, label):
    """Utilization and turnarounds from the PHY and device models, checked against the counters."""
    times = counters.CommandTimes(env)
    await env.cycles(WARMUP)
    clear_mark = await counters.clear(env)
    env.phy.start_measure()
    turnarounds = sum(sub.stats["turnarounds"] for sub in env.phy.dimm.subch)
    await env.cycles(cycles)
    env.phy.stop_measure()
    turnarounds = sum(sub.stats["turnarounds"] for sub in env.phy.dimm.subch) - turnarounds

    # Cross-check with the counters; each kind may differ only by its own events near the two writes
    snapshot_mark = await counters.take_snapshot(env)
    values = await counters.read_snapshot(env)
    check = counters.CounterCheck(env, label)
    counted = check.utilization(values, env.phy.window_phases, env.phy.window_cycles)
    check.command_window(values, times, clear_mark, snapshot_mark)
    turn_bounds = [times.bounds(subch, "TURN", clear_mark, snapshot_mark) for subch in range(2)]
    check.compare_range("turnarounds", values[(0, "TURN")] + values[(1, "TURN")],
                        sum(low for low, _ in turn_bounds), sum(high for _, high in turn_bounds))
    for line in check.lines:
        env.log.info("%s", line)
    return env.phy.utilization, turnarounds, counted


async def tile_run(env, same_bank):
    run_seed = seed(201)
    env.log.info("seed %d", run_seed)
    rng = random.Random(run_seed)
    frames = tiled_frames(4, first_line=0x100000, pitch_lines=64, rows=256, tile_w_log2=3, tile_h_log2=4)

    # Limit each bank group to 64 activates in a window of about one refresh interval
    registers = {
        "HAMMER_WINDOW": env.regmap.pack("HAMMER_WINDOW", SUB_CYCLES=292),
        "HAMMER_LIMIT": env.regmap.pack("HAMMER_LIMIT", ACTS=64),
        "REFRESH": env.regmap.pack("REFRESH", SAME_BANK=int(same_bank)),
    }
    await env.bring_up(map_cfg=map_with_frames(frames), registers=registers)
    mode = "same-bank" if same_bank else "all-bank"
    until = env.now() + WARMUP + CYCLES
    env.log.info("fetching blocks from %d tiled frames for %d cycles, %s refresh", len(frames), CYCLES, mode)
    tasks = [
        cocotb.start_soon(motion_fetch(env, port, random.Random(rng.random()), frames[port], until))
        for port in range(4)
    ]
    utilization, turnarounds, counted = await measured_window(env, CYCLES, f"perf_tile {mode}")
    await Combine(*tasks)
    await env.drain()
    refreshes = sum(sub.stats["REFAB"] + sub.stats["REFSB"] for sub in env.phy.dimm.subch)
    if same_bank:
        target = "reported beside the all-bank target"
    else:
        target = f"target >= 85 % over {TILE_WINDOW} cycles ({verdict(utilization, TILE_UTILIZATION)})"

        # Fail a miss, and a window too short to measure the target
        if utilization < TILE_UTILIZATION:
            env.phy.dimm.error(f"perf_tile {mode}: data-bus utilization {100 * utilization:.1f} %, target 85 %")
        if CYCLES < TILE_WINDOW:
            env.phy.dimm.error(f"perf_tile {mode}: window of {CYCLES} cycles, the target is over {TILE_WINDOW}")
    return [
        f"perf_tile {mode}: data-bus utilization {100 * utilization:.1f} % over {CYCLES} cycles "
        f"(counters {100 * counted:.1f} %), {target}",
        f"perf_tile {mode}: {refreshes} refreshes, {turnarounds} read-write turnarounds, "
        f"at most {max(sub.max_bg_window for sub in env.phy.dimm.subch)} activates per bank group window",
    ]


@cocotb.test()
async def perf_tile(dut):
    """Four ports fetch 2D reference blocks from tiled frames with refresh and the hammer limiter on."""
    env = Env(dut, "perf_tile")
    record(env, "tile", await tile_run(env, same_bank=False))
    env.finish()


@cocotb.test()
async def perf_tile_same_bank(dut):
    """The tiled fetch again with same-bank refresh, reported beside the target."""
    env = Env(dut, "perf_tile_same_bank")
    record(env, "tile_same_bank", await tile_run(env, same_bank=True))
    env.finish()


async def random_run(env, same_bank):
    run_seed = seed(202)
    env.log.info("seed %d", run_seed)
    rng = random.Random(run_seed)
    await env.bring_up(registers={"REFRESH": env.regmap.pack("REFRESH", SAME_BANK=int(same_bank))})
    mode = "same-bank" if same_bank else "all-bank"
    until = env.now() + WARMUP + CYCLES
    capacity = env.model.capacity
    tasks = [
        cocotb.start_soon(random_lines(env, port, random.Random(rng.random()), until, capacity))
        for port in range(4)
    ]
    utilization, turnarounds, counted = await measured_window(env, CYCLES, f"perf_random {mode}")
    await Combine(*tasks)
    await env.drain()
    if same_bank:
        target = "reported beside the all-bank target"
    else:
        target = f"target >= 65 % ({verdict(utilization, RANDOM_UTILIZATION)})"
        if utilization < RANDOM_UTILIZATION:
            env.phy.dimm.error(f"perf_random {mode}: data-bus utilization {100 * utilization:.1f} %, target 65 %")
    return [
        f"perf_random {mode}: data-bus utilization {100 * utilization:.1f} % over {CYCLES} cycles "
        f"(counters {100 * counted:.1f} %), {target}",
        f"perf_random {mode}: {turnarounds} read-write turnarounds, "
        f"{turnarounds / max(CYCLES, 1) * 1000:.1f} per 1000 cycles",
    ]


@cocotb.test()
async def perf_random(dut):
    """Uniformly random 64-byte reads and writes, two reads per write, on four ports."""
    env = Env(dut, "perf_random")
    record(env, "random", await random_run(env, same_bank=False))
    env.finish()


@cocotb.test()
async def perf_random_same_bank(dut):
    """The random mix again with same-bank refresh, reported beside the target."""
    env = Env(dut, "perf_random_same_bank")
    record(env, "random_same_bank", await random_run(env, same_bank=True))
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
    await counters.clear(env)
    before = counters.model_stats(env)
    first_read = len(env.scoreboard.read_latencies)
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
    closed_all = []
    for name, candidates in (("linear", linear), ("tiled", tiled)):
        closed, hits = [], []
        for line, mate in list(fresh_bank_lines(env.map_cfg, candidates, used))[:8]:
            closed.append(await idle_read(env, 0, line) - device_closed)
            hits.append(await idle_read(env, 0, mate) - device_hit)
        closed_all += closed
        for kind, values in (("closed bank", closed), ("open-row hit", hits)):
            worst = max(values)
            lines.append(
                f"perf_latency {name} {kind}: added latency mean {sum(values) / len(values):.1f}, "
                f"max {worst:.1f} cycles over {len(values)} reads, "
                f"target <= {ADDED_LATENCY} ({verdict(worst, ADDED_LATENCY, False)})"
            )
            if worst > ADDED_LATENCY:
                env.phy.dimm.error(f"perf_latency {name} {kind}: idle read adds {worst:.1f} cycles, "
                                   f"target {ADDED_LATENCY}")

    # Check the latency counters of port 0 over every read so far, with the block idle
    await env.drain()
    await env.wait_idle()
    await counters.take_snapshot(env)
    after = counters.model_stats(env)
    values = await counters.read_snapshot(env)
    latencies = env.scoreboard.read_latencies[first_read:]
    check = counters.CounterCheck(env, "perf_latency")
    check.compare("port 0 LAT_SUM", values[(0, "LAT_SUM")], sum(latencies), 0)
    check.compare("port 0 LAT_MAX", values[(0, "LAT_MAX")], max(latencies), 0)
    check.compare("port 0 RD_LINES", values[(0, "RD_LINES")], len(latencies), 0)
    check.commands(values, before, after)
    lines.append(f"perf_latency counters: mean latency {values[(0, 'LAT_SUM')] / max(len(latencies), 1):.1f} "
                 f"cycles, max {values[(0, 'LAT_MAX')]}, monitors {sum(latencies) / max(len(latencies), 1):.1f} "
                 f"and {max(latencies)} ({'agree' if all('agree' in text for text in check.lines) else 'DISAGREE'})")

    # Measure the wake-up from power-down and from self-refresh beyond an idle closed-bank read
    idle_closed = sum(closed_all) / len(closed_all)
    # Entry closes every bank of the rank, so any line is a closed-bank read after wake-up
    spare = linear[-8:]
    for state, registers, code, exit_tck in (
        ("power-down", {"PD_IDLE": 8, "SR_IDLE": 0}, 1, timing.XP),
        ("self-refresh", {"PD_IDLE": 8, "SR_IDLE": 32}, 2, timing.XS),
    ):
        for name, value in registers.items():
            await env.write_reg(name, value)
        added = []
        for line, _ in spare[:4] if code == 1 else spare[4:8]:
            location = mapping.map_line(env.map_cfg, line)
            field = f"{'AB'[location.subch]}_RANK{location.rank}"
            await env.drain()
            for _ in range(100):
                status = await env.read_reg("POWER_STATUS")
                if env.regmap.get_field("POWER_STATUS", field, status) == code:
                    break
                await env.cycles(8)
            else:
                env.scoreboard.error(f"POWER_STATUS.{field} never showed {state}")
            before_read = len(env.scoreboard.read_latencies)
            await env.read(0, line * LINE, LINE, arid=0)
            added.append(env.scoreboard.read_latencies[before_read] - device_closed - idle_closed)
        estimate = 2 + -(-exit_tck // 4)
        worst = max(added)
        lines.append(
            f"perf_latency wake-up from {state}: added mean {sum(added) / len(added):.1f}, max {worst:.1f} cycles "
            f"over {len(added)} reads beyond an idle closed-bank read, specification about {estimate} "
            f"({verdict(worst, estimate + 2, False)})"
        )
        if worst > estimate + 2:
            env.scoreboard.error(f"wake-up from {state} adds {worst:.1f} cycles, the specification gives about "
                                 f"{estimate}")
    await env.write_reg("PD_IDLE", 0)
    await env.write_reg("SR_IDLE", 0)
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
    rng = random.Random(seed(204))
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

"""Performance counters against the testbench's own counts."""

import random
from collections import defaultdict

import cocotb
from cocotb.triggers import Combine
from cocotbext.axi.axi_channels import AxiARBus, AxiARMonitor, AxiAWBus, AxiAWMonitor

from mdc_tb import counters
from mdc_tb.commands import line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import at_random, fit
from mdc_tb.scoreboard import Tap
from mdc_tb.traffic import Outstanding, random_burst, random_bytes, random_lines

LINE = 64
PORT_COUNTERS = counters.PORT_COUNTERS + ("LAT_MAX",)


def span_bounds(times, subch, name, spans):
    """Fewest and most events counted over running spans [(start mark, stop mark)]."""
    low = high = 0
    slack = counters.COPY_SLACK
    for start, stop in spans:
        low += times.count(subch, name, start + 1, stop - slack - 1)
        high += times.count(subch, name, start - slack, stop)
    return low, high


class LineMonitor:
    """Lines touched by the accepted read and write bursts with a memory access, per port."""

    def __init__(self, env):
        self.model = env.model
        self.lines = defaultdict(int)
        self.monitors = []
        for port in range(4):
            for kind, monitor_class, bus_class in (("WR", AxiAWMonitor, AxiAWBus), ("RD", AxiARMonitor, AxiARBus)):
                monitor = monitor_class(bus_class.from_prefix(env.dut, f"s{port}_axi"), env.dut.clk, env.dut.rst_n,
                                        reset_active_level=False)
                monitor.queue = Tap(lambda transfer, port=port, kind=kind: self.on_burst(port, kind, transfer))
                self.monitors.append(monitor)

    def on_burst(self, port, kind, transfer):
        prefix = "aw" if kind == "WR" else "ar"
        address, length, size, burst = (int(getattr(transfer, prefix + field))
                                        for field in ("addr", "len", "size", "burst"))
        if self.model.burst_response(address, length, size, burst) is None:
            self.lines[(port, f"{kind}_LINES")] += len(self.model.lines_of(address, length, size))


async def snapshot_values(env, frozen=False):
    """Take and read a snapshot; FREEZE is rw, so a snapshot while frozen must keep it set."""
    await env.write_reg("PERF_CTRL", env.regmap.pack("PERF_CTRL", SNAPSHOT=1, FREEZE=int(frozen)))
    mark = env.now()
    return mark, await counters.read_snapshot(env)


def check_commands(env, check, values, times, spans):
    for subch in range(2):
        for name in counters.MODEL_KINDS:
            low, high = span_bounds(times, subch, name, spans)
            check.compare_range(f"sub-channel {subch} {name}", values[(subch, name)], low, high)


def check_same(env, label, first, second):
    changed = [key for key in first if first[key] != second[key]]
    for key in changed[:8]:
        env.scoreboard.error(f"{label}: {key} went from {first[key]} to {second[key]}")
    env.log.info("%s: %d of %d counters changed", label, len(changed), len(first))


@cocotb.test()
async def freeze_clear_and_snapshot(dut):
    """FREEZE stops and resumes every counter, CLEAR zeroes them and a snapshot holds still while they run."""
    env = Env(dut, "freeze")
    regmap = env.regmap
    await env.bring_up()
    times = counters.CommandTimes(env)
    rng = random.Random(1401)
    until = env.now() + 4200
    capacity = env.model.capacity
    tasks = [cocotb.start_soon(random_lines(env, port, random.Random(rng.random()), until, capacity, outstanding=8))
             for port in range(4)]
    freeze = regmap.pack("PERF_CTRL", FREEZE=1)

    # Count for a while, freeze, count nothing, resume and count again
    await env.cycles(200)
    first_clear = await counters.clear(env)
    await env.cycles(600)
    await env.write_reg("PERF_CTRL", freeze)
    freeze_mark = env.now()
    env.log.info("counting from cycle %d, frozen at %d", first_clear, freeze_mark)
    await env.cycles(2 * counters.COPY_SLACK)
    _, frozen = await snapshot_values(env, frozen=True)
    await env.cycles(500)
    _, still = await snapshot_values(env, frozen=True)
    check_same(env, "snapshots 500 cycles apart while frozen", frozen, still)

    check = counters.CounterCheck(env, "frozen")
    check_commands(env, check, frozen, times, [(first_clear, freeze_mark)])
    check.compare("CYCLES while frozen", frozen["CYCLES"], freeze_mark - first_clear, 1)

    # Resume, then read the old snapshot again while the counters run
    await env.write_reg("PERF_CTRL", 0)
    resume_mark = env.now()
    await env.cycles(600)
    again = await counters.read_snapshot(env)
    check_same(env, "snapshot reread while the counters run", frozen, again)
    snapshot_mark, resumed = await snapshot_values(env)
    spans = [(first_clear, freeze_mark), (resume_mark, snapshot_mark)]
    check.label = "resumed"
    check_commands(env, check, resumed, times, spans)
    cycles = freeze_mark - first_clear + snapshot_mark - resume_mark
    check.compare("CYCLES after the resume", resumed["CYCLES"], cycles, 2)
    for subch in range(2):
        hits = resumed[(subch, "ROW_HIT")] + resumed[(subch, "ROW_MISS")]
        check.compare(f"sub-channel {subch} ROW_HIT + ROW_MISS against RD + WR", hits,
                      resumed[(subch, "RD")] + resumed[(subch, "WR")], 0)

    # A partial-strobe write without byte 0 triggers nothing
    env.log.info("writing CLEAR and SNAPSHOT with byte 0 off")
    await env.cycles(300)
    await env.write_reg("PERF_CTRL", regmap.pack("PERF_CTRL", CLEAR=1, SNAPSHOT=1), strobe=0xE)
    unchanged = await counters.read_snapshot(env)
    check_same(env, "snapshot after a write without byte 0", resumed, unchanged)
    both_mark, before_clear = await snapshot_values(env)
    if before_clear["CYCLES"] < resumed["CYCLES"] + both_mark - snapshot_mark - 2:
        env.scoreboard.error(f"CYCLES {before_clear['CYCLES']} after the write without byte 0, "
                             f"expected about {resumed['CYCLES'] + both_mark - snapshot_mark}")

    # CLEAR and SNAPSHOT together copy the values from before the clear
    await env.cycles(300)
    await env.write_reg("PERF_CTRL", regmap.pack("PERF_CTRL", CLEAR=1, SNAPSHOT=1))
    clear_mark = env.now()
    both = await counters.read_snapshot(env)
    check.label = "CLEAR with SNAPSHOT"
    check_commands(env, check, both, times, [(first_clear, freeze_mark), (resume_mark, clear_mark)])
    cycles = freeze_mark - first_clear + clear_mark - resume_mark
    check.compare("CYCLES copied before the clear", both["CYCLES"], cycles, 2)
    await env.cycles(400)
    after_mark, after = await snapshot_values(env)
    check.label = "after CLEAR"
    check_commands(env, check, after, times, [(clear_mark, after_mark)])
    check.compare("CYCLES after CLEAR", after["CYCLES"], after_mark - clear_mark, 1)

    # FREEZE changes only with byte 0 strobed
    await env.write_reg("PERF_CTRL", freeze, strobe=0xE)
    control = await env.read_reg("PERF_CTRL")
    if control != 0:
        env.scoreboard.error(f"PERF_CTRL reads {control:#x} after FREEZE was written without byte 0")
    await env.write_reg("PERF_CTRL", freeze)
    await env.write_reg("PERF_CTRL", 0, strobe=0xE)
    control = await env.read_reg("PERF_CTRL")
    if control != freeze:
        env.scoreboard.error(f"PERF_CTRL reads {control:#x} after 0 was written without byte 0 while frozen")

    # Clear while frozen: everything stays at 0
    await env.cycles(2 * counters.COPY_SLACK)
    await env.write_reg("PERF_CTRL", regmap.pack("PERF_CTRL", CLEAR=1, FREEZE=1))
    await env.cycles(300)
    _, zero = await snapshot_values(env, frozen=True)
    nonzero = {key: value for key, value in zero.items() if value}
    if nonzero:
        env.scoreboard.error(f"counters cleared while frozen read {dict(list(nonzero.items())[:8])}")
    await env.write_reg("PERF_CTRL", 0)

    await Combine(*tasks)
    await env.drain()
    for line in check.lines:
        env.log.info("%s", line)
    env.finish()


@cocotb.test()
async def port_lines(dut):
    """RD_LINES and WR_LINES of every port against the lines of the bursts seen at the AXI ports."""
    env = Env(dut, "port_lines")
    await env.bring_up()
    monitor = LineMonitor(env)
    rng = random.Random(1501)
    await counters.clear(env)
    capacity = env.model.capacity

    # Send bursts of every size and alignment, with a few refused ones among them
    async def bursts(port, local):
        window = Outstanding(6)
        for index in range(40):
            await window.admit()
            address, length, size = random_burst(local, 0, capacity, max_bytes=600, sizes=(0, 2, 4, 5, 5, 5))
            if local.random() < 0.5:
                window.add(env.masters[port].init_write(address, random_bytes(local, length), awid=port,
                                                        size=size))
            else:
                window.add(env.masters[port].init_read(address, length, arid=port, size=size))
        await window.finish()

    tasks = [cocotb.start_soon(bursts(port, random.Random(rng.random()))) for port in range(4)]
    beats = [(rng.getrandbits(256), (1 << 32) - 1)]
    await env.raw_write(0, capacity + 4096, 0, 5, 1, beats)
    await env.raw_write(1, 0x1000, 0, 5, 0, beats)
    await env.raw_read(2, capacity + 64, 0, 5, 1)
    await Combine(*tasks)
    await env.drain()
    await env.wait_idle()

    # Compare with the block idle, so no event is near the copy
    _, values = await snapshot_values(env)
    check = counters.CounterCheck(env, "port lines")
    for port in range(4):
        for name in ("RD_LINES", "WR_LINES"):
            check.compare(f"port {port} {name}", values[(port, name)], monitor.lines[(port, name)], 0)
    for line in check.lines:
        env.log.info("%s", line)
    env.finish()


def limiter_cycles(acts, sub_cycles, limit, first, last, phase, delay, history=8):
    """Cycles from first to last in which a bank group holds at least limit ACTs in the current and last
    eight sub-windows, with sub-windows starting at phase and each ACT counted delay cycles off its DFI cycle."""
    blocked = set()
    for cycles in acts.values():
        if len(cycles) < limit:
            continue
        internal = sorted(cycle + delay for cycle in cycles)
        index_low = index_high = 0
        for cycle in range(first, last + 1):
            start = ((cycle - phase) // sub_cycles - history) * sub_cycles + phase
            while index_high < len(internal) and internal[index_high] < cycle:
                index_high += 1
            while index_low < len(internal) and internal[index_low] < start:
                index_low += 1
            if index_high - index_low >= limit:
                blocked.add(cycle)
    return len(blocked)


async def hammer_with_limiter(env, sub_cycles, limit, seed):
    """Hammer rank 0 bg 0 of sub-channel A while port 3 reads rank 1; returns the ACT cycles and the marks."""
    regmap = env.regmap
    await env.bring_up(registers={
        "HAMMER_WINDOW": regmap.pack("HAMMER_WINDOW", SUB_CYCLES=sub_cycles),
        "HAMMER_LIMIT": regmap.pack("HAMMER_LIMIT", ACTS=limit),
    })
    acts = [defaultdict(list), defaultdict(list)]

    def on_command(subch, t, command):
        if command.kind == Cmd.ACT:
            acts[subch][(command.rank, command.bg)].append(t // PHASES)

    env.phy.command_listeners.append(on_command)
    rng = random.Random(seed)

    async def reads(port, local, pick, until):
        window = Outstanding(4)
        while env.now() < until:
            await window.admit()
            window.add(env.masters[port].init_read(pick(local), LINE, arid=port))
        await window.finish()

    def hammer(local):
        return line_address(bank=local.randrange(4), row=local.randrange(256), col=local.randrange(128))

    def elsewhere(local):
        return line_address(subch=local.randrange(2), rank=1, bg=local.randrange(8), bank=local.randrange(4),
                            row=local.randrange(1024), col=local.randrange(128))

    clear_mark = await counters.clear(env)
    until = env.now() + 2000
    env.log.info("hammering bg 0 with SUB_CYCLES %d and ACTS %d until cycle %d", sub_cycles, limit, until)
    tasks = [cocotb.start_soon(reads(port, random.Random(rng.random()), hammer, until)) for port in range(3)]
    tasks.append(cocotb.start_soon(reads(3, random.Random(rng.random()), elsewhere, until)))
    await Combine(*tasks)
    await env.drain()

    # Let every window empty so that no stall is near the copy
    await env.cycles(10 * sub_cycles + 16)
    snapshot_mark, values = await snapshot_values(env)
    env.phy.command_listeners.remove(on_command)
    return acts, values, clear_mark, snapshot_mark


async def check_limiter(dut, name, sub_cycles, limit, seed):
    env = Env(dut, name)
    check = counters.CounterCheck(env, "limiter")
    acts, values, clear_mark, snapshot_mark = await hammer_with_limiter(env, sub_cycles, limit, seed)
    for subch in range(2):
        counted = values[(subch, "LIMIT")]
        options = {
            (phase, delay): limiter_cycles(acts[subch], sub_cycles, limit, clear_mark + 1, snapshot_mark,
                                           phase, delay)
            for phase in range(sub_cycles)
            for delay in range(-6, 3)
        }
        best = min(options, key=lambda key: abs(options[key] - counted))
        env.log.info("SUB_CYCLES %d, sub-channel %d: LIMIT %d, testbench %d to %d, nearest %d at phase %d and "
                     "ACT delay %d, %d ACTs", sub_cycles, subch, counted, min(options.values()),
                     max(options.values()), options[best], best[0], best[1],
                     sum(len(cycles) for cycles in acts[subch].values()))
        label = f"SUB_CYCLES {sub_cycles} sub-channel {subch} LIMIT"
        check.compare_range(f"{label} within the phases and delays", counted, min(options.values()),
                            max(options.values()))
        check.compare(f"{label} at the nearest phase and delay", counted, options[best], 2)
        # Show the count with one sub-window more, which tells a block released a sub-window late
        longer = limiter_cycles(acts[subch], sub_cycles, limit, clear_mark + 1, snapshot_mark, best[0], best[1],
                                history=9)
        env.log.info("SUB_CYCLES %d, sub-channel %d: with the last nine sub-windows the testbench counts %d",
                     sub_cycles, subch, longer)
        if subch == 0 and not counted:
            env.scoreboard.error(f"SUB_CYCLES {sub_cycles}: the hammered sub-channel counted no limiter stall")
    for line in check.lines:
        env.log.info("%s", line)
    env.finish()


@cocotb.test()
async def limiter_stalls(dut):
    """LIMIT counts the cycles in which the activation limiter holds a bank group back."""
    await check_limiter(dut, "limit", 16, 4, 1602)


@cocotb.test()
async def limiter_stalls_one_cycle_windows(dut):
    """The same with one-cycle sub-windows, where only the delay of an ACT's count is left open."""
    await check_limiter(dut, "limit_one_cycle", 1, 2, 1601)


@cocotb.test()
async def replays(dut):
    """REPLAY counts every replay on both sub-channels, against the ALERTs that the RCD model raised."""
    env = Env(dut, "replays")
    rcd = fit(env, 16, limit=15)
    await env.bring_up(registers={"REPLAY_CFG": env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=16, ALERT_LIMIT=15)})
    rng = random.Random(1701)
    clear_mark = await counters.clear(env)

    # Raise parity errors at random under random traffic
    rcd.add_fault(at_random(rng.random(), 0.01, after=4 * (clear_mark + 100), min_gap=400), repeat=True)
    until = env.now() + 2500
    capacity = env.model.capacity
    tasks = [cocotb.start_soon(random_lines(env, port, random.Random(rng.random()), until, capacity, outstanding=8))
             for port in range(4)]
    await Combine(*tasks)
    rcd.clear_faults()
    await env.drain()
    for _ in range(1000):
        if not rcd.replaying:
            break
        await env.cycles(1)
    await env.cycles(4 * counters.COPY_SLACK)
    rcd.check_done()

    # Compare with the replays whose clear word came after the CLEAR
    _, values = await snapshot_values(env)
    events = rcd.epoch()
    started = sum(1 for event in events if event.clear is not None and event.clear // PHASES > clear_mark)
    env.log.info("%d ALERTs, %d replays started, %s", len(events), started, rcd.summary())
    if started < 3:
        env.scoreboard.error(f"only {started} replays started, the test needs at least 3")
    check = counters.CounterCheck(env, "replays")
    for subch in range(2):
        check.compare(f"sub-channel {subch} REPLAY", values[(subch, "REPLAY")], started, 0)
    for line in check.lines:
        env.log.info("%s", line)
    env.finish()

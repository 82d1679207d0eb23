"""Register writes that meet an error event in one cycle."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from mdc_tb.ddr5 import Cmd
from mdc_tb.faults import LINE, fault_mask, line_at, start
from mdc_tb.refmodel import AUTO_RETIRE_DELAY
from mdc_tb.traffic import random_bytes

# Clearing writes placed this many cycles before and after the event
OFFSETS = (-2, -1, 0, 1, 2)
LOG_OFFSETS = (-3, -2, -1, 0, 1, 2)


async def quiet_bench(dut, name, **options):
    """Error bench with refresh off, so that a read's path through the block takes the same cycles every time."""
    registers = {"REFRESH": 0}
    return await start(dut, name, registers=registers, **options)


async def timed_read(bench, line, port=0):
    """Start a read of one line and return its task and the edge that samples its last read-data phase."""
    env = bench.env
    subch, (rank, bg, bank, _, col) = env.device_key(line)
    seen = []

    def on_command(where, t, command):
        if where == subch and command.kind == Cmd.RD and (command.rank, command.bg, command.bank) == (rank, bg, bank) \
                and command.col >> 4 == col:
            seen.append(t)

    env.phy.command_listeners.append(on_command)
    task = cocotb.start_soon(env.read(port, line * LINE, LINE, arid=port))
    while not seen:
        await RisingEdge(env.dut.clk)
    env.phy.command_listeners.remove(on_command)
    return task, bench.observer.data_edge(seen[0])


async def write_at(env, edge, name, value, strobe=0xF):
    """Write a register whose APB access phase is sampled at the given edge; return PSLVERR."""
    if env.now() > edge - 2:
        raise AssertionError(f"edge {edge} for {name} has passed, now {env.now()}")
    while env.now() < edge - 2:
        await RisingEdge(env.dut.clk)
    _, error = await env.apb_access(env.regmap.offset(name), True, value, strobe)
    if env.now() != edge:
        raise AssertionError(f"{name} written at edge {env.now()}, wanted {edge}")
    return error


async def status_edge(env, limit=200):
    """Edge at which the first enabled INT_STATUS bit is set, seen through irq."""
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if env.dut.irq.value == 1:
            return env.now() - 1
    raise AssertionError(f"irq did not rise within {limit} cycles")


def corrected_line(bench, rng, col, device=None, **where):
    line = line_at(bench.env, col=col, **where)
    bench.preload(line, random_bytes(rng, LINE))
    bench.corrupt(line, fault_mask(rng, [rng.randrange(10) if device is None else device], "corrected"))
    return line


async def calibrate(bench, rng, field, lines):
    """Cycles from the last read-data edge of the final line to the setting of one INT_STATUS bit."""
    env = bench.env
    await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", **{field: 1}))
    for line in lines[:-1]:
        await env.read(0, line * LINE, LINE, arid=0)
        await bench.settle()
    task, data_edge = await timed_read(bench, lines[-1])
    event = await status_edge(env)
    await task
    await bench.settle()
    await env.write_reg("INT_ENABLE", 0)
    await bench.observer.check_interrupts()
    env.log.info("%s is set %d cycles after the edge that samples the last read-data phase", field,
                 event - data_edge)
    return event - data_edge


@cocotb.test()
async def interrupt_event_in_cycle_of_clear(dut):
    """A CORR event in the cycle of the write that clears CORR leaves the bit set."""
    bench = await quiet_bench(dut, "int_same_cycle", mark_count=0)
    env = bench.env
    regmap = env.regmap
    rng = random.Random(5101)
    latency = await calibrate(bench, rng, "CORR", [corrected_line(bench, rng, col=0, row=300)])

    # Clear CORR around the cycle of its event
    for index, offset in enumerate(OFFSETS):
        line = corrected_line(bench, rng, col=1 + index, row=300)
        task, data_edge = await timed_read(bench, line)
        await write_at(env, data_edge + latency + offset, "INT_STATUS", regmap.pack("INT_STATUS", CORR=1))
        await task
        await bench.settle()
        kept = offset <= 0
        env.log.info("clear %+d cycles from the event: CORR expected %d", offset, int(kept))
        if not kept:
            bench.model.clear_interrupts(["CORR"])
        seen = await bench.observer.check_interrupts()
        if seen["CORR"] != int(kept):
            env.scoreboard.error(f"clear {offset:+d} cycles from the CORR event leaves CORR {seen['CORR']}, "
                                 f"expected {int(kept)}")
    await bench.check_all()
    env.finish()


async def pop_around_entry(bench, latency, offset, line, full):
    """Pop the log around the cycle of a corrected line's entry; return True when the pop went first.

    The specification gives no latency from a line's data to its log entry, so the cycle of the entry is
    seen only as the last pop that goes first. The model follows the order that the log shows, and
    every outcome that loses or repeats an entry then differs from it.
    """
    env = bench.env
    regmap = env.regmap
    task, data_edge = await timed_read(bench, line)
    await write_at(env, data_edge + latency + offset, "LOG_STATUS", regmap.pack("LOG_STATUS", POP=1))
    await task
    await env.drain()
    await env.wait_idle()
    status = regmap.unpack("LOG_STATUS", await env.read_reg("LOG_STATUS"))
    first = status["OVERFLOW"] == 0 if full else status["COUNT"] == 1
    if first:
        bench.model.pop_log()
        bench.observer.settle()
    else:
        bench.observer.settle()
        bench.model.pop_log()
    env.log.info("%s log, pop %+d cycles from CORR: %s, so the pop went %s", "full" if full else "empty", offset,
                 status, "first" if first else "after the entry")
    await bench.observer.check_log(expect_overflow=None)
    return first


def check_sweep(env, outcomes, what):
    """The pops go first up to one offset and after the entry from the next, so none is lost at the meeting."""
    order = [outcomes[offset] for offset in LOG_OFFSETS]
    if True not in order or False not in order or order != sorted(order, reverse=True):
        env.scoreboard.error(f"{what}: pops went first at offsets {[o for o in LOG_OFFSETS if outcomes[o]]} "
                             f"of {list(LOG_OFFSETS)}, expected every offset up to the entry's cycle and no later one")


@cocotb.test()
async def log_pop_in_cycle_of_new_entry(dut):
    """A pop in the cycle of a new log entry goes first, on an empty log and on a full one."""
    bench = await quiet_bench(dut, "log_same_cycle", mark_count=0)
    env = bench.env
    regmap = env.regmap
    rng = random.Random(5201)
    latency = await calibrate(bench, rng, "CORR", [corrected_line(bench, rng, col=0, row=310)])
    await bench.observer.check_log()
    column = iter(range(1, 128))

    # Pop an empty log around the entry
    empty = {}
    for offset in LOG_OFFSETS:
        line = corrected_line(bench, rng, col=next(column), row=310)
        empty[offset] = await pop_around_entry(bench, latency, offset, line, full=False)
    check_sweep(env, empty, "empty log")

    # Pop a full log around the entry, so that a late pop follows an overflow
    full = {}
    for offset in LOG_OFFSETS:
        while len(bench.model.log) < 16:
            line = corrected_line(bench, rng, col=next(column), row=311)
            await env.read(1, line * LINE, LINE, arid=1)
            await bench.settle()
        line = corrected_line(bench, rng, col=next(column), row=312)
        full[offset] = await pop_around_entry(bench, latency, offset, line, full=True)
        await env.write_reg("LOG_STATUS", regmap.pack("LOG_STATUS", OVERFLOW=1))
        bench.model.overflow = False
    check_sweep(env, full, "full log")

    # Compare the meeting cycle of both logs
    if empty != full:
        env.scoreboard.error(f"pops went first at {empty} on an empty log but at {full} on a full one")
    await bench.check_all()
    env.finish()


@cocotb.test()
async def software_and_count_retirement_in_one_cycle(dut):
    """RETIRE written in the cycle a count reaches MARK_COUNT on the same slot is applied first."""
    bench = await quiet_bench(dut, "retire_same_cycle", mark_count=2, auto_retire=True)
    env = bench.env
    regmap = env.regmap
    rng = random.Random(5301)
    faulty, software = 6, 3

    # An automatic retirement takes effect for lines arriving AUTO_RETIRE_DELAY cycles after the line that
    # raised the count, as a RETIRE write does for lines arriving in its own cycle, so they meet there
    for offset, (subch, rank) in zip((-1, 0, 1, 2), ((0, 0), (0, 1), (1, 0), (1, 1))):
        first, second = (corrected_line(bench, rng, col=k, device=faulty, subch=subch, rank=rank, row=321)
                         for k in range(2))
        await env.read(0, first * LINE, LINE, arid=0)
        await bench.settle()
        task, data_edge = await timed_read(bench, second)
        edge = data_edge + AUTO_RETIRE_DELAY + offset
        error = await write_at(env, edge, "RETIRE", regmap.pack("RETIRE", SUBCH=subch, RANK=rank, DEVICE=software))
        await task
        await env.drain()
        await env.wait_idle()

        # Apply the software retirement first up to the count's cycle
        if offset <= 0:
            applied = bench.model.software_retire(subch, rank, software, edge)
            bench.observer.settle()
        else:
            bench.observer.settle()
            applied = bench.model.software_retire(subch, rank, software, edge)
        env.log.info("RETIRE %+d cycles from the count on sub-channel %d rank %d: PSLVERR %d, model %s", offset,
                     subch, rank, error, "applies it" if applied else "refuses it")
        if bool(error) == applied:
            env.scoreboard.error(f"RETIRE {offset:+d} cycles from the count reaching MARK_COUNT on sub-channel "
                                 f"{subch} rank {rank}: PSLVERR {error}, expected {int(not applied)}")
        await bench.observer.check_devices()
        await bench.observer.check_interrupts()
    await bench.check_all()
    env.finish()

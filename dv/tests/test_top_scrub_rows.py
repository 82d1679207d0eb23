"""Patrol scrub walk bound at INTERVAL 1, and range changes in mid-walk."""

import random

import cocotb

from mdc_tb.faults import start
from mdc_tb.scrub import REGMAP, Walk, small_geometry, walks

ROW_LINES = 4096
ROW_ONE_LINES = 48
BUS_CYCLES = 2
BOUND_SLACK = 64
POLL_SLACK = 4
IN_FLIGHT = 64
RESTART_CYCLES = 250


def row_reads(walk, subch, row, after=0):
    """Walk indices within the row of the scrub reads after tCK after, in read order."""
    first = row * ROW_LINES
    return [walk.order[key] - first for _, key in walk.reads(subch, after) if key[3] == row]


def check_row_prefix(env, subch, row, indices, what):
    """The reads of a row cover its first lines in walk order, each once."""
    length = len(indices)
    if sorted(indices) != list(range(length)):
        shown = sorted(set(indices) ^ set(range(length)))[:4]
        env.scoreboard.error(f"subch {subch} row {row} {what}: {length} reads are not lines 0 to {length - 1} "
                             f"once each, differing at {shown}")


async def poll_walks(env, wanted, limit):
    """Read SCRUB_WALKS until it shows wanted; the cycle it first did, or None."""
    start_cycle = env.now()
    while env.now() - start_cycle < limit:
        if await walks(env) == wanted:
            return env.now()
    return None


@cocotb.test()
async def walk_bound_and_last_row_lowered(dut):
    """An INTERVAL 1 walk ended by lowering SCRUB_ROWS.LAST meets the walk bound and restarts at row 0."""
    # Refresh off, so that the walk bound of the specification applies
    registers = small_geometry(folds=False)
    registers["REFRESH"] = REGMAP.pack("REFRESH", ENABLE=0)
    bench = await start(dut, "scrub_rows", mark_count=0, registers=registers)
    env = bench.env
    regmap = env.regmap
    walk = Walk(bench, random.Random(3701), last_row=1)

    # Walk rows 0 to 2 at INTERVAL 1 until both scrubbers are well into row 1
    await env.write_reg("SCRUB_ROWS", regmap.pack("SCRUB_ROWS", LAST=2))
    await env.write_reg("SCRUB_CTRL", regmap.pack("SCRUB_CTRL", INTERVAL=1, PROMOTE=0))
    start_cycle = env.now()
    limit = BUS_CYCLES * (ROW_LINES + 200) + BOUND_SLACK
    while min(len(row_reads(walk, subch, 1)) for subch in (0, 1)) < ROW_ONE_LINES:
        if env.now() - start_cycle > limit:
            env.scoreboard.error(f"the scrubbers did not read {ROW_ONE_LINES} lines of row 1 within {limit} cycles")
            env.finish()
        await env.cycles(64)
    env.log.info("both scrubbers in row 1 after %d cycles", env.now() - start_cycle)

    # Lower LAST to the row in progress: the walk goes on in row 1 and is not counted
    await env.write_reg("SCRUB_ROWS", regmap.pack("SCRUB_ROWS", LAST=1))
    await env.cycles(60)
    counted = await walks(env)
    if counted != (0, 0):
        env.scoreboard.error(f"SCRUB_WALKS {counted} after lowering LAST to the row in progress, expected (0, 0)")

    # Lower LAST below row 1: the next admitted line ends the walk
    mark = 4 * env.now()
    before = [len(row_reads(walk, subch, 1)) for subch in (0, 1)]
    await env.write_reg("SCRUB_ROWS", regmap.pack("SCRUB_ROWS", LAST=0))
    lowered = env.now()
    counted_at = await poll_walks(env, (1, 1), 200)
    await env.cycles(RESTART_CYCLES)
    await env.write_reg("SCRUB_CTRL", regmap.pack("SCRUB_CTRL", INTERVAL=0, PROMOTE=0))
    await env.cycles(200)
    await bench.settle()
    env.log.info("LAST lowered at cycle %d, SCRUB_WALKS (1, 1) read at cycle %s", lowered, counted_at)
    if counted_at is None:
        env.scoreboard.error(f"SCRUB_WALKS {await walks(env)} 200 cycles after lowering LAST, expected (1, 1)")

    for subch in (0, 1):
        # Row 0 once, then a prefix of row 1 ending at most the lines in flight past the change
        first_walk = [walk.order[key] for t, key in walk.reads(subch) if key[3] == 0 and t <= mark]
        rows = [first_walk, row_reads(walk, subch, 1)]
        check_row_prefix(env, subch, 0, first_walk, "in the first walk")
        if len(first_walk) != ROW_LINES:
            env.scoreboard.error(f"subch {subch}: {len(first_walk)} row 0 lines read before the change, "
                                 f"expected {ROW_LINES}")
        check_row_prefix(env, subch, 1, rows[1], "up to the end of the walk")
        ended = len(rows[1])
        env.log.info("subch %d: row 1 lines read, %d before the change and %d in all", subch, before[subch], ended)
        if not before[subch] < ended <= before[subch] + IN_FLIGHT + 3:
            env.scoreboard.error(f"subch {subch}: the walk ended after {ended} row 1 lines, expected more than "
                                 f"{before[subch]} and at most {IN_FLIGHT + 3} more")

        # The walk bound, counted from the INTERVAL write
        lines = ROW_LINES + ended
        bound = lines * BUS_CYCLES + BOUND_SLACK
        if counted_at is not None and counted_at - start_cycle > bound + POLL_SLACK:
            env.scoreboard.error(f"subch {subch}: a walk of {lines} lines counted {counted_at - start_cycle} "
                                 f"cycles after INTERVAL 1 was written, bound {bound}")

        # The next walk starts at the first line of row 0
        restarted = row_reads(walk, subch, 0, mark)
        env.log.info("subch %d: %d row 0 lines read after the change", subch, len(restarted))
        check_row_prefix(env, subch, 0, restarted, "after the restart")
        if len(restarted) < 50:
            env.scoreboard.error(f"subch {subch}: only {len(restarted)} row 0 lines in {RESTART_CYCLES} cycles after "
                                 "the restart")
        beyond = [key for (s, key), items in bench.observer.history.items() if s == subch and key[3] > 1
                  and any(kind == "RD" for _, kind, _ in items)]
        if beyond:
            env.scoreboard.error(f"subch {subch}: scrub reads beyond row 1, such as {beyond[0]}")
    await bench.check_all(expect_overflow=None)
    walk.check_memory()
    env.finish()

"""Patrol scrub range changes in mid-walk."""

import random

import cocotb

from mdc_tb.faults import start
from mdc_tb.scrub import Walk, small_geometry, walks

ROW_LINES = 4096
WALK_LIMIT = 3 * ROW_LINES + 2000


def row_reads(walk, subch, row, after=0):
    """Walk indices within the row of the scrub reads after tCK after, in read order."""
    first = row * ROW_LINES
    return [walk.order[key] - first for _, key in walk.reads(subch, after) if key[3] == row]


def check_row_prefix(env, subch, row, indices, length, what):
    """The reads of a row cover its first length lines in walk order, each once."""
    if sorted(indices) != list(range(length)):
        shown = sorted(set(indices) ^ set(range(length)))[:4]
        env.scoreboard.error(f"subch {subch} row {row} {what}: {len(indices)} reads, expected lines 0 to "
                             f"{length - 1} once each, differing at {shown}")


async def scrub_ctrl(env, interval):
    await env.write_reg("SCRUB_CTRL", env.regmap.pack("SCRUB_CTRL", INTERVAL=interval, PROMOTE=0))


async def stop_and_drain(env, cycles=150):
    """Stop the scrubber, which clears its credits, and let its admitted lines finish."""
    await scrub_ctrl(env, 0)
    await env.cycles(cycles)


@cocotb.test()
async def last_row_lowered_below_row_in_progress(dut):
    """Lowering SCRUB_ROWS.LAST ends the walk at the next line and restarts it at row 0."""
    bench = await start(dut, "scrub_rows", mark_count=0, registers=small_geometry(folds=False))
    env = bench.env
    regmap = env.regmap
    walk = Walk(bench, random.Random(3701), last_row=1)

    # Walk rows 0 to 2 at the highest rate until both scrubbers are well into row 1
    await env.write_reg("SCRUB_ROWS", regmap.pack("SCRUB_ROWS", LAST=2))
    start_cycle = env.now()
    await scrub_ctrl(env, 1)
    while min(len(row_reads(walk, subch, 1)) for subch in (0, 1)) < 100:
        if env.now() - start_cycle > WALK_LIMIT:
            env.scoreboard.error(f"the scrubbers did not reach row 1 within {WALK_LIMIT} cycles")
            env.finish()
        await env.cycles(256)
    env.log.info("both scrubbers in row 1 after %d cycles", env.now() - start_cycle)

    # Lower LAST to the row in progress: the walk goes on in row 1 and is not counted
    await stop_and_drain(env)
    await env.write_reg("SCRUB_ROWS", regmap.pack("SCRUB_ROWS", LAST=1))
    await scrub_ctrl(env, 2)
    await env.cycles(200)
    await stop_and_drain(env)
    counted = await walks(env)
    if counted != (0, 0):
        env.scoreboard.error(f"SCRUB_WALKS {counted} after lowering LAST to the row in progress, expected (0, 0)")
    position = []
    for subch in (0, 1):
        check_row_prefix(env, subch, 0, row_reads(walk, subch, 0), ROW_LINES, "in the first walk")
        done = row_reads(walk, subch, 1)
        check_row_prefix(env, subch, 1, done, len(done), "before the change")
        position.append(len(done))
    env.log.info("walk stopped at row 1 lines %s", position)

    # Lower LAST below row 1 while stopped, then restart: one more row 1 line ends the walk
    await env.write_reg("SCRUB_ROWS", regmap.pack("SCRUB_ROWS", LAST=0))
    mark = 4 * env.now()
    await env.cycles(4)
    await scrub_ctrl(env, 4)
    await env.cycles(400)
    await stop_and_drain(env)
    await bench.settle()
    counted = await walks(env)
    env.log.info("SCRUB_WALKS %s after lowering LAST below the row in progress", counted)
    if counted != (1, 1):
        env.scoreboard.error(f"SCRUB_WALKS {counted}, expected (1, 1)")
    for subch in (0, 1):
        check_row_prefix(env, subch, 1, row_reads(walk, subch, 1), position[subch] + 1, "up to the end of the walk")
        ending = row_reads(walk, subch, 1, mark)
        if ending != [position[subch]]:
            env.scoreboard.error(f"subch {subch}: row 1 lines {ending} read after the change, expected only line "
                                 f"{position[subch]}, which ends the walk")
        restarted = row_reads(walk, subch, 0, mark)
        env.log.info("subch %d: %d row 0 lines read after the restart", subch, len(restarted))
        check_row_prefix(env, subch, 0, restarted, len(restarted), "after the restart")
        if len(restarted) < 400 // 4 - 8:
            env.scoreboard.error(f"subch {subch}: only {len(restarted)} row 0 lines in 400 cycles at interval 4")
        beyond = [key for (s, key), items in bench.observer.history.items() if s == subch and key[3] > 1
                  and any(kind == "RD" for _, kind, _ in items)]
        if beyond:
            env.scoreboard.error(f"subch {subch}: scrub reads beyond row 1, such as {beyond[0]}")
    await bench.check_all(expect_overflow=None)
    walk.check_memory()
    env.finish()

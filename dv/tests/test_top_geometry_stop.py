"""Rank population changed across a stop."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb import mapping
from mdc_tb.commands import REFRESH_KINDS, CommandLog, cycle_of, line_address
from mdc_tb.ddr5 import NUM_BANK, PHASES, REFRESH_SLACK_CYCLES, SELFREFRESH_SLACK_CYCLES, Cmd
from mdc_tb.env import Env
from mdc_tb.traffic import Outstanding, random_bytes
from test_top_disable import check_self_refresh

LINE = 64
ROW_BITS = 16
T_REFI = 800
INTERVAL = T_REFI // PHASES
POSTPONE_MAX = 4
TIMING = {"T_REFI": T_REFI, "T_RFC": 160, "T_RFM": 160, "T_RFCSB": 40}

# Two-rank traffic uses rows 0 to 15 and one-rank traffic rows 4096 up, so the lines of one geometry
# never land on a DRAM location that the other geometry wrote
TWO_RANK_ROWS = range(16)
ONE_RANK_ROWS = range(4096, 4112)
ALL_FIELDS = {(0, 0): "A_RANK0", (0, 1): "A_RANK1", (1, 0): "B_RANK0", (1, 1): "B_RANK1"}
RANK0_FIELDS = {0: "A_RANK0", 1: "B_RANK0"}

RAA_BLOCK = 16
HAMMER_ROW = 5


def geometry_address(two_ranks, subch=0, rank=0, bg=0, bank=0, row=0, col=0):
    """Byte address of a line under the linear map with no fold, for either geometry."""
    if two_ranks:
        return line_address(subch, rank, bg, bank, row, col)
    return (subch | (bg << 1) | (col << 4) | (bank << 11) | (row << 13)) * LINE


def tck(env):
    return PHASES * env.now()


async def port_traffic(env, port, rng, until, ranks, rows, read_share=0.5):
    """Single-line reads and writes to the given ranks and rows until a cycle number."""
    master = env.masters[port]
    window = Outstanding(16)
    two_ranks = env.map_cfg.two_ranks
    while env.now() < until:
        await window.admit()
        address = geometry_address(two_ranks, rng.randrange(2), rng.choice(ranks), rng.randrange(8),
                                   rng.randrange(4), rng.choice(rows), rng.randrange(32))
        identifier = rng.randrange(4)
        if rng.random() < read_share:
            window.add(master.init_read(address, LINE, arid=identifier))
        else:
            window.add(master.init_write(address, random_bytes(rng, LINE), awid=identifier))
    await window.finish()


async def traffic(env, rng, cycles, ranks, rows):
    env.log.info("traffic to ranks %s for %d cycles from cycle %d", ranks, cycles, env.now())
    until = env.now() + cycles
    tasks = [cocotb.start_soon(port_traffic(env, port, random.Random(rng.random()), until, ranks, rows))
             for port in range(4)]
    await Combine(*tasks)
    await env.drain()
    await env.wait_idle()


async def read_back(env, lines):
    """Read every given line once, spread over the four ports."""
    env.log.info("reading back %d lines", len(lines))

    async def reader(port, share):
        window = Outstanding(16)
        for line in share:
            await window.admit()
            window.add(env.masters[port].init_read(line * LINE, LINE, arid=port))
        await window.finish()

    ordered = sorted(lines)
    await Combine(*[cocotb.start_soon(reader(port, ordered[port::4])) for port in range(4)])
    await env.drain()


def lines_of_rank(env, lines, rank):
    return {line for line in lines if mapping.map_line(env.map_cfg, line).rank == rank}


def log_debts(env):
    """Log the debt of each rank in self-refresh at its SRE, as the device model counts it."""
    dimm = env.phy.dimm
    shown = []
    for subch, sub in enumerate(dimm.subch):
        for index, rank in enumerate(sub.ranks):
            if rank.power != "selfrefresh":
                continue
            running = rank.power_entry // PHASES - dimm.enable_cycle - rank.selfrefresh_tck // PHASES
            debts = {running // INTERVAL - rank.refreshes - rank.bank_refreshes[bank] for bank in range(NUM_BANK)}
            shown.append(f"{'AB'[subch]}{index} {'/'.join(str(debt) for debt in sorted(debts))}")
    env.log.info("refresh debts at SRE: %s", ", ".join(shown))


async def stop(env, fields):
    """Clear ENABLE, wait for STOPPING to fall and return the tCK of the write."""
    began = tck(env)
    await env.stop_scheduling()
    env.log.info("stopped at cycle %d", env.now())
    await check_self_refresh(env, fields)
    log_debts(env)
    return began


async def resume(env):
    await env.resume_scheduling()
    env.log.info("resumed at cycle %d", env.now())
    return tck(env)


async def write_geometry(env, two_ranks):
    """Write TWO_RANKS with a legal ROW_BITS and give the models the new map and capacity."""
    regmap = env.regmap
    value = regmap.pack("GEOMETRY", TWO_RANKS=int(two_ranks), ROW_BITS=ROW_BITS)
    await env.write_reg("GEOMETRY", value)
    written = tck(env)
    read = await env.read_reg("GEOMETRY")
    if read != value:
        env.scoreboard.error(f"GEOMETRY reads {read:#x} after the write of {value:#x}")
    env.map_cfg.two_ranks = bool(two_ranks)
    env.map_cfg.row_bits = ROW_BITS
    env.model.capacity = mapping.capacity_bytes(env.map_cfg)
    env.phy.dimm.set_ranks(2 if two_ranks else 1)
    env.log.info("GEOMETRY.TWO_RANKS written %d at cycle %d, capacity %#x bytes",
                 int(two_ranks), cycle_of(written), env.model.capacity)
    return written


async def check_capacity(env):
    """A read of the first byte past the capacity must return DECERR."""
    address = env.model.capacity
    env.log.info("reading %#x, the first byte past the capacity", address)
    await env.read(0, address, LINE, arid=7)


def check_absent_rank(env, log, since, until):
    """No command of any kind to rank 1 while TWO_RANKS is 0."""
    stray = log.select(rank=1, since=since, until=until)
    for subch, t, command in stray[:6]:
        env.scoreboard.error(f"{command.kind.name} to rank 1 on sub-channel {'AB'[subch]} in cycle {cycle_of(t)} "
                             f"while GEOMETRY.TWO_RANKS is 0")
    env.log.info("%d commands to rank 1 from cycle %d to cycle %d, while TWO_RANKS is 0",
                 len(stray), cycle_of(since), cycle_of(until))


def check_parked(env, log, stop_tck, written):
    """Rank 1 of each sub-channel entered self-refresh between the stop and the GEOMETRY write."""
    for subch in range(2):
        if not log.select((Cmd.SRE,), subch, 1, since=stop_tck, until=written):
            env.scoreboard.error(f"rank 1 on sub-channel {'AB'[subch]} was not parked in self-refresh by the stop")


def check_srx_first(env, log, since):
    """The first command to rank 1 after it is populated again is its SRX."""
    for subch in range(2):
        commands = log.select(subch=subch, rank=1, since=since)
        name = "AB"[subch]
        if not commands:
            env.scoreboard.error(f"no command to rank 1 on sub-channel {name} after TWO_RANKS was set again")
            continue
        _, t, first = commands[0]
        env.log.info("sub-channel %s: first command to rank 1 after TWO_RANKS was set again is %s in cycle %d",
                     name, first.kind.name, cycle_of(t))
        if first.kind != Cmd.SRX:
            env.scoreboard.error(f"first command to rank 1 on sub-channel {name} after TWO_RANKS was set again is "
                                 f"{first.kind.name} in cycle {cycle_of(t)}, expected SRX")
        refreshes = [cycle_of(t) for _, t, _ in log.select(REFRESH_KINDS, subch, 1, since=since)]
        env.log.info("sub-channel %s: %d refreshes to rank 1 after TWO_RANKS was set again, the first in cycle %s",
                     name, len(refreshes), refreshes[0] if refreshes else None)


def check_refresh_bound(env, log, rank, since, until, what):
    """The refresh bound of Refresh for one rank, before each of its refreshes in a window and at its end."""
    enabled = env.phy.dimm.enable_cycle
    for subch in range(2):
        episodes = [(cycle_of(entry), cycle_of(leave) if leave is not None else None)
                    for state, entry, leave in log.power_episodes(subch, rank) if state == "selfrefresh"]
        refreshes = [cycle_of(t) for _, t, _ in log.select(REFRESH_KINDS, subch, rank)]
        checked = 0
        worst = None
        for cycle in [c for c in refreshes if since <= PHASES * c < until] + [cycle_of(until)]:
            stays = [(entry, leave) for entry, leave in episodes if entry < cycle]
            asleep = sum((leave if leave is not None and leave < cycle else cycle) - entry for entry, leave in stays)
            slack = REFRESH_SLACK_CYCLES + len(stays) * SELFREFRESH_SLACK_CYCLES
            due = (cycle - enabled - asleep - slack) // INTERVAL - POSTPONE_MAX
            done = sum(1 for c in refreshes if c < cycle)
            checked += 1
            worst = done - due if worst is None else min(worst, done - due)
            if done < due:
                env.scoreboard.error(f"rank {rank} on sub-channel {'AB'[subch]} {what}: {done} refreshes before "
                                     f"cycle {cycle}, {due} due")
        env.log.info("sub-channel %s rank %d %s: refresh bound checked at %d points, smallest margin %s",
                     "AB"[subch], rank, what, checked, worst)


def start_rank_count(env, rank_index, cycle):
    """Count the refresh intervals of a newly populated rank from cycle, as if it had slept until then."""
    dimm = env.phy.dimm
    for sub in dimm.subch:
        rank = sub.ranks[rank_index]
        rank.selfrefresh_tck = PHASES * (cycle - dimm.enable_cycle)
        rank.asleep_tck = PHASES * (cycle - dimm.refresh_clock)


def hammer_activates(log, subch, rank, bg, bank, row):
    """Most ACTs to one row between two refresh-management commands to its bank, and the total."""
    most = 0
    count = 0
    total = 0
    for _, _, command in log.select((Cmd.ACT, Cmd.RFMAB, Cmd.RFMSB), subch, rank):
        if command.kind == Cmd.RFMAB or (command.kind == Cmd.RFMSB and command.bank == bank):
            count = 0
        elif (command.bg, command.bank, command.row) == (bg, bank, row):
            count += 1
            total += 1
            most = max(most, count)
    return most, total


async def hammer(env, count, first_col):
    """Read one row of rank 1 count times, one read at a time, so each read opens the row again."""
    env.log.info("reading row %d of rank 1 %d times from cycle %d", HAMMER_ROW, count, env.now())
    for index in range(count):
        address = line_address(0, 1, 0, 0, HAMMER_ROW, first_col + index)
        await env.read(0, address, LINE, arid=1)


def bring_up_registers(env, two_ranks, extra=None):
    registers = {**TIMING, "GEOMETRY": env.regmap.pack("GEOMETRY", TWO_RANKS=two_ranks, ROW_BITS=ROW_BITS)}
    registers.update(extra or {})
    return registers


@cocotb.test()
async def rank_removed_and_restored(dut):
    """Two ranks, TWO_RANKS cleared in a stop and set in the next; rank 1 stays parked in between."""
    env = Env(dut, "geometry_removed")
    rng = random.Random(7101)
    await env.bring_up(registers=bring_up_registers(env, 1))
    log = CommandLog(env)

    # Run traffic to both ranks
    await traffic(env, rng, 600, [0, 1], TWO_RANK_ROWS)
    two_rank_lines = set(env.model.lines)
    env.check_device_contents(two_rank_lines)

    # Stop and remove rank 1
    first_stop = await stop(env, ALL_FIELDS)
    cleared = await write_geometry(env, 0)
    check_parked(env, log, first_stop, cleared)

    # Run one-rank traffic, then idle for several intervals
    await resume(env)
    since = tck(env)
    await check_capacity(env)
    await traffic(env, rng, 600, [0], ONE_RANK_ROWS)
    one_rank_lines = set(env.model.lines) - two_rank_lines
    env.check_device_contents(one_rank_lines)
    env.log.info("idle for %d cycles", 6 * INTERVAL)
    await env.cycles(6 * INTERVAL)
    until = tck(env)

    # Stop and restore rank 1
    await stop(env, RANK0_FIELDS)
    restored = await write_geometry(env, 1)
    check_absent_rank(env, log, cleared, restored)
    check_refresh_bound(env, log, 0, since, until, "with one rank")
    await resume(env)

    # Read what rank 1 held before it was removed, then run traffic to both ranks
    await read_back(env, lines_of_rank(env, two_rank_lines, 1))
    await traffic(env, rng, 600, [0, 1], TWO_RANK_ROWS)
    env.log.info("idle for %d cycles", 3 * INTERVAL)
    await env.cycles(3 * INTERVAL)
    check_srx_first(env, log, restored)
    check_refresh_bound(env, log, 1, restored, tck(env), "after its return")
    env.check_device_contents(set(env.model.lines) - one_rank_lines)
    env.finish()


@cocotb.test()
async def hammered_row_across_removal(dut):
    """Activates to one row of rank 1 before and after a removal count against one RAA.BLOCK."""
    env = Env(dut, "geometry_hammer")
    regmap = env.regmap
    await env.bring_up(registers=bring_up_registers(env, 1, {
        "RAA": regmap.pack("RAA", MANAGE=0, BLOCK=RAA_BLOCK),
        "RAA_DECREMENT": regmap.pack("RAA_DECREMENT", VALUE=RAA_BLOCK),
    }))
    log = CommandLog(env)

    # Collect activates below the block threshold
    await hammer(env, 12, 0)
    most, before = hammer_activates(log, 0, 1, 0, 0, HAMMER_ROW)
    env.log.info("%d activates to the row before the stop, at most %d between refresh management", before, most)
    if most < 8:
        env.scoreboard.error(f"only {most} activates to the row collected before the stop, so the case shows "
                             f"nothing")

    # Remove rank 1, idle, and restore it
    first_stop = await stop(env, ALL_FIELDS)
    cleared = await write_geometry(env, 0)
    check_parked(env, log, first_stop, cleared)
    await resume(env)
    env.log.info("idle for %d cycles", 4 * INTERVAL)
    await env.cycles(4 * INTERVAL)
    await stop(env, RANK0_FIELDS)
    restored = await write_geometry(env, 1)
    check_absent_rank(env, log, cleared, restored)
    await resume(env)

    # Activate the same row again, past the threshold
    await hammer(env, 12, 12)
    await env.drain()
    await env.cycles(INTERVAL)
    check_srx_first(env, log, restored)
    most, total = hammer_activates(log, 0, 1, 0, 0, HAMMER_ROW)
    management = log.select((Cmd.RFMAB, Cmd.RFMSB), 0, 1)
    env.log.info("%d activates to the row, at most %d between refresh management (limit %d), %d refresh "
                 "management commands to rank 1", total, most, RAA_BLOCK, len(management))
    if most > RAA_BLOCK:
        env.scoreboard.error(f"row {HAMMER_ROW} of rank 1 bg 0 bank 0 got {most} activates between refresh "
                             f"management commands to its bank, RAA.BLOCK {RAA_BLOCK}")
    env.finish()


@cocotb.test()
async def rank_added_while_stopped(dut):
    """One rank at bring-up and TWO_RANKS set in a stop; the new rank serves traffic at the resume."""
    env = Env(dut, "geometry_added")
    rng = random.Random(7103)
    await env.bring_up(registers=bring_up_registers(env, 0))
    log = CommandLog(env)

    # Run one-rank traffic
    await traffic(env, rng, 600, [0], ONE_RANK_ROWS)
    one_rank_lines = set(env.model.lines)
    env.check_device_contents(one_rank_lines)

    # Add rank 1 while stopped
    await stop(env, RANK0_FIELDS)
    added = await write_geometry(env, 1)
    check_absent_rank(env, log, 0, added)
    await resume(env)
    start_rank_count(env, 1, env.now())

    # Run traffic to both ranks, then idle for a few intervals
    await check_capacity(env)
    await traffic(env, rng, 600, [0, 1], TWO_RANK_ROWS)
    two_rank_lines = set(env.model.lines) - one_rank_lines
    await read_back(env, lines_of_rank(env, two_rank_lines, 1))
    env.log.info("idle for %d cycles", 3 * INTERVAL)
    await env.cycles(3 * INTERVAL)
    for subch in range(2):
        count = len(log.select(REFRESH_KINDS, subch, 1, since=added))
        env.log.info("sub-channel %s: %d refreshes to rank 1 after it was added", "AB"[subch], count)
        if not count:
            env.scoreboard.error(f"rank 1 on sub-channel {'AB'[subch]} got no refresh after it was added")
    env.check_device_contents(two_rank_lines)
    env.finish()

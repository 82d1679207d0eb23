"""Review cases of the pick stage."""

import random
from collections import Counter

import cocotb

from mdc_tb import mapping
from mdc_tb.activations import ActivationCounts
from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.directed import bank_commands, wait_all
from mdc_tb.env import Env
from mdc_tb.rcd import fit, on_command
from mdc_tb.regs import RegisterMap
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.starvation import COLUMN_STEP, StarvationCheck, starved_issue_bound
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
REGMAP = RegisterMap()
CLOSING_KINDS = (Cmd.PRE, Cmd.PRESB, Cmd.PREAB)
ROW_KINDS = (Cmd.ACT, Cmd.PRE)
ALERT_LATENCY = 16

# Row rules of one cycle, so that the ACT, PRE and column commands of one bank can fall in
# consecutive cycles and only the pickers' own masks keep them apart
FAST_ROW_TIMING = {"T_RCD": 2, "T_RAS": 4, "T_RP": 4, "T_RC": 8, "T_RTP": 4}


def pack(name, **fields):
    return REGMAP.pack(name, **fields)


def refresh_off():
    return {"REFRESH": pack("REFRESH", ENABLE=0)}


async def started(dut, name, registers=None):
    env = Env(dut, name)
    await env.bring_up(registers=registers)
    return env


def where_of(env, address):
    location = mapping.map_line(env.map_cfg, address // LINE)
    return location.subch, location.rank, location.bg, location.bank, location.row, location.col


class CommandAccount:
    """Column commands that reached the DRAM, per line, against the requests sent.

    Every full-line read takes exactly one RD of its line and every full-line write one WR. A
    partial write is a read-modify-write and takes one RD and one WR. A copy sent by a replay
    counts once, because only delivered commands are counted.
    """

    def __init__(self, env):
        self.env = env
        self.expected = Counter()
        self.seen = Counter()
        self.open_rows = {}
        self.orphans = []
        env.phy.dimm.delivered_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if command.kind == Cmd.ACT:
            self.open_rows[(subch, command.rank, command.bg, command.bank)] = command.row
        elif command.kind in (Cmd.RD, Cmd.WR):
            bank = (subch, command.rank, command.bg, command.bank)
            row = self.open_rows.get(bank)
            if row is None:
                self.orphans.append(f"cycle {t // PHASES}: {command.kind.name} to closed bank {bank}")
            self.seen[(command.kind, *bank, row, command.col // COLUMN_STEP)] += 1
            if command.ap:
                self.open_rows.pop(bank, None)
        elif command.kind == Cmd.PRE:
            self.open_rows.pop((subch, command.rank, command.bg, command.bank), None)
        elif command.kind == Cmd.PRESB:
            for key in [key for key in self.open_rows if key[:2] == (subch, command.rank) and key[3] == command.bank]:
                del self.open_rows[key]
        elif command.kind == Cmd.PREAB:
            for key in [key for key in self.open_rows if key[:2] == (subch, command.rank)]:
                del self.open_rows[key]

    def read(self, port, address, arid=0):
        self.expected[(Cmd.RD, *where_of(self.env, address))] += 1
        return self.env.masters[port].init_read(address, LINE, arid=arid)

    def write(self, port, address, data, awid=0):
        if len(data) != LINE or address % LINE:
            self.expected[(Cmd.RD, *where_of(self.env, address))] += 1
        self.expected[(Cmd.WR, *where_of(self.env, address))] += 1
        return self.env.masters[port].init_write(address, data, awid=awid)

    def report(self, scoreboard):
        """Hand every line with a lost or doubled column command to the scoreboard."""
        wrong = []
        for key in sorted(set(self.expected) | set(self.seen)):
            if self.expected[key] != self.seen[key]:
                wrong.append((key, self.expected[key], self.seen[key]))
        self.env.log.info("command account: %d lines, %d column commands expected, %d seen, %d lines differ",
                          len(self.expected), sum(self.expected.values()), sum(self.seen.values()), len(wrong))
        for (kind, *location), expected, seen in wrong[:20]:
            scoreboard.error(f"{kind.name} to line {tuple(location)}: {seen} column commands, expected {expected}")
        for text in self.orphans[:20]:
            scoreboard.error(text)


class ReplayResume:
    """The cycles after each replay, against Clear word and replay.

    The held command is shown in A + 2 + S, nothing new in A + 3 + S, and no ACT or PRE for a
    queued request before A + 5 + S.
    """

    def __init__(self, env, rcd):
        self.env = env
        self.rcd = rcd
        self.judged = 0

    def report(self, scoreboard):
        history = self.rcd.history
        events = [event for event in self.rcd.events if not event.fails and not event.interrupted]
        for event in events:
            if event.during_replay:
                continue
            held = event.alert_cycle + 2 + event.cycle_shift
            self.judged += 1
            for t, subch, command, fate in history:
                cycle = t // PHASES
                if fate != "passed" or not held < cycle <= held + 2:
                    continue
                if cycle == held + 1:
                    scoreboard.error(f"ALERT at cycle {event.alert_cycle}, S {event.cycle_shift}: new {command.kind.name} "
                                     f"on sub-channel {'AB'[subch]} in cycle A + 3 + S ({cycle})")
                elif command.kind in ROW_KINDS:
                    scoreboard.error(f"ALERT at cycle {event.alert_cycle}, S {event.cycle_shift}: {command.kind.name} "
                                     f"on sub-channel {'AB'[subch]} in cycle A + 4 + S ({cycle}), before A + 5 + S")
        self.env.log.info("replay resume: %d replays judged", self.judged)


def served_cycle(check, address, kind):
    found = [entry for entry in check.entries if entry.address == address and entry.kind == kind]
    if not found or found[-1].served is None:
        return None
    return found[-1].served // PHASES


async def wait_served(env, check, address, kind, limit=COMPLETION_LIMIT):
    start = env.now()
    while env.now() < start + limit:
        cycle = served_cycle(check, address, kind)
        if cycle is not None:
            return cycle
        await env.cycles(8)
    return None


async def finish(env, account, check=None, resume=None):
    await env.drain()
    await env.wait_idle()
    account.report(env.scoreboard)
    if check is not None:
        check.report(env.scoreboard)
    if resume is not None:
        resume.report(env.scoreboard)
    env.check_device_contents()
    env.finish()


def starved_from(check, entry):
    """First cycle in which the entry is surely starved, or None while the ports do not show it."""
    if check.writes_from_b and entry.kind == Cmd.WR:
        return None if entry.answered is None else entry.answered + check.age_cap + 5
    admitted = entry.accepted if entry.latest is None else entry.latest
    return admitted + check.age_cap + check.slack + 1


def longest_wait(check, log, end):
    """Longest time from a cycle with a surely starved request of a sub-channel to its next column command.

    The oldest request has passed the cap whenever any request has, so a column command must follow
    within W of every such cycle.
    """
    worst = (0, None)
    columns = {subch: sorted({t // PHASES for _, t, _ in log.select((Cmd.RD, Cmd.WR), subch)}) for subch in range(2)}
    for entry in check.entries:
        start = starved_from(check, entry)
        stop = end if entry.served is None else entry.served // PHASES
        if start is None or start >= stop:
            continue
        previous = start
        for cycle in columns[entry.subch]:
            if cycle < start:
                continue
            if cycle - previous > worst[0]:
                worst = (cycle - previous, (entry.subch, previous, cycle))
            previous = cycle
            if cycle >= stop:
                break
        if previous < stop and stop - previous > worst[0]:
            worst = (stop - previous, (entry.subch, previous, stop))
    return worst


async def request_stream(account, rng, ports, places, stop, outstanding=4, share=1.0, partial=0.0):
    """Single-line requests to the given (location, rows) places until stop is set.

    share is the part of reads, and partial the part of the writes that write 8 bytes of a line.
    """

    async def one(port, local):
        window = Outstanding(outstanding)
        while not stop["now"]:
            await window.admit()
            where, rows = local.choice(places)
            address = line_address(row=local.choice(rows), col=local.randrange(128), **where)
            if local.random() < share:
                window.add(account.read(port, address, arid=local.randrange(4)))
            elif local.random() < partial:
                window.add(account.write(port, address + 8 * local.randrange(8), random_bytes(local, 8),
                                         awid=local.randrange(4)))
            else:
                window.add(account.write(port, address, random_bytes(local, LINE), awid=local.randrange(4)))
        await window.finish()

    return [cocotb.start_soon(one(port, random.Random(rng.random()))) for port in ports]


async def stop_streams(stop, tasks):
    stop["now"] = True
    for task in tasks:
        await task


async def schedule(env, account, items):
    """Send (offset, port, kind, address) requests, each in the cycle of its offset."""
    events = []
    elapsed = 0
    for offset, port, kind, address in sorted(items, key=lambda item: item[0]):
        if offset > elapsed:
            await env.cycles(offset - elapsed)
            elapsed = offset
        if kind == Cmd.RD:
            events.append(account.read(port, address, arid=port))
        else:
            events.append(account.write(port, address, random_bytes(random.Random(address + offset), LINE),
                                        awid=port))
    return events


@cocotb.test()
async def pk1_activate_and_precharge_in_blind_cycles(dut):
    """Two misses, a hit and a miss of another bank of the group meet at every offset, with row rules of one cycle."""
    env = await started(dut, "pk1", {**FAST_ROW_TIMING, "SCHED": pack("SCHED", AUTO_PRECHARGE=0), **refresh_off()})
    account = CommandAccount(env)
    check = None
    bank = {"subch": 0, "rank": 0, "bg": 3, "bank": 1}
    neighbour = {"subch": 0, "rank": 0, "bg": 3, "bank": 2}
    row = 100

    # Run the pattern with ordinary requests, then with every request starved at once
    for age_cap in (512, 4):
        await env.write_reg("SCHED", pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap))
        if age_cap < 512:
            check = StarvationCheck(env, age_cap, writes_from_b=True)
        env.log.info("AGE_CAP %d: rows X, Y and Y + 1 of one bank, Y at 0 to 7 cycles after X, a hit of X and a "
                     "neighbour", age_cap)
        for miss in range(8):
            for hit in range(8):
                first, second = row, row + 1
                row += 3
                items = [(0, 0, Cmd.RD, line_address(row=first, col=miss, **bank)),
                         (miss, 1, Cmd.WR if hit % 3 == 2 else Cmd.RD, line_address(row=second, col=hit, **bank)),
                         (miss + 1 + hit % 2, 1, Cmd.RD, line_address(row=second + 1, col=hit, **bank)),
                         (hit, 2, Cmd.RD, line_address(row=first, col=64 + hit, **bank)),
                         ((miss + hit) % 8, 3, Cmd.RD, line_address(row=row, col=miss, **neighbour))]
                await wait_all(await schedule(env, account, items))
                await env.cycles(4)
    await finish(env, account, check)


async def forced_refresh_mid_pipe(dut, name, same_bank):
    """Misses and hits on four ports while every refresh of rank 0 is forced as soon as it is owed."""
    interval = 151
    env = await started(dut, name, {
        **FAST_ROW_TIMING,
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=64),
        "T_REFI": 4 * interval,
        "T_RFC": 160,
        "T_RFCSB": 80,
        "REFRESH": pack("REFRESH", ENABLE=1, SAME_BANK=int(same_bank), POSTPONE_MAX=1, PULLIN_MAX=0),
    })
    account = CommandAccount(env)
    log = CommandLog(env)
    check = StarvationCheck(env, 64, maintenance=True, writes_from_b=True)
    rng = random.Random(9201 + same_bank)
    stop = {"now": False}
    misses = [({"subch": s, "rank": 0, "bg": bg, "bank": b}, range(64)) for s in range(2) for bg in range(8)
              for b in range(4)]
    hits = [({"subch": s, "rank": 0, "bg": bg, "bank": 0}, (7,)) for s in range(2) for bg in (1, 5)]
    tasks = await request_stream(account, rng, (0, 1), misses, stop, outstanding=8, share=0.7)
    tasks += await request_stream(account, rng, (2, 3), hits, stop, outstanding=6)
    await env.cycles(14 * interval)
    await stop_streams(stop, tasks)

    # Every forced close meets row and column commands that were picked before the drain
    refresh_kind, closing_kind = (Cmd.REFSB, Cmd.PRESB) if same_bank else (Cmd.REFAB, Cmd.PREAB)
    near = []
    for subch in range(2):
        closings = [t // PHASES for _, t, _ in log.select((closing_kind,), subch, 0)]
        others = [t // PHASES for _, t, _ in log.select((Cmd.ACT, Cmd.RD, Cmd.WR), subch, 0)]
        near += [cycle - max((c for c in others if c < cycle), default=-100) for cycle in closings]
        env.log.info("sub-channel %d: %d %s, %d %s", subch, len(log.select((refresh_kind,), subch, 0)),
                     refresh_kind.name, len(closings), closing_kind.name)
    env.log.info("cycles from the last ACT, RD or WR of rank 0 to each %s: %s", closing_kind.name, sorted(near)[:16])
    if not any(gap <= 6 for gap in near):
        env.scoreboard.error(f"no {closing_kind.name} within 6 cycles of a command of its rank, so no drain met "
                             "the pipe")
    await finish(env, account, check)


@cocotb.test()
async def pk2_forced_refresh_mid_pipe_all_bank(dut):
    """A forced REFAB rises while row and column picks of its rank are in the pipe."""
    await forced_refresh_mid_pipe(dut, "pk2_all_bank", same_bank=False)


@cocotb.test()
async def pk2_forced_refresh_mid_pipe_same_bank(dut):
    """A forced REFSB rises while row and column picks of its bank index are in the pipe."""
    await forced_refresh_mid_pipe(dut, "pk2_same_bank", same_bank=True)


@cocotb.test()
async def pk2_owed_same_bank_refresh_meets_new_lines(dut):
    """Same-bank refreshes pulled in on idle bank indexes while lines to those indexes arrive at random."""
    interval = 151
    env = await started(dut, "pk2_owed", {
        **FAST_ROW_TIMING,
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0),
        "T_REFI": 4 * interval,
        "T_RFCSB": 80,
        "REFRESH": pack("REFRESH", ENABLE=1, SAME_BANK=1, POSTPONE_MAX=4, PULLIN_MAX=4),
    })
    account = CommandAccount(env)
    log = CommandLog(env)
    rng = random.Random(9251)
    events = []

    # Send short bursts of lines with idle gaps, so that indexes fall idle and pull refreshes in
    until = env.now() + 20 * interval
    while env.now() < until:
        for _ in range(rng.randrange(1, 6)):
            address = line_address(subch=rng.randrange(2), rank=rng.randrange(2), bg=rng.randrange(8),
                                   bank=rng.randrange(4), row=rng.randrange(64), col=rng.randrange(128))
            port = rng.randrange(4)
            if rng.random() < 0.7:
                events.append(account.read(port, address, arid=port))
            else:
                events.append(account.write(port, address, random_bytes(rng, LINE), awid=port))
        await env.cycles(rng.randrange(1, 24))
    await wait_all(events)
    refreshes = len(log.select((Cmd.REFSB,)))
    closings = len(log.select((Cmd.PRESB,)))
    env.log.info("%d REFSB and %d PRESB under %d requests", refreshes, closings, len(events))
    if not closings:
        env.scoreboard.error("no PRESB was issued, so no owed refresh met a new line")
    await finish(env, account)


@cocotb.test()
async def pk3_alert_freeze_in_each_stage(dut):
    """ALERTs on sub-channel B fall at every offset from a miss, a hit and a starved write of sub-channel A."""
    age_cap = 24
    env = Env(dut, "pk3")
    rcd = fit(env, ALERT_LATENCY)
    rcd.configure(latency=ALERT_LATENCY, limit=4)
    await env.bring_up(registers={
        "REPLAY_CFG": pack("REPLAY_CFG", ALERT_LATENCY=ALERT_LATENCY, ALERT_LIMIT=4),
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap),
        **refresh_off(),
    })

    # Leave the frozen cycles of every replay out of the starved count
    def frozen(first, last):
        held = 0
        for event in rcd.events:
            start, end = event.alert_cycle + 2, event.alert_cycle + 1 + event.cycle_shift
            held += max(0, min(end, last) - max(start, first) + 1)
        return held

    account = CommandAccount(env)
    check = StarvationCheck(env, age_cap, frozen=frozen, writes_from_b=True)
    resume = ReplayResume(env, rcd)
    rng = random.Random(9301)
    open_bank = {"subch": 0, "rank": 1, "bg": 6, "bank": 3}
    hit_bank = {"subch": 0, "rank": 1, "bg": 2, "bank": 0}
    await wait_all([account.read(3, line_address(row=1, col=0, **open_bank), arid=3),
                    account.read(3, line_address(row=1, col=0, **hit_bank), arid=3)])
    trial = 0

    # Put the parity error on an ACT or a RD of sub-channel B, and the sub-channel A requests around it
    for kind in (Cmd.ACT, Cmd.RD):
        for delay in range(-6, 10):
            bad_bank = {"subch": 1, "rank": trial % 2, "bg": trial % 8, "bank": (trial // 8) % 4}
            seen = len(rcd.events)
            rcd.add_fault(on_command(kind=kind, subch=1, after=PHASES * env.now()))
            items = [(max(-delay, 0), 0, Cmd.RD, line_address(row=10 + trial, col=trial % 128, **bad_bank)),
                     (max(delay, 0), 1, Cmd.RD, line_address(row=2 + trial, col=trial % 128, **open_bank)),
                     (max(delay, 0) + 1, 2, Cmd.RD, line_address(row=1, col=1 + trial % 120, **hit_bank)),
                     (max(delay, 0) + trial % 3, 3, Cmd.WR,
                      line_address(row=200 + trial, col=trial % 128, subch=0, rank=0, bg=trial % 8, bank=1))]
            await wait_all(await schedule(env, account, items))
            for _ in range(2000):
                if not rcd.replaying:
                    break
                await env.cycles(1)
            if len(rcd.events) == seen:
                env.scoreboard.error(f"{kind.name} trial {delay}: no ALERT")
                rcd.clear_faults()
            await env.cycles(40)
            trial += 1

    # Keep one starved write waiting across a few more ALERTs
    stop = {"now": False}
    places = [({"subch": s, "rank": 0, "bg": bg, "bank": 2}, range(8)) for s in range(2) for bg in range(8)]
    tasks = await request_stream(account, rng, (0, 1), places, stop, outstanding=6, share=0.7)
    for number in range(6):
        rcd.add_fault(on_command(kind=(Cmd.ACT, Cmd.PRE, Cmd.RD, Cmd.WR), subch=number % 2,
                                 after=PHASES * (env.now() + age_cap + 8 + number)))
        await wait_all([account.write(3, line_address(row=300 + number, col=5, subch=0, rank=1, bg=6, bank=3),
                                      random_bytes(rng, LINE), awid=1)])
        await env.cycles(200)
    await stop_streams(stop, tasks)
    await env.drain()
    for _ in range(2000):
        if not rcd.replaying:
            break
        await env.cycles(1)
    rcd.check_done()
    env.log.info("RCD: %s", rcd.summary())
    await finish(env, account, check, resume)


async def heads_within_bound(env, account, check, bound, heads, gap=120):
    """Send each (port, address) write as a miss that must pass the age cap, and check its column command."""
    worst = 0
    for port, address in heads:
        await wait_all([account.write(port, address, random_bytes(random.Random(address), LINE), awid=1)])
        passed = env.now() + check.age_cap + 1
        served = await wait_served(env, check, address, Cmd.WR)
        if served is None:
            env.scoreboard.error(f"write miss {address:#x} reached no column command")
            continue
        took = served - passed
        worst = max(worst, took)
        env.log.info("miss %#x: column command %d cycles after it passed the age cap, W %d", address, took, bound)
        if took > bound:
            env.scoreboard.error(f"write miss {address:#x} issued {took} cycles after it passed the age cap, W is "
                                 f"{bound}")
        await env.cycles(gap)
    return worst


def judge_progress(env, check, log, bound):
    wait, where = longest_wait(check, log, env.now())
    env.log.info("longest wait from a starved request to the next column command of its sub-channel: %d of W %d "
                 "cycles (%s)", wait, bound, where)
    if wait > bound:
        env.scoreboard.error(f"sub-channel {where[0]}: no column command from cycle {where[1]} to {where[2]} while a "
                             f"request waited past the age cap, W is {bound}")


@cocotb.test()
async def pk4_oldest_pick_meets_issuing_command(dut):
    """The oldest starved miss keeps meeting ACTs of its rank and columns of its bank group as it is picked."""
    age_cap = 32
    cycles_max = 64
    env = await started(dut, "pk4", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=age_cap),
        "BATCH_LIMIT": pack("BATCH_LIMIT", CYCLES_MAX=cycles_max),
        "T_RRD_L": 12,
        **refresh_off(),
    })
    account = CommandAccount(env)
    log = CommandLog(env)
    check = StarvationCheck(env, age_cap, writes_from_b=True, oldest_rule=True)
    bound = starved_issue_bound(env.phy.dimm.timing, cycles_max)
    rng = random.Random(9401)
    head = {"subch": 1, "rank": 0, "bg": 4, "bank": 0}
    stop = {"now": False}

    # Keep the head's bank open with young hits, and activate the rest of its rank all the time
    tasks = await request_stream(account, rng, (0,), [(head, (70,))], stop, outstanding=6)
    group = [({"subch": 1, "rank": 0, "bg": 4, "bank": b}, range(1 << 12)) for b in (1, 2, 3)]
    rank = [({"subch": 1, "rank": 0, "bg": bg, "bank": b}, range(1 << 12)) for bg in range(8) if bg != 4
            for b in range(4)]
    tasks += await request_stream(account, rng, (1,), group, stop, outstanding=6)
    tasks += await request_stream(account, rng, (2,), rank, stop, outstanding=12)
    await env.cycles(100)
    env.log.info("W is %d cycles", bound)

    heads = [(3, line_address(row=71 + number, col=100 + number, **head)) for number in range(8)]
    worst = await heads_within_bound(env, account, check, bound, heads, gap=60)
    await stop_streams(stop, tasks)
    judge_progress(env, check, log, bound)
    env.log.info("longest head wait past the cap %d of W %d cycles", worst, bound)
    await finish(env, account, check)


async def block_between_compare_and_issue(env, account, bank, rows):
    """Rows of one bank and its bank group, the last request at 0 to 15 cycles behind the first two."""
    for delay in range(16):
        neighbour = {**bank, "bank": (bank["bank"] + 1 + delay % 3) % 4}
        items = [(0, 0, Cmd.RD, line_address(row=rows, col=delay, **bank)),
                 (0, 1, Cmd.RD, line_address(row=rows + 1, col=delay, **bank)),
                 (delay // 2, 3, Cmd.RD, line_address(row=rows + 3, col=delay, **neighbour)),
                 (delay, 2, Cmd.RD, line_address(row=rows + 2, col=delay, **bank))]
        rows += 4
        await wait_all(await schedule(env, account, items))
        await env.cycles(60)
    return rows


@cocotb.test()
async def pk5_management_block_between_compare_and_issue(dut):
    """A refresh-management block and a limiter block rise while an ACT of the bank or group is in the pipe."""
    block = 2
    env = await started(dut, "pk5", {
        **FAST_ROW_TIMING,
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0),
        **refresh_off(),
        "RAA": pack("RAA", MANAGE=1, BLOCK=block),
        "RAA_DECREMENT": pack("RAA_DECREMENT", VALUE=block),
        "HAMMER_WINDOW": pack("HAMMER_WINDOW", SUB_CYCLES=6),
        "HAMMER_LIMIT": pack("HAMMER_LIMIT", ACTS=3),
    })
    account = CommandAccount(env)
    counts = ActivationCounts(env, block, block)
    rows = 300
    for subch, bg, bank in ((1, 5, 2), (0, 0, 0), (1, 7, 3)):
        env.log.info("bank %d of bank group %d, sub-channel %d", bank, bg, subch)
        rows = await block_between_compare_and_issue(env, account, {"subch": subch, "rank": 0, "bg": bg, "bank": bank},
                                                     rows)
    await env.drain()
    counts.report(env.scoreboard)
    if not counts.managed:
        env.scoreboard.error("no refresh-management command was issued")
    await finish(env, account)


@cocotb.test()
async def pk6_admitted_line_beside_cancelled_winner(dut):
    """A line admitted while a starved write waits for its closed bank must not activate that bank early."""
    age_cap = 16
    env = await started(dut, "pk6", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap),
        "T_RP": 320,
        **refresh_off(),
    })
    account = CommandAccount(env)
    log = CommandLog(env)
    check = StarvationCheck(env, age_cap, writes_from_b=True)
    rng = random.Random(9601)
    bank = {"subch": 0, "rank": 1, "bg": 2, "bank": 3}
    stop = {"now": False}

    # Keep the row pick of rank 1 busy with misses to other banks, so that winners meet the early ACT
    others = [({"subch": 0, "rank": 1, "bg": bg, "bank": b}, range(1 << 12)) for bg in range(8) for b in range(3)]
    tasks = await request_stream(account, rng, (0,), others, stop, outstanding=3)
    judged = 0
    for delay in range(0, 40, 2):
        # Open row X, then queue the starved write to row Y and the line to row Z behind it
        await wait_all([account.read(1, line_address(row=10 + delay, col=0, **bank), arid=1)])
        await wait_all([account.write(2, line_address(row=20 + delay, col=1, **bank), random_bytes(rng, LINE),
                                      awid=2)])
        await env.cycles(age_cap + 5 + delay)
        since = PHASES * env.now()
        await wait_all([account.read(3, line_address(row=30 + delay, col=2, **bank), arid=3)])
        commands = bank_commands(log, since=since, **bank)
        order = [command.row for _, command in commands if command.kind == Cmd.ACT]
        judged += bool(order) and order[0] == 20 + delay
        env.log.info("line %d cycles after the write was starved: ACT rows %s", delay, order)
        await env.cycles(40)
    await stop_streams(stop, tasks)
    env.log.info("%d of 20 trials activated the starved write's row first", judged)
    if not judged:
        env.scoreboard.error("no trial had the line arrive while the starved write waited for its ACT")
    await finish(env, account, check)


async def column_pick_cancelled(dut, name, same_bank):
    """Read hits of one open row meet misses of its bank and forced refreshes of its rank."""
    age_cap = 48
    interval = 173
    env = await started(dut, name, {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap),
        "T_REFI": 4 * interval,
        "T_RFC": 160,
        "T_RFCSB": 80,
        "REFRESH": pack("REFRESH", ENABLE=1, SAME_BANK=int(same_bank), POSTPONE_MAX=1, PULLIN_MAX=0),
    })
    account = CommandAccount(env)
    log = CommandLog(env)
    check = StarvationCheck(env, age_cap, maintenance=True, writes_from_b=True)
    rng = random.Random(9701 + same_bank)
    banks = [{"subch": s, "rank": 0, "bg": 1 + 3 * s, "bank": 2} for s in range(2)]
    stop = {"now": False}
    tasks = []
    for index, where in enumerate(banks):
        tasks += await request_stream(account, random.Random(rng.random()), (index,), [(where, (5,))], stop,
                                   outstanding=6, share=0.6, partial=0.7)
    await env.cycles(100)

    # Send misses to the hit banks, some of which pass the age cap before the hits run out
    events = []
    for number in range(80):
        where = banks[number % 2]
        address = line_address(row=40 + number, col=number % 128, **where)
        if number % 3:
            events.append(account.read(2, address, arid=number % 4))
        else:
            events.append(account.write(3, address, random_bytes(rng, LINE), awid=number % 4))
        await env.cycles(rng.randrange(20, 70))
    await wait_all(events)
    await stop_streams(stop, tasks)

    # Count the closings of the hit row that the row was opened again after, for hits still queued
    interrupted = 0
    for where in banks:
        commands = bank_commands(log, **where)
        row = None
        for index, (_, command) in enumerate(commands):
            if command.kind == Cmd.ACT:
                row = command.row
            if command.kind not in CLOSING_KINDS or row != 5:
                continue
            row = None
            reopened = next((later for _, later in commands[index + 1:] if later.kind == Cmd.ACT), None)
            interrupted += reopened is not None and reopened.row == 5
    env.log.info("%d closings of a hit row that was opened again for its queued hits", interrupted)
    if interrupted <= 8:
        env.scoreboard.error(f"only {interrupted} closings met queued hits, fewer than the eight merge lines")
    await finish(env, account, check)


@cocotb.test()
async def pk7_column_pick_cancelled_by_precharge_all_bank(dut):
    """Column picks of an open row meet its PRE for a miss and PREAB for a forced REFAB."""
    await column_pick_cancelled(dut, "pk7_all_bank", same_bank=False)


@cocotb.test()
async def pk7_column_pick_cancelled_by_precharge_same_bank(dut):
    """Column picks of an open row meet its PRE for a miss and PRESB for a forced REFSB."""
    await column_pick_cancelled(dut, "pk7_same_bank", same_bank=True)


@cocotb.test()
async def pk8_head_yields_as_merge_read(dut):
    """The oldest request is a partial write that finds every merge line held while its ACT is picked."""
    age_cap = 16
    env = await started(dut, "pk8", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap),
        "T_RCD": 120,
        **refresh_off(),
    })
    account = CommandAccount(env)
    log = CommandLog(env)
    check = StarvationCheck(env, age_cap, writes_from_b=True)
    rng = random.Random(9801)
    bank = {"subch": 0, "rank": 0, "bg": 3, "bank": 2}
    crowded = 0

    # A merge line is given back when its write is acknowledged, K cycles after the WR with L at 16 tCK
    acknowledge = max((16 + 3) // PHASES + 3, env.phy.dimm.timing.CWL // PHASES)
    for trial in range(8):
        others = [{"subch": 0, "rank": 1, "bg": bg, "bank": 1} for bg in range(8)]
        await wait_all([account.read(0, line_address(row=50 + trial, col=0, **other), arid=0) for other in others])
        await env.drain()

        # Let the younger partial writes take the merge lines, then send the head and a full write to another row
        row = 100 + trial
        since = PHASES * env.now()
        events = []
        for index, other in enumerate(others):
            address = line_address(row=50 + trial, col=8 + index, **other)
            events.append(account.write(2 + index % 2, address + 16, random_bytes(rng, 8), awid=2))
        await env.cycles(trial % 4)
        head = account.write(1, line_address(row=row, col=5, **bank) + 8, random_bytes(rng, 16), awid=1)
        await env.cycles(2 + trial // 4)
        events.append(account.write(0, line_address(row=200 + trial, col=6, **bank), random_bytes(rng, LINE),
                                    awid=3))
        await head.wait()
        starved = env.now() + age_cap + 5
        await wait_all(events)
        await env.drain()
        await env.wait_idle()

        # Count the younger merge reads issued before the head was starved whose writes came after it
        younger = {}
        for _, t, command in log.select((Cmd.RD, Cmd.WR), 0, 1, since=since):
            if command.col // COLUMN_STEP >= 8:
                younger.setdefault(command.col // COLUMN_STEP, {})[command.kind] = t // PHASES
        held = sum(1 for times in younger.values()
                   if times.get(Cmd.RD, starved) < starved <= times.get(Cmd.WR, -acknowledge) + acknowledge)
        crowded += held == len(others)
        env.log.info("trial %d: %d of %d merge lines held when the head was starved in cycle %d", trial, held,
                     len(others), starved)

        # Read every partial line back, so a lost merge shows in the data
        lines = [line_address(row=row, col=5, **bank)] + [line_address(row=50 + trial, col=8 + index, **other)
                                                          for index, other in enumerate(others)]
        await wait_all([account.read(index % 4, address, arid=3) for index, address in enumerate(lines)])
    if not crowded:
        env.scoreboard.error("the younger writes never took every merge line ahead of the head")
    await finish(env, account, check)


@cocotb.test()
async def pk9_misses_keep_row_slot_busy(dut):
    """Misses to every bank of one rank keep the row command slot busy, and every request still completes."""
    age_cap = 128
    cycles_max = 256
    env = await started(dut, "pk9", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap),
        "BATCH_LIMIT": pack("BATCH_LIMIT", CYCLES_MAX=cycles_max),
        "T_REFI": 4 * 1200,
        "REFRESH": pack("REFRESH", ENABLE=1, POSTPONE_MAX=2, PULLIN_MAX=1),
    })
    account = CommandAccount(env)
    log = CommandLog(env)
    check = StarvationCheck(env, age_cap, maintenance=True, writes_from_b=True)
    bound = starved_issue_bound(env.phy.dimm.timing, cycles_max, refresh=True)
    rng = random.Random(9901)
    stop = {"now": False}
    banks = [({"subch": s, "rank": 0, "bg": bg, "bank": b}, range(1 << 14)) for s in range(2) for bg in range(8)
             for b in range(4)]
    tasks = await request_stream(account, rng, (0, 1, 2), banks, stop, outstanding=16, share=0.7)
    await env.cycles(200)
    env.log.info("W is %d cycles", bound)

    heads = [(3, line_address(subch=number % 2, rank=0, bg=number % 8, bank=number % 4, row=(1 << 14) + number,
                              col=number)) for number in range(10)]
    await heads_within_bound(env, account, check, bound, heads, gap=600)
    await stop_streams(stop, tasks)
    row_commands = len(log.select(ROW_KINDS))
    env.log.info("%d ACT and PRE, %d requests", row_commands, sum(account.expected.values()))
    judge_progress(env, check, log, bound)
    await finish(env, account, check)


@cocotb.test()
async def pk10_mode_write_precharge_meets_column_picks(dut):
    """Run-time MRWs to both ranks, each with its PREAB, while read hits and partial writes wait on every rank."""
    env = await started(dut, "pk10", {"SCHED": pack("SCHED", AUTO_PRECHARGE=0), **refresh_off()})
    account = CommandAccount(env)
    rng = random.Random(10001)
    stop = {"now": False}
    places = [({"subch": s, "rank": r, "bg": 2 * r + s, "bank": 1}, (9,)) for s in range(2) for r in range(2)]
    tasks = await request_stream(account, rng, (0, 1, 2, 3), places, stop, outstanding=6, share=0.7, partial=0.5)
    await env.cycles(100)

    # Write MRW_CMD again as soon as the last one is done
    for number in range(12):
        await env.write_reg("MRW_CMD", pack("MRW_CMD", ADDR=0x0D, DATA=number, RANKS=3, SUBCH=3))
        await env.poll_field("MRW_STATUS", "BUSY", 0)
        await env.cycles(rng.randrange(10, 60))
    await stop_streams(stop, tasks)
    writes = [len(sub.mode_writes) for sub in env.phy.dimm.subch]
    env.log.info("mode-register writes per sub-channel: %s", writes)
    if writes != [24, 24]:
        env.scoreboard.error(f"{writes} MRWs seen, expected 24 on each sub-channel")
    await finish(env, account)

"""Directed cases for the row-pick, free-index and hammer-block pipelines."""

import random

import cocotb

from mdc_tb.activations import ActivationCounts
from mdc_tb.commands import CommandLog, line_address
from mdc_tb.directed import HitStream, bank_commands, send_schedule, wait_all
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import fit, on_command
from mdc_tb.regs import RegisterMap
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.starvation import ADMIT_SLACK, StarvationCheck, starved_issue_bound
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
ROW_KINDS = (Cmd.ACT, Cmd.PRE, Cmd.PRESB, Cmd.PREAB)
CLOSING_KINDS = (Cmd.PRE, Cmd.PRESB, Cmd.PREAB)

# Row rules of one cycle, so that ACT, PRE and the column command of one bank may follow each other
# in consecutive cycles and only the scheduler's own bank state keeps them apart
FAST_ROW_TIMING = {"T_RCD": 2, "T_RAS": 4, "T_RP": 4, "T_RC": 8, "T_RTP": 4}


REGMAP = RegisterMap()


def pack(name, **fields):
    return REGMAP.pack(name, **fields)


async def started(dut, name, registers=None):
    env = Env(dut, name)
    await env.bring_up(registers=registers)
    return env


def closest_gaps(commands):
    """Fewest cycles seen from ACT to a closing command, from a closing command to ACT, and from RD or WR to it."""
    gaps = {"ACT to PRE": None, "PRE to ACT": None, "column to PRE": None}
    for (first, earlier), (second, later) in zip(commands, commands[1:]):
        pair = None
        if earlier.kind == Cmd.ACT and later.kind in CLOSING_KINDS:
            pair = "ACT to PRE"
        elif earlier.kind in CLOSING_KINDS and later.kind == Cmd.ACT:
            pair = "PRE to ACT"
        elif earlier.kind in (Cmd.RD, Cmd.WR) and later.kind in CLOSING_KINDS:
            pair = "column to PRE"
        if pair is not None and (gaps[pair] is None or second - first < gaps[pair]):
            gaps[pair] = second - first
    return gaps


@cocotb.test()
async def activate_and_precharge_in_consecutive_cycles(dut):
    """Misses and a hit of one bank meet at every cycle offset, with row rules of one cycle."""
    env = await started(dut, "act_pre", {
        **FAST_ROW_TIMING,
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0),
        "REFRESH": pack("REFRESH", ENABLE=0),
    })
    log = CommandLog(env)
    bank = {"subch": 0, "rank": 0, "bg": 3, "bank": 1}
    row = 100
    trials = 0

    # Open a row, send a miss to another row and a hit to the first, each at its own offset
    env.log.info("miss offsets 0 to 7, hit offsets 0 to 13, each from the first read's AR")
    for miss in range(8):
        for hit in range(14):
            first, second = row, row + 1
            row += 2
            schedule = [
                (0, 0, Cmd.RD, line_address(row=first, col=trials % 64, **bank)),
                (miss, 1, Cmd.RD, line_address(row=second, col=trials % 64, **bank)),
                (hit, 2, Cmd.RD, line_address(row=first, col=64 + trials % 64, **bank)),
            ]
            await wait_all(await send_schedule(env, schedule))
            await env.cycles(4)
            trials += 1

    # Repeat with a write as the miss, which keeps its bank open for write recovery
    env.log.info("write miss offsets 0 to 7 against a read and a read hit")
    for miss in range(8):
        first, second = row, row + 1
        row += 2
        schedule = [
            (0, 0, Cmd.RD, line_address(row=first, col=miss, **bank)),
            (miss, 3, Cmd.WR, line_address(row=second, col=miss, **bank)),
            (miss + 1, 2, Cmd.RD, line_address(row=first, col=64 + miss, **bank)),
        ]
        await wait_all(await send_schedule(env, schedule))
        await env.cycles(4)
        trials += 1

    await env.drain()
    await env.wait_idle()
    gaps = closest_gaps(bank_commands(log, **bank))
    env.log.info("%d trials, closest gaps in cycles on the bank: %s", trials, gaps)
    env.check_device_contents()
    env.finish()


async def forced_refresh_under_misses(dut, name, same_bank):
    """Row misses on four ports keep activates in flight whenever a refresh becomes forced.

    With POSTPONE_MAX 1 every refresh of the busy rank is forced as soon as it is owed, and with row
    rules of one cycle its PREAB or PRESB may follow an activate that came through in the next cycle.
    """
    interval = 201
    env = await started(dut, name, {
        **FAST_ROW_TIMING,
        "T_REFI": 4 * interval,
        "T_RFC": 200,
        "T_RFCSB": 100,
        "REFRESH": pack("REFRESH", ENABLE=1, SAME_BANK=int(same_bank), POSTPONE_MAX=1, PULLIN_MAX=0),
    })
    log = CommandLog(env)
    rng = random.Random(2301 + same_bank)
    until = env.now() + 14 * interval
    expected = {}

    async def misses(port, local):
        window = Outstanding(12)
        while env.now() < until:
            await window.admit()
            address = line_address(subch=local.randrange(2), bg=local.randrange(8), bank=local.randrange(4),
                                   row=local.randrange(1 << 12), col=local.randrange(128))
            if local.random() < 0.25:
                data = random_bytes(local, LINE)
                expected[address] = data
                window.add(env.masters[port].init_write(address, data, awid=local.randrange(4)))
            else:
                window.add(env.masters[port].init_read(address, LINE, arid=local.randrange(4)))
        await window.finish()

    env.log.info("%s refresh forced every %d cycles under row misses to rank 0",
                 "same-bank" if same_bank else "all-bank", interval)
    tasks = [cocotb.start_soon(misses(port, random.Random(rng.random()))) for port in range(4)]
    for task in tasks:
        await task
    await env.drain()
    await env.wait_idle()

    # Find the activates just ahead of each closing command of a refresh
    closest = []
    refresh_kind, closing_kind = (Cmd.REFSB, Cmd.PRESB) if same_bank else (Cmd.REFAB, Cmd.PREAB)
    for subch in range(2):
        refreshes = log.select((refresh_kind,), subch, 0)
        closings = log.select((closing_kind,), subch, 0)
        acts = [t // PHASES for _, t, _ in log.select((Cmd.ACT,), subch, 0)]
        near = sorted(cycle - max((a for a in acts if a < cycle), default=-100)
                      for cycle in (t // PHASES for _, t, _ in closings))
        env.log.info("sub-channel %d rank 0: %d %s, %d %s, cycles from the last ACT to each: %s", subch,
                     len(refreshes), refresh_kind.name, len(closings), closing_kind.name, near[:12])
        if not refreshes:
            env.scoreboard.error(f"sub-channel {subch}: no {refresh_kind.name} to rank 0 under load")
        closest.extend(near)
    if not any(gap <= 4 for gap in closest):
        env.scoreboard.error(f"no {closing_kind.name} within 4 cycles of an ACT, so no refresh met a row command "
                             "in flight")
    for address, data in list(expected.items())[:64]:
        result = await env.read(0, address, LINE, arid=7)
        if result.data != data:
            env.scoreboard.error(f"line {address:#x} reads other data than written")
    env.finish()


@cocotb.test()
async def forced_refresh_meets_row_commands_all_bank(dut):
    """A forced REFAB meets activates picked in the cycles before it."""
    await forced_refresh_under_misses(dut, "forced_all_bank", same_bank=False)


@cocotb.test()
async def forced_refresh_meets_row_commands_same_bank(dut):
    """A forced REFSB meets activates picked in the cycles before it."""
    await forced_refresh_under_misses(dut, "forced_same_bank", same_bank=True)


# ALERT replay around a row command
ALERT_LATENCY = 16


async def replayed_trial(env, rcd, log, schedule, target):
    """Run one schedule with a parity error on the first ACT of sub-channel B, and place the target's
    first row command on sub-channel A against cycle A of the ALERT."""
    start = PHASES * env.now()
    seen = len(rcd.events)
    rcd.add_fault(on_command(kind=Cmd.ACT, subch=1, after=start))
    await wait_all(await send_schedule(env, schedule))
    for _ in range(2000):
        if not rcd.replaying:
            break
        await env.cycles(1)
    await env.cycles(40)
    if len(rcd.events) == seen:
        env.scoreboard.error(f"no ALERT in the trial that started at tCK {start}")
        rcd.clear_faults()
        return None
    event = rcd.events[seen]
    shown = [t for subch, t, command in log.select(ROW_KINDS, 0, target["rank"], target["bank"], since=start)
             if command.bg == target["bg"]]
    if not shown:
        env.scoreboard.error(f"no row command to {target} after tCK {start}")
        return None
    return shown[0] // PHASES - event.alert_cycle


@cocotb.test()
async def alert_around_row_command(dut):
    """ALERTs whose cycle A falls from 9 cycles before to 6 cycles after an ACT or PRE of the other sub-channel."""
    env = Env(dut, "alert_row")
    rcd = fit(env, ALERT_LATENCY)
    rcd.configure(latency=ALERT_LATENCY, limit=4)
    await env.bring_up(registers={
        "REPLAY_CFG": pack("REPLAY_CFG", ALERT_LATENCY=ALERT_LATENCY, ALERT_LIMIT=4),
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0),
        "REFRESH": pack("REFRESH", ENABLE=0),
    })
    log = CommandLog(env)
    offsets = {Cmd.ACT: [], Cmd.PRE: []}
    trial = 0

    # Keep one bank of sub-channel A open for the precharge trials
    open_bank = {"subch": 0, "rank": 1, "bg": 6, "bank": 3}
    await env.read(3, line_address(row=1, col=0, **open_bank), LINE, arid=3)

    # Place the target's request from 4 cycles before to 11 cycles after the faulty read
    for kind in (Cmd.ACT, Cmd.PRE):
        env.log.info("%s of sub-channel A around an ALERT on an ACT of sub-channel B", kind.name)
        for delay in range(-4, 12):
            bad = line_address(subch=1, rank=trial // 32, bg=trial % 8, bank=(trial // 8) % 4, row=10 + trial)
            if kind == Cmd.ACT:
                target = {"subch": 0, "rank": 0, "bg": trial % 8, "bank": (trial // 8) % 4}
                address = line_address(row=20 + trial, col=trial % 128, **target)
            else:
                target = open_bank
                address = line_address(row=2 + trial, col=trial % 128, **target)
            schedule = [(max(-delay, 0), 0, Cmd.RD, bad), (max(delay, 0), 1, Cmd.RD, address)]
            offset = await replayed_trial(env, rcd, log, schedule, target)
            if offset is not None:
                offsets[kind].append(offset)
            trial += 1
        env.log.info("%s first shown at these cycles from A: %s", kind.name, offsets[kind])

    await env.drain()
    await env.wait_idle()
    rcd.check_done()
    alerts = await env.read_reg("REPLAY_ALERTS")
    env.log.info("RCD: %s, REPLAY_ALERTS %d", rcd.summary(), alerts)
    if alerts != len(rcd.events):
        env.scoreboard.error(f"REPLAY_ALERTS reads {alerts}, the RCD raised {len(rcd.events)}")
    for kind, seen in offsets.items():
        if not any(offset < 0 for offset in seen) or not any(offset > 1 for offset in seen):
            env.scoreboard.error(f"the {kind.name} did not fall both before and after the ALERT: {seen}")
    env.finish()


# Oldest starved request against younger hits
STARVED_AGE_CAP = 64
STARVED_CYCLES_MAX = 64
HIT_ROW = 40
HITS_QUEUED = 6


def judge_head(env, log, check, target, start, bound_end):
    """Column commands to another row of the head's bank stop from start, and the bank opens only its row."""
    key = target.bank_key
    end = target.served
    errors = []
    before = [e for e in check.entries if e.bank_key == key and e.row != target.row and e.served is not None
              and start - 50 <= e.served // PHASES < start]
    if not before:
        errors.append(f"no hit of another row in the head's bank {key} in the 50 cycles before cycle {start}, "
                      "so the rule was not exercised")
    for subch, t, command in log.entries:
        if (subch, command.rank, command.bg, command.bank) != key or t < PHASES * start:
            continue
        if end is not None and t >= end:
            break
        cycle = t // PHASES
        if command.kind == Cmd.ACT and command.row != target.row:
            errors.append(f"cycle {cycle}: ACT of row {command.row} in the head's bank {key}, the head needs row "
                          f"{target.row}")
        if command.kind in (Cmd.RD, Cmd.WR):
            served = [e for e in check.entries if e.served == t and e.bank_key == key]
            if served and served[0].row != target.row and cycle <= served[0].accepted + STARVED_AGE_CAP:
                errors.append(f"cycle {cycle}: {command.kind.name} to row {served[0].row} of the head's bank {key} "
                              f"for a request accepted at cycle {served[0].accepted}, not starved")
    if end is None:
        errors.append(f"the head {target.describe()} has no column command")
    elif end // PHASES > bound_end:
        errors.append(f"the head issued at cycle {end // PHASES}, after cycle {bound_end} (W after it passed the cap)")
    for text in errors:
        env.scoreboard.error(text)
    return len(errors)


@cocotb.test()
async def oldest_starved_keeps_row_and_bank_against_younger_hits(dut):
    """A read and a write miss past the age cap get their bank from a stream of younger read hits."""
    env = await started(dut, "starved_head", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=STARVED_AGE_CAP),
        "BATCH_LIMIT": pack("BATCH_LIMIT", RD_MAX=16, WR_MAX=16, CYCLES_MAX=STARVED_CYCLES_MAX),
        "REFRESH": pack("REFRESH", ENABLE=0),
    })
    log = CommandLog(env)
    check = StarvationCheck(env, STARVED_AGE_CAP, writes_from_b=True)
    bound = starved_issue_bound(env.phy.dimm.timing, STARVED_CYCLES_MAX)
    bank = {"subch": 0, "rank": 0, "bg": 2, "bank": 1}
    stop = {"now": False}
    stream = HitStream(env, random.Random(4101), bank, HIT_ROW, HITS_QUEUED)
    task = cocotb.start_soon(stream.run(stop))
    await env.cycles(100)
    env.log.info("W is %d cycles", bound)

    # Send each miss while the hits keep the row open
    for number, kind in enumerate((Cmd.RD, Cmd.WR, Cmd.RD, Cmd.WR)):
        address = line_address(row=HIT_ROW + 1 + number, col=100 + number, **bank)
        sent = env.now()
        if kind == Cmd.WR:
            await env.write(3, address, random_bytes(random.Random(number), LINE), awid=1)

            # B follows admission, so the miss is past the cap by the cycle after B plus the cap
            passed = env.now() + STARVED_AGE_CAP + 1
        else:
            event = env.masters[2].init_read(address, LINE, arid=1)
            await env.cycles(2)
            passed = sent + ADMIT_SLACK + STARVED_AGE_CAP + 1
        target = None
        while env.now() < sent + COMPLETION_LIMIT:
            found = [e for e in check.entries if e.address == address and e.kind == kind]
            target = found[-1] if found else None
            if target is not None and target.served is not None:
                break
            await env.cycles(16)
        if kind == Cmd.RD:
            await event.wait()
        if target is None:
            env.scoreboard.error(f"miss {address:#x} was never accepted")
            continue
        served = None if target.served is None else target.served // PHASES
        env.log.info("%s miss to row %d: sent at cycle %d, past the cap by cycle %d, column command at cycle %s",
                     kind.name, target.row, sent, passed, served)
        judge_head(env, log, check, target, passed + 4, passed + bound)
        await env.cycles(50)

    stop["now"] = True
    await task
    await env.drain()
    await env.wait_idle()
    env.log.info("%d hits of the stream served", stream.served)
    check.report(env.scoreboard)
    env.check_device_contents()
    env.finish()


# Refresh-management block against a pending activate
RAA_MANAGE = 1
RAA_BLOCK = 2


async def block_meets_pending_activate(dut, name, same_bank):
    """Three rows of one bank with row rules of one cycle: the second ACT blocks the bank while the
    third row's request arrives at every cycle offset around it, so its ACT is pending or in flight."""
    env = await started(dut, name, {
        **FAST_ROW_TIMING,
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0),
        "REFRESH": pack("REFRESH", ENABLE=0, SAME_BANK=int(same_bank)),
        "RAA": pack("RAA", MANAGE=RAA_MANAGE, BLOCK=RAA_BLOCK),
        "RAA_DECREMENT": pack("RAA_DECREMENT", VALUE=RAA_BLOCK),
    })
    log = CommandLog(env)
    counts = ActivationCounts(env, RAA_BLOCK, RAA_BLOCK)
    bank = {"subch": 1, "rank": 0, "bg": 5, "bank": 2}
    row = 300

    # Open two rows, and send the third from the same cycle up to 15 cycles later
    for delay in range(16):
        rows = (row, row + 1, row + 2)
        row += 3
        schedule = [(0, 0, Cmd.RD, line_address(row=rows[0], col=delay, **bank)),
                    (0, 1, Cmd.RD, line_address(row=rows[1], col=delay, **bank)),
                    (delay, 2, Cmd.RD, line_address(row=rows[2], col=delay, **bank))]
        since = PHASES * env.now()
        await wait_all(await send_schedule(env, schedule))
        trace = [f"{cycle}:{command.kind.name}" + (f"({command.row})" if command.kind == Cmd.ACT else "")
                 for cycle, command in bank_commands(log, since=since, **bank)]
        managed = [t for subch, t, command in log.select((Cmd.RFMAB, Cmd.RFMSB), bank["subch"], bank["rank"],
                                                         since=since)]
        env.log.info("third row %2d cycles later: %s, %d refresh-management commands", delay, " ".join(trace),
                     len(managed))
        await env.cycles(100)

    await env.drain()
    await env.wait_idle()
    counts.report(env.scoreboard)

    # Every ACT in these trials opens a row for a queued read, which must get its column command there
    for key, opened, opened_row, closed, kind in counts.closed_unserved:
        env.scoreboard.error(f"cycle {closed}: {kind} closed bank {key} at row {opened_row}, opened at cycle {opened} "
                             "by the ACT that blocked it, before the queued read of that row had its column command")
    if not counts.managed:
        env.scoreboard.error("no refresh-management command was issued")
    env.finish()


@cocotb.test()
async def management_block_meets_pending_activate_all_bank(dut):
    """RFMAB between the ACT that blocks a bank and the ACT that waited for it."""
    await block_meets_pending_activate(dut, "block_all_bank", same_bank=False)


@cocotb.test()
async def management_block_meets_pending_activate_same_bank(dut):
    """RFMSB between the ACT that blocks a bank and the ACT that waited for it."""
    await block_meets_pending_activate(dut, "block_same_bank", same_bank=True)


@cocotb.test()
async def management_block_across_an_alert(dut):
    """A parity error on the first or the second ACT of a bank whose second ACT blocks it.

    The copy of the ACT must count once, so the third row's ACT still waits for refresh management.
    """
    env = Env(dut, "block_alert")
    rcd = fit(env, ALERT_LATENCY)
    rcd.configure(latency=ALERT_LATENCY, limit=4)
    await env.bring_up(registers={
        "REPLAY_CFG": pack("REPLAY_CFG", ALERT_LATENCY=ALERT_LATENCY, ALERT_LIMIT=4),
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0),
        "REFRESH": pack("REFRESH", ENABLE=0),
        "RAA": pack("RAA", MANAGE=RAA_MANAGE, BLOCK=RAA_BLOCK),
        "RAA_DECREMENT": pack("RAA_DECREMENT", VALUE=RAA_BLOCK),
    })
    counts = ActivationCounts(env, RAA_BLOCK, RAA_BLOCK, delivered=True)
    bank = {"subch": 1, "rank": 1, "bg": 2, "bank": 3}
    row = 600

    # Put the parity error on the first or the second ACT, with the third row 0 to 3 cycles behind
    for trial in range(8):
        seen = len(rcd.events)
        rcd.add_fault(on_command(kind=Cmd.ACT, subch=1, after=PHASES * env.now(), skip=trial % 2))
        schedule = [(0, 0, Cmd.RD, line_address(row=row, col=trial, **bank)),
                    (0, 1, Cmd.RD, line_address(row=row + 1, col=trial, **bank)),
                    (trial // 2, 2, Cmd.RD, line_address(row=row + 2, col=trial, **bank))]
        row += 3
        await wait_all(await send_schedule(env, schedule))
        for _ in range(2000):
            if not rcd.replaying:
                break
            await env.cycles(1)
        if len(rcd.events) == seen:
            env.scoreboard.error(f"trial {trial}: no ALERT on ACT {trial % 2 + 1} of the bank")
            rcd.clear_faults()
        await env.cycles(100)

    await env.drain()
    await env.wait_idle()
    rcd.check_done()
    env.log.info("RCD: %s", rcd.summary())
    counts.report(env.scoreboard)
    if len(counts.managed) < 8:
        env.scoreboard.error(f"{len(counts.managed)} refresh-management commands for 8 blocks")
    env.finish()


# Admission back to back with frees between
def short_line(rng, subch=0):
    return line_address(subch=subch, rank=rng.randrange(2), bg=rng.randrange(8), bank=rng.randrange(4),
                        row=rng.randrange(4), col=rng.randrange(128))


@cocotb.test()
async def admission_in_consecutive_cycles_with_frees(dut):
    """A full queue of short requests to many banks refills from four ports in the cycles after each free."""
    env = await started(dut, "admit_frees", {"ADMIT": pack("ADMIT", OCC_CAP=64)})
    rng = random.Random(6101)

    # Write the lines that the reads will return
    lines = sorted({short_line(rng) for _ in range(256)})
    for index, address in enumerate(lines):
        env.masters[index % 4].init_write(address, random_bytes(rng, LINE), awid=index % 4)
    await env.drain()
    env.log.info("%d lines of sub-channel A written", len(lines))

    # Hold a queue's worth and more while scheduling is stopped, then let it drain
    await env.stop_scheduling()
    events = []
    for index in range(96):
        port = index % 4
        address = rng.choice(lines)
        if index % 3 == 2:
            data = random_bytes(rng, LINE)
            events.append(env.masters[port].init_write(address, data, awid=port))
        else:
            events.append(env.masters[port].init_read(address, LINE, arid=port))
    await env.cycles(300)
    held = env.scoreboard.outstanding()
    env.log.info("%d requests accepted while stopped", held)
    resumed = env.now()
    await env.resume_scheduling()
    await wait_all(events)
    env.log.info("every held request answered %d cycles after the restart", env.now() - resumed)

    # Keep the queue full from four ports while short reads and writes free entries
    async def saturate(port, local, count):
        window = Outstanding(24)
        for _ in range(count):
            await window.admit()
            address = local.choice(lines)
            if local.random() < 0.3:
                window.add(env.masters[port].init_write(address, random_bytes(local, LINE), awid=local.randrange(4)))
            else:
                window.add(env.masters[port].init_read(address, LINE, arid=local.randrange(4)))
        await window.finish()

    start = env.now()
    tasks = [cocotb.start_soon(saturate(port, random.Random(rng.random()), 300)) for port in range(4)]
    for task in tasks:
        await task
    env.log.info("1,200 short requests in %d cycles", env.now() - start)
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    env.finish()

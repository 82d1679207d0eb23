"""Review cases of the row-pick, free-index and hammer pipelines."""

import random

import cocotb

from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.directed import HitStream, bank_commands, send_schedule, wait_all
from mdc_tb.env import Env
from mdc_tb.rcd import at_random, fit
from mdc_tb.regs import RegisterMap
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.starvation import StarvationCheck, cycles_of, starved_issue_bound
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
REGMAP = RegisterMap()
CLOSING_KINDS = (Cmd.PRE, Cmd.PRESB, Cmd.PREAB)

# Least cycles between two ACTs of one bank group, from the Timing rules table. An ACT for a queued
# request is shown one cycle after the table allows it, so the distance is one more above the least.
SAME_GROUP_ACT_MIN = 4

# Least cycles between two ACTs of one rank in other bank groups, from the same table. The rank's spacing
# takes the ACTs already in the command pipeline into account, so these ACTs get no extra cycle.
OTHER_GROUP_ACT_MIN = 2

# Merge lines of a sub-channel, from the README's RAM table
MERGE_LINES = 8


def pack(name, **fields):
    return REGMAP.pack(name, **fields)


async def started(dut, name, registers=None):
    env = Env(dut, name)
    await env.bring_up(registers=registers)
    return env


def refresh_off():
    return {"REFRESH": pack("REFRESH", ENABLE=0)}


async def write_stream(env, ports, rng, where, stop, outstanding=16):
    """Keep single-line writes to the given bank groups in flight until stop is set."""

    async def one(port, local):
        window = Outstanding(outstanding)
        while not stop["now"]:
            await window.admit()
            address = line_address(bg=local.choice(where["bgs"]), bank=local.randrange(4), row=local.randrange(4),
                                   col=local.randrange(128), subch=where["subch"], rank=where["rank"])
            window.add(env.masters[port].init_write(address, random_bytes(local, LINE), awid=local.randrange(4)))
        await window.finish()

    return [cocotb.start_soon(one(port, random.Random(rng.random()))) for port in ports]


@cocotb.test()
async def rp1_precharge_to_a_miss_once(dut):
    """A miss to a bank open at another row gets one PRE, as an ordinary request and past the age cap."""
    env = await started(dut, "rp1", {"SCHED": pack("SCHED", AUTO_PRECHARGE=0), **refresh_off()})
    log = CommandLog(env)
    settle = cycles_of(env.phy.dimm.timing.RAS)
    misses = 0

    # Open row X, wait out tRAS, then read row Y of the same bank
    for rank, age_cap in enumerate((512, 2)):
        await env.write_reg("SCHED", pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap))
        env.log.info("AGE_CAP %d: row X, then row Y of the same bank after tRAS and 0 to 7 cycles more", age_cap)
        for delay in range(8):
            bank = {"subch": delay % 2, "rank": rank, "bg": delay, "bank": delay % 4}
            since = PHASES * env.now()
            await env.read(0, line_address(row=10 + misses, col=1, **bank), LINE, arid=1)
            await env.cycles(settle + delay)
            await env.read(1, line_address(row=500 + misses, col=2, **bank), LINE, arid=1)
            misses += 1
            closings = [c for c in bank_commands(log, since=since, **bank) if c[1].kind in CLOSING_KINDS]
            if len(closings) != 1:
                env.scoreboard.error(f"{len(closings)} closing commands to {bank} for one miss: {closings}")
    await env.drain()
    await env.wait_idle()
    env.log.info("%d misses, each with one PRE", misses)
    env.finish()


@cocotb.test()
async def rp2_forced_precharge_at_a_batch_turn(dut):
    """Starved write misses beside read hits to their banks, with a write batch of one column command."""
    age_cap = 32
    env = await started(dut, "rp2", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap),
        "BATCH_LIMIT": pack("BATCH_LIMIT", RD_MAX=16, WR_MAX=1, CYCLES_MAX=64),
        **refresh_off(),
    })
    check = StarvationCheck(env, age_cap, writes_from_b=True)
    rng = random.Random(8201)
    bank_b = {"subch": 0, "rank": 0, "bg": 1, "bank": 2}
    bank_c = {"subch": 0, "rank": 0, "bg": 6, "bank": 0}
    stop = {"now": False}
    streams = [HitStream(env, random.Random(rng.random()), bank_b, 30, 4, ports=(0,)),
               HitStream(env, random.Random(rng.random()), bank_c, 60, 4, ports=(1,))]
    tasks = [cocotb.start_soon(stream.run(stop)) for stream in streams]
    await env.cycles(100)

    # Send the older write miss to C, then the younger one to B at each offset
    for delay in range(12):
        schedule = [(0, 2, Cmd.WR, line_address(row=61 + delay, col=100 + delay, **bank_c)),
                    (delay, 3, Cmd.WR, line_address(row=31 + delay, col=100 + delay, **bank_b))]
        await wait_all(await send_schedule(env, schedule))
        await env.cycles(age_cap + 120)
    stop["now"] = True
    for task in tasks:
        await task
    await env.drain()
    await env.wait_idle()
    check.report(env.scoreboard)
    env.check_device_contents()
    env.finish()


async def head_beside_group_activates(env, same_bank):
    """Misses past the age cap in bank B, while young hits keep B open and reads open other banks of its group."""
    age_cap = 32
    cycles_max = 64
    timing = env.phy.dimm.timing
    refresh = env.regmap.get_field("REFRESH", "ENABLE", env.reg_values["REFRESH"])
    bound = starved_issue_bound(timing, cycles_max, refresh=bool(refresh), same_bank=same_bank)
    check = StarvationCheck(env, age_cap, maintenance=bool(refresh), writes_from_b=True)
    rng = random.Random(8301 + same_bank)
    bank = {"subch": 1, "rank": 0, "bg": 4, "bank": 0}
    stop = {"now": False}
    stream = HitStream(env, random.Random(rng.random()), bank, 70, 4, ports=(0,))
    tasks = [cocotb.start_soon(stream.run(stop))]

    async def group_misses(port, local):
        window = Outstanding(4)
        while not stop["now"]:
            await window.admit()
            address = line_address(subch=1, rank=0, bg=4, bank=local.randrange(1, 4), row=local.randrange(1 << 12),
                                   col=local.randrange(128))
            window.add(env.masters[port].init_read(address, LINE, arid=local.randrange(4)))
        await window.finish()

    tasks.append(cocotb.start_soon(group_misses(1, random.Random(rng.random()))))
    tasks.append(cocotb.start_soon(group_misses(2, random.Random(rng.random()))))
    await env.cycles(100)
    env.log.info("W is %d cycles", bound)

    # Send each miss and check its column command against W
    worst = 0
    for number in range(4):
        address = line_address(row=71 + number, col=100 + number, **bank)
        await env.write(3, address, random_bytes(rng, LINE), awid=1)
        passed = env.now() + age_cap + 1
        env.log.info("miss %d: B in cycle %d, AW %d cycles before", number, env.now(),
                     env.scoreboard.write_latencies[-1])
        target = None
        while env.now() < passed + COMPLETION_LIMIT:
            found = [e for e in check.entries if e.address == address and e.kind == Cmd.WR]
            target = found[-1] if found else None
            if target is not None and target.served is not None:
                break
            await env.cycles(16)
        if target is None or target.served is None:
            env.scoreboard.error(f"write miss {address:#x} reached no column command")
            continue
        took = target.served // PHASES - passed
        worst = max(worst, took)
        env.log.info("miss %d: column command %d cycles after it passed the age cap, W %d", number, took, bound)
        if took > bound:
            env.scoreboard.error(f"write miss {address:#x} issued {took} cycles after it passed the age cap, "
                                 f"W is {bound}")
        await env.cycles(100)
    stop["now"] = True
    for task in tasks:
        await task
    await env.drain()
    await env.wait_idle()
    env.log.info("longest wait past the cap %d of W %d cycles", worst, bound)
    check.report(env.scoreboard)
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def rp3_head_beside_activates_of_its_group(dut):
    """The oldest request's ACT meets ordinary ACTs to other banks of its bank group."""
    env = await started(dut, "rp3_group", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=32),
        "BATCH_LIMIT": pack("BATCH_LIMIT", CYCLES_MAX=64),
        "T_RRD_L": 12,
        **refresh_off(),
    })
    await head_beside_group_activates(env, same_bank=False)


@cocotb.test()
async def rp3_head_beside_forced_same_bank_refresh(dut):
    """The same, with a REFSB forced on the head's rank while it waits."""
    env = await started(dut, "rp3_refresh", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=32),
        "BATCH_LIMIT": pack("BATCH_LIMIT", CYCLES_MAX=64),
        "T_RRD_L": 12,
        "T_REFI": 4 * 150,
        "REFRESH": pack("REFRESH", ENABLE=1, SAME_BANK=1, POSTPONE_MAX=1, PULLIN_MAX=0),
    })
    await head_beside_group_activates(env, same_bank=True)


@cocotb.test()
async def rp4_activates_of_one_group_back_to_back(dut):
    """Reads to the four closed banks of one bank group give ACTs exactly the specified distance apart."""
    env = Env(dut, "rp4")
    for rrd_l in (12, 4, 16, 20):
        await env.bring_up(registers={"T_RRD_L": rrd_l, **refresh_off()})
        log = CommandLog(env)
        expected = max(SAME_GROUP_ACT_MIN, cycles_of(rrd_l) + 1)
        seen = set()
        for round_index in range(6):
            subch, bg = round_index % 2, round_index
            since = PHASES * env.now()
            schedule = [(0, bank, Cmd.RD, line_address(subch=subch, bg=bg, bank=bank, row=20 + round_index, col=bank))
                        for bank in range(4)]
            await wait_all(await send_schedule(env, schedule))
            acts = [t // PHASES for _, t, _ in log.select((Cmd.ACT,), subch, 0, since=since)]
            gaps = [second - first for first, second in zip(acts, acts[1:])]
            seen.update(gaps)
            if len(acts) != 4 or any(gap != expected for gap in gaps):
                env.scoreboard.error(f"T_RRD_L {rrd_l}: ACTs to bank group {bg} at cycles {acts}, expected four "
                                     f"{expected} cycles apart")
        env.log.info("T_RRD_L %d tCK: ACT distances %s, specified %d cycles", rrd_l, sorted(seen), expected)
        await env.drain()
    env.finish()


def merge_lines_held(env, log, others, trial, since, cycle):
    """Younger partial writes surely and possibly holding a merge line in a cycle.

    A line is taken when the RMW read is picked, a few cycles before its RD, and given back when the
    entry is freed at its acknowledgement, K cycles after its WR, with L at its reset value of 16 tCK.
    """
    acknowledge = max((16 + 3) // PHASES + 3, env.phy.dimm.timing.CWL // PHASES)
    surely = possibly = 0
    for index, other in enumerate(others):
        commands = bank_commands(log, since=since, **other)
        read = next((c for c, command in commands if command.kind == Cmd.RD and command.col // 16 == 8 + index), None)
        write = next((c for c, command in commands if command.kind == Cmd.WR and command.col // 16 == 8 + index),
                     None)
        if read is None or write is None:
            continue
        if read <= cycle <= write + acknowledge:
            surely += 1
        if read - 4 <= cycle <= write + acknowledge + 2:
            possibly += 1
    return surely, possibly


@cocotb.test()
async def rp5_head_waiting_for_a_merge_line_keeps_its_row(dut):
    """The oldest request, a partial write that hits the open row, keeps the row unless every merge line is held.

    A read opens row X with a tRCD of 31 cycles, so the partial write to row X behind it waits for its
    column command while eight (then seven) younger partial writes to open rows take merge lines. A
    younger full write to row Y of the same bank then wants the bank. With every line held the head
    yields and its row may close, and with one line free it must keep the row.
    """
    age_cap = 8
    env = await started(dut, "rp5", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap),
        "T_RCD": 120,
        **refresh_off(),
    })
    log = CommandLog(env)
    rng = random.Random(8501)
    bank = {"subch": 0, "rank": 0, "bg": 3, "bank": 2}
    broken = yielded = 0

    # Fill every merge line in the first trials, and leave one free in the others
    for trial in range(8):
        others = [{"subch": 0, "rank": 1, "bg": bg, "bank": 1} for bg in range(8 if trial < 4 else 7)]
        # Open the rows of the younger partial writes
        for other in others:
            await env.read(0, line_address(row=50 + trial, col=0, **other), LINE, arid=0)
        await env.drain()

        # Open row X and send the head, the younger partial writes and the full write to row Y
        row = 100 + trial
        since = PHASES * env.now()
        events = [env.masters[0].init_read(line_address(row=row, col=0, **bank), LINE, arid=0)]
        await env.cycles(1)
        events.append(env.masters[1].init_write(line_address(row=row, col=5, **bank) + 8, random_bytes(rng, 16),
                                                awid=1))
        await env.cycles(2)
        for index, other in enumerate(others):
            address = line_address(row=50 + trial, col=8 + index, **other)
            events.append(env.masters[2 + index % 2].init_write(address + 16, random_bytes(rng, 8), awid=2))
        await env.cycles(trial % 4)
        events.append(env.masters[0].init_write(line_address(row=200 + trial, col=6, **bank),
                                                random_bytes(rng, LINE), awid=3))
        await wait_all(events)
        await env.drain()
        await env.wait_idle()

        # From the fourth cycle after the opening read's RD the head has the oldest's own rules, which it
        # gives up only while every merge line is held
        commands = bank_commands(log, since=since, **bank)
        trace = " ".join(f"{cycle}:{command.kind.name}" + (f"({command.row})" if command.kind == Cmd.ACT else "")
                         for cycle, command in commands)
        opened = next((cycle for cycle, command in commands if command.kind == Cmd.RD and command.col // 16 == 0), None)
        head = next((cycle for cycle, command in commands if command.kind == Cmd.RD and command.col // 16 == 5), None)
        env.log.info("trial %d, %d younger partial writes: head's read %s cycles after the opening read: %s", trial,
                     len(others),
                     None if None in (opened, head) else head - opened, trace)
        if opened is None or head is None:
            env.scoreboard.error(f"trial {trial}: the opening read or the head's read is missing: {trace}")
            continue
        closed = [cycle for cycle, command in commands
                  if command.kind in CLOSING_KINDS and opened + 4 <= cycle < head]
        for cycle in closed:
            surely, possibly = merge_lines_held(env, log, others, trial, since, cycle)
            if surely == MERGE_LINES:
                yielded += 1
                env.log.info("trial %d: the head's row closed in cycle %d while every merge line was held", trial,
                             cycle)
            elif possibly < MERGE_LINES:
                broken += 1
                env.scoreboard.error(f"trial {trial}: the oldest request's open row {row} was closed in cycle {cycle}, "
                                     f"{cycle - opened} cycles after it became the oldest and before its own read in "
                                     f"cycle {head}, with at most {possibly} of the {MERGE_LINES} merge lines held")
            else:
                env.log.info("trial %d: the head's row closed in cycle %d with %d to %d merge lines held, not judged",
                             trial, cycle, surely, possibly)
    env.log.info("%d closings of the head's row while it yielded, %d while a merge line was free", yielded, broken)
    if not yielded:
        env.scoreboard.error("the head never found every merge line held, so the yielding case was not reached")
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def rp6_alerts_while_entries_pass_the_age_cap(dut):
    """Random ALERTs while misses pass the age cap beside row hits, judged without the frozen cycles."""
    age_cap = 48
    env = Env(dut, "rp6")
    rcd = fit(env, 16)
    rcd.configure(latency=16, limit=4)
    await env.bring_up(registers={
        "REPLAY_CFG": pack("REPLAY_CFG", ALERT_LATENCY=16, ALERT_LIMIT=4),
        "SCHED": pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=age_cap),
        "BATCH_LIMIT": pack("BATCH_LIMIT", CYCLES_MAX=64),
        **refresh_off(),
    })

    # Count the cycles A + 2 to A + 1 + S of every replay as held
    def frozen(first, last):
        held = 0
        for event in rcd.events:
            start, end = event.alert_cycle + 2, event.alert_cycle + 1 + event.cycle_shift
            held += max(0, min(end, last) - max(start, first) + 1)
        return held

    check = StarvationCheck(env, age_cap, frozen=frozen, writes_from_b=True)
    rng = random.Random(8601)
    rcd.add_fault(at_random(8602, 0.02, limit=40, after=PHASES * (env.now() + 200), min_gap=400), repeat=True)
    stop = {"now": False}
    banks = [{"subch": s, "rank": 0, "bg": 2 + s, "bank": 1} for s in range(2)]
    streams = [HitStream(env, random.Random(rng.random()), where, 20, 4, ports=(index,))
               for index, where in enumerate(banks)]
    tasks = [cocotb.start_soon(stream.run(stop)) for stream in streams]

    # Send misses of both directions to the streams' banks
    events = []
    for number in range(40):
        where = banks[number % 2]
        address = line_address(row=21 + number, col=70 + number % 50, **where)
        if number % 3:
            events.append(env.masters[2].init_read(address, LINE, arid=number % 4))
        else:
            events.append(env.masters[3].init_write(address, random_bytes(rng, LINE), awid=number % 4))
        await env.cycles(rng.randrange(40, 120))
    await wait_all(events)
    stop["now"] = True
    for task in tasks:
        await task
    await env.drain()
    for _ in range(2000):
        if not rcd.replaying:
            break
        await env.cycles(1)
    await env.wait_idle()
    rcd.check_done()
    env.log.info("RCD: %s", rcd.summary())
    if len(rcd.events) < 5:
        env.scoreboard.error(f"only {len(rcd.events)} ALERTs were raised")
    check.report(env.scoreboard)
    env.check_device_contents()
    env.finish()


async def long_write_batch(env, rng, stop):
    """Writes to bank groups 4 to 7 of rank 1 on ports 0 and 1, enough to keep a write batch going."""
    return await write_stream(env, (0, 1), rng, {"subch": 0, "rank": 1, "bgs": (4, 5, 6, 7)}, stop, 24)


@cocotb.test()
async def rp7_first_class_line_beside_starved_hit(dut):
    """A read held at admission past the age cap meets an older starved read hit of its bank in a write batch."""
    age_cap = 64
    env = await started(dut, "rp7", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=age_cap),
        "BATCH": pack("BATCH", WR_HIGH=8, WR_LOW=1, BATCH_MIN=255),
        "BATCH_LIMIT": pack("BATCH_LIMIT", RD_MAX=64, WR_MAX=255, CYCLES_MAX=4095),
        **refresh_off(),
    })
    check = StarvationCheck(env, age_cap, writes_from_b=True)
    log = CommandLog(env)
    rng = random.Random(8701)
    bank = {"subch": 0, "rank": 0, "bg": 2, "bank": 1}
    elsewhere = {"subch": 0, "rank": 0, "bg": 5, "bank": 3}

    for trial in range(2):
        # Open the bank, then start a write batch that fills the queue
        await env.read(2, line_address(row=40 + trial, col=0, **bank), LINE, arid=0)
        stop = {"now": False}
        tasks = await long_write_batch(env, random.Random(rng.random()), stop)
        await env.cycles(30)

        # Queue an older starved read elsewhere and the starved hit, then the read that waits at admission
        older = env.masters[2].init_read(line_address(row=7, col=trial, **elsewhere), LINE, arid=1)
        await env.cycles(4)
        hit = env.masters[2].init_read(line_address(row=40 + trial, col=1, **bank), LINE, arid=1)
        await env.cycles(20)
        since = PHASES * env.now()
        held = env.masters[3].init_read(line_address(row=300 + trial, col=2, **bank), LINE, arid=2)
        await wait_all([older, hit, held])
        stop["now"] = True
        for task in tasks:
            await task
        await env.drain()
        trace = " ".join(f"{cycle}:{command.kind.name}" for cycle, command in bank_commands(log, since=since, **bank))
        env.log.info("trial %d: bank commands after the held read was sent: %s", trial, trace)
    await env.wait_idle()
    check.report(env.scoreboard)
    env.finish()


@cocotb.test()
async def rp8_younger_write_starves_a_read_hit(dut):
    """A younger write to a waiting read hit's line makes it starved, and an ordinary miss must not close its row."""
    env = await started(dut, "rp8", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0),
        "BATCH": pack("BATCH", WR_HIGH=8, WR_LOW=1, BATCH_MIN=64),
        "BATCH_LIMIT": pack("BATCH_LIMIT", RD_MAX=64, WR_MAX=128, CYCLES_MAX=1024),
        **refresh_off(),
    })
    log = CommandLog(env)
    rng = random.Random(8801)
    bank = {"subch": 0, "rank": 0, "bg": 2, "bank": 1}
    judged = 0

    for trial, offset in enumerate(range(-4, 5)):
        # Open row X, start a write batch and queue a read hit of row X
        await env.read(2, line_address(row=40 + trial, col=0, **bank), LINE, arid=0)
        stop = {"now": False}
        tasks = await long_write_batch(env, random.Random(rng.random()), stop)
        await env.cycles(30)
        line = line_address(row=40 + trial, col=1 + trial, **bank)
        hit = env.masters[2].init_read(line, LINE, arid=1)
        await env.cycles(10)

        # Send the miss and the younger write to the hit's line, offset against each other
        since = PHASES * env.now()
        miss_at, write_at = max(-offset, 0), max(offset, 0)
        miss = None
        write = None
        for cycle in range(max(miss_at, write_at) + 1):
            if cycle == miss_at:
                miss = env.masters[3].init_read(line_address(row=300 + trial, col=2, **bank), LINE, arid=2)
            if cycle == write_at:
                write = cocotb.start_soon(env.write(1, line, random_bytes(rng, LINE), awid=3))
            await env.cycles(1)
        await write
        starved_from = env.now() + 4
        await wait_all([hit, miss])
        stop["now"] = True
        for task in tasks:
            await task
        await env.drain()

        # From the fourth cycle after the write's B, the row of the waiting hit stays open until its read
        commands = bank_commands(log, since=since, **bank)
        read = next((cycle for cycle, command in commands if command.kind == Cmd.RD and command.col // 16 == 1 + trial),
                    None)
        closed = [cycle for cycle, command in commands if command.kind in CLOSING_KINDS
                  and starved_from <= cycle and (read is None or cycle < read)]
        trace = " ".join(f"{cycle}:{command.kind.name}" for cycle, command in commands)
        env.log.info("write %+d cycles from the miss: B by cycle %d, %s", offset, starved_from - 4, trace)
        if read is not None and read >= starved_from:
            judged += 1
        if closed:
            env.scoreboard.error(f"write {offset:+d} cycles from the miss: PRE in cycle {closed[0]} closed the row of "
                                 f"a read hit made starved by the write's admission, by cycle {starved_from - 4}")
    env.log.info("%d of 9 trials had the hit still waiting four cycles after the write's B", judged)
    if not judged:
        env.scoreboard.error("no trial kept the hit waiting past the fourth cycle, so the rule was not exercised")
    await env.wait_idle()
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def rp9_activates_of_four_groups_back_to_back(dut):
    """Reads to closed banks in four bank groups of one rank give ACTs exactly the specified distance apart.

    The reads are sent just after a REFAB of their rank, so that all four wait in the queue for tRFC and
    become ready in the same cycle.
    """
    env = Env(dut, "rp9")
    for rrd_s in (8, 4, 12):
        await env.bring_up(registers={"T_RRD_S": rrd_s, "T_REFI": 4 * 400,
                                      "REFRESH": pack("REFRESH", ENABLE=1, PULLIN_MAX=0)})
        log = CommandLog(env)
        spacing = cycles_of(rrd_s)
        expected = 4 if spacing == 3 else max(OTHER_GROUP_ACT_MIN, spacing)
        seen = set()
        for round_index in range(3):
            groups = [(2 * round_index + step) % 8 for step in range(4)]

            # Wait for the next REFAB of rank 0, then queue the four reads behind it
            since = PHASES * env.now()
            while not log.select((Cmd.REFAB,), 0, 0, since=since):
                await env.cycles(1)
            refresh = log.select((Cmd.REFAB,), 0, 0, since=since)[0][1] // PHASES
            schedule = [(0, port, Cmd.RD, line_address(subch=0, rank=0, bg=bg, bank=round_index % 4,
                                                       row=30 + round_index, col=port))
                        for port, bg in enumerate(groups)]
            await wait_all(await send_schedule(env, schedule))
            acts = [t // PHASES for _, t, _ in log.select((Cmd.ACT,), 0, 0, since=PHASES * refresh)]
            gaps = [second - first for first, second in zip(acts, acts[1:])]
            seen.update(gaps)
            env.log.info("T_RRD_S %d: REFAB in cycle %d, ACTs to bank groups %s in cycles %s", rrd_s, refresh,
                         groups, acts)
            if len(acts) != 4 or any(gap != expected for gap in gaps):
                env.scoreboard.error(f"T_RRD_S {rrd_s}: ACTs to bank groups {groups} of rank 0 at cycles {acts}, "
                                     f"expected four {expected} cycles apart")
        env.log.info("T_RRD_S %d tCK: ACT distances %s, specified %d cycles", rrd_s, sorted(seen), expected)
        await env.drain()
    env.finish()


@cocotb.test()
async def rp10_other_direction_opens_a_closed_bank_in_a_batch(dut):
    """A write to a closed bank is activated during a long read batch, before the batch turns to writes.

    Four reads fill the rank's four-activate window just before the write is admitted, so the write
    cannot be activated at admission. Its ACT must come one cycle after the window has room, while read
    hits still keep the read batch going.
    """
    faw = 480
    env = await started(dut, "rp10", {
        "SCHED": pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=8000),
        "BATCH": pack("BATCH", WR_HIGH=64, WR_LOW=1, BATCH_MIN=8),
        "BATCH_LIMIT": pack("BATCH_LIMIT", RD_MAX=255, WR_MAX=32, CYCLES_MAX=4095),
        "T_FAW": faw,
        **refresh_off(),
    })
    log = CommandLog(env)
    rng = random.Random(9001)
    stream_bank = {"subch": 0, "rank": 0, "bg": 5, "bank": 1}
    write_bank = {"subch": 0, "rank": 0, "bg": 6, "bank": 3}
    window = cycles_of(faw)

    for trial in range(2):
        # Keep a read batch going with hits to one open row
        stop = {"now": False}
        stream = HitStream(env, random.Random(rng.random()), stream_bank, 40 + trial, 4, ports=(0, 1))
        task = cocotb.start_soon(stream.run(stop))
        await env.cycles(100)

        # Fill the four-activate window of rank 0
        since = PHASES * env.now()
        fillers = [env.masters[2].init_read(line_address(subch=0, rank=0, bg=bg, bank=2, row=60 + trial, col=bg),
                                            LINE, arid=1)
                   for bg in range(4)]
        acts = []
        while len(acts) < 4:
            await env.cycles(1)
            acts = [t // PHASES for _, t, _ in log.select((Cmd.ACT,), 0, 0, since=since)]

        # Send the write while the window is full, and keep the reads coming well past the window
        address = line_address(row=80 + trial, col=7, **write_bank)
        write = env.masters[3].init_write(address, random_bytes(rng, LINE), awid=2)
        sent = env.now()
        await env.cycles(acts[0] + window + 150 - env.now())
        stopped = env.now()
        stop["now"] = True
        await task
        await wait_all(fillers + [write])
        await env.drain()

        # Find the write's ACT and WR, and the reads of the batch between them
        commands = bank_commands(log, since=since, **write_bank)
        act = next((cycle for cycle, command in commands if command.kind == Cmd.ACT), None)
        column = next((cycle for cycle, command in commands if command.kind == Cmd.WR), None)
        trace = " ".join(f"{cycle}:{command.kind.name}" for cycle, command in commands)
        if act is None or column is None:
            env.scoreboard.error(f"trial {trial}: the write's ACT or WR is missing: {trace}")
            continue
        reads_after = [cycle for cycle, command in bank_commands(log, since=PHASES * act, **stream_bank)
                       if command.kind == Cmd.RD and cycle < column]
        env.log.info("trial %d: window full from cycle %d to %d, write sent in cycle %d, ACT in cycle %d, WR in cycle "
                     "%d, reads stopped in cycle %d, %d read hits between the ACT and the WR", trial, acts[0],
                     acts[0] + window, sent, act, column, stopped, len(reads_after))
        if act >= stopped or not reads_after:
            env.scoreboard.error(f"trial {trial}: the write's ACT in cycle {act} came with the turn to writes, "
                                 f"{len(reads_after)} read hits after it, not while the read batch ran "
                                 f"(reads stopped in cycle {stopped})")

        # Nothing else holds the ACT once the window has room, so it is shown one cycle later
        elif act > acts[0] + window + 1:
            env.scoreboard.error(f"trial {trial}: the write's ACT in cycle {act}, expected in cycle "
                                 f"{acts[0] + window + 1}, one cycle after the four-activate window has room")
    await env.wait_idle()
    env.check_device_contents()
    env.finish()

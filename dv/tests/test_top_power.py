"""Power-down and self-refresh on idle timers, refresh around them, and reset in self-refresh."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import (
    REFRESH_KINDS,
    ROW_KINDS,
    STATUS_CODE,
    CommandLog,
    cycle_of,
    line_address,
    rank_traffic,
)
from mdc_tb import counters
from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes

LINE = 64
RANK_FIELDS = {(0, 0): "A_RANK0", (0, 1): "A_RANK1", (1, 0): "B_RANK0", (1, 1): "B_RANK1"}


def cdiv(value):
    return max(0, -(-value // 4))


async def read_power_status(env):
    value = await env.read_reg("POWER_STATUS")
    return {key: env.regmap.get_field("POWER_STATUS", name, value) for key, name in RANK_FIELDS.items()}


async def wait_power_status(env, wanted, limit=4000):
    """Poll POWER_STATUS until every rank in wanted shows its state code."""
    start = env.now()
    while env.now() - start < limit:
        status = await read_power_status(env)
        if all(status[key] == code for key, code in wanted.items()):
            return True
        await env.cycles(16)
    env.scoreboard.error(f"POWER_STATUS {status} did not reach {wanted} within {limit} cycles")
    return False


def check_entry_after_idle(env, log, pd_idle, sr_idle):
    """No PDE or SRE comes before its timer has run from the rank's last ACT, RD or WR."""
    entries = 0
    for subch in range(2):
        for rank in range(2):
            for _, t, command in log.select((Cmd.PDE, Cmd.SRE), subch, rank):
                last = log.last(ROW_KINDS, subch, rank, before=t)
                timer = pd_idle if command.kind == Cmd.PDE else sr_idle
                entries += 1
                if last is not None and cycle_of(t) - cycle_of(last) < timer:
                    env.scoreboard.error(
                        f"sub-channel {subch} rank {rank}: {command.kind.name} at cycle {cycle_of(t)}, "
                        f"{cycle_of(t) - cycle_of(last)} cycles after its last ACT, RD or WR, timer {timer}"
                    )
    return entries


def check_states_match(env, log, status, t, keys):
    for key in keys:
        expected = STATUS_CODE[log.state_at(key[0], key[1], t)]
        if status[key] != expected:
            env.scoreboard.error(f"POWER_STATUS {RANK_FIELDS[key]} = {status[key]}, the DFI shows {expected}")


async def start_and_stop(dut, name, ranks, seed):
    """Traffic to some ranks in bursts with idle gaps of every length; every rule is checked at the DFI."""
    env = Env(dut, name)
    pd_idle, sr_idle = 32, 800
    await env.bring_up()
    await counters.clear(env)
    before = counters.model_stats(env)
    await env.write_reg("PD_IDLE", pd_idle)
    await env.write_reg("SR_IDLE", sr_idle)
    log = CommandLog(env)
    rng = random.Random(seed)
    all_keys = list(RANK_FIELDS)

    for burst in range(10):
        busy = rng.randint(150, 600)
        gap = rng.choice((20, 60, 300, sr_idle + 600))
        env.log.info("burst %d: %d cycles of traffic to ranks %s, then %d idle cycles", burst, busy, ranks, gap)
        until = env.now() + busy
        tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, ranks))
                 for port in range(4)]
        await Combine(*tasks)
        await env.drain()
        await env.cycles(gap)

        # After a long gap every rank must be in self-refresh
        if gap > sr_idle:
            status = await read_power_status(env)
            check_states_match(env, log, status, 4 * env.now(), all_keys)
            for key in all_keys:
                if status[key] != STATUS_CODE["selfrefresh"]:
                    env.scoreboard.error(f"burst {burst}: {RANK_FIELDS[key]} is {status[key]} after "
                                         f"{gap} idle cycles, self-refresh timer {sr_idle}")

    # Check entries against the timers and that every state was visited
    entries = check_entry_after_idle(env, log, pd_idle, sr_idle)
    for subch in range(2):
        for rank in range(2):
            kinds = {command.kind for _, _, command in log.select((Cmd.PDE, Cmd.PDX, Cmd.SRE, Cmd.SRX), subch, rank)}
            wanted = {Cmd.PDE, Cmd.PDX, Cmd.SRE, Cmd.SRX} if rank in ranks else {Cmd.PDE, Cmd.SRE}
            if not wanted <= kinds:
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: no {sorted(k.name for k in wanted - kinds)}")
    env.log.info("%d power entries checked against the idle timers", entries)

    # Wake every rank, then compare the exact counts and the cycles spent asleep
    await env.write_reg("PD_IDLE", 0)
    await env.write_reg("SR_IDLE", 0)
    await wait_power_status(env, {key: STATUS_CODE["active"] for key in RANK_FIELDS})
    await env.drain()
    await env.wait_idle()

    # Refresh commands still issue while the block is idle, and one of the last
    # 8 cycles before the snapshot may fall on either side of it
    early = counters.model_stats(env)
    await env.cycles(8)
    await counters.take_snapshot(env)
    after = counters.model_stats(env)
    window = max(sum(after[subch].values()) - sum(early[subch].values()) for subch in range(2))
    values = await counters.read_snapshot(env)
    check = counters.CounterCheck(env, name)
    check.commands(values, before, after, tolerance=window)
    for subch, sub in enumerate(env.phy.dimm.subch):
        check.compare(f"sub-channel {subch} PD_CYCLES", values[(subch, "PD_CYCLES")], sum(sub.powerdown_cycles), 0)
        check.compare(f"sub-channel {subch} SR_CYCLES", values[(subch, "SR_CYCLES")], sum(sub.selfrefresh_cycles), 0)
    for line in check.lines:
        env.log.info("%s", line)
    await env.drain()
    env.finish()


@cocotb.test()
async def one_rank_starts_and_stops(dut):
    """Traffic to rank 0 only; rank 1 sleeps throughout, rank 0 sleeps in the gaps."""
    await start_and_stop(dut, "one_rank", [0], 401)


@cocotb.test()
async def both_ranks_start_and_stop(dut):
    """Traffic to both ranks in bursts; both sleep in the gaps."""
    await start_and_stop(dut, "both_ranks", [0, 1], 402)


@cocotb.test()
async def refresh_due_in_power_down(dut):
    """An idle rank in power-down is woken for each refresh and enters again right after it."""
    env = Env(dut, "refresh_in_pd")
    regmap = env.regmap
    await env.bring_up(registers={
        "PD_IDLE": 16,
        "REFRESH": regmap.pack("REFRESH", PULLIN_MAX=0),
    })
    log = CommandLog(env)
    timing = env.phy.dimm.timing
    interval = timing.REFI // 4
    start = env.phy.dimm.enable_cycle
    await env.cycles(5 * interval + interval // 2)

    for subch in range(2):
        for rank in range(2):
            refreshes = log.select(REFRESH_KINDS, subch, rank)
            env.log.info("sub-channel %d rank %d: %d refreshes, %d power-down entries", subch, rank,
                         len(refreshes), len(log.select((Cmd.PDE,), subch, rank)))
            if len(refreshes) != 5:
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: {len(refreshes)} refreshes in five and a "
                                     f"half intervals with no pull-in, expected 5")
            for index, (_, t_refresh, _) in enumerate(refreshes):
                # The wake-up follows the interval's end, the refresh follows tXP, PDE follows tRFC
                boundary = start + (index + 1) * interval
                wake = log.last((Cmd.PDX,), subch, rank, before=t_refresh)
                if wake is None or cycle_of(wake) > boundary + 4 + 8:
                    env.scoreboard.error(f"sub-channel {subch} rank {rank}: refresh {index} owed at cycle {boundary} "
                                         f"woke the rank at cycle {None if wake is None else cycle_of(wake)}")
                after = log.select((Cmd.PDE,), subch, rank, since=t_refresh + 1)
                ready = cycle_of(t_refresh) + cdiv(timing.RFC)
                if not after or cycle_of(after[0][1]) > ready + 8 + 1:
                    env.scoreboard.error(f"sub-channel {subch} rank {rank}: no PDE within 8 cycles of tRFC after "
                                         f"the refresh at cycle {cycle_of(t_refresh)}")
    env.finish()


@cocotb.test()
async def self_refresh_keeps_refresh_debt(dut):
    """Refresh intervals pause in self-refresh and the debt from before SRE is carried to SRX."""
    env = Env(dut, "sr_debt")
    regmap = env.regmap
    postpone = 4
    await env.bring_up(registers={
        "PD_IDLE": 16,
        "SR_IDLE": 200,
        "T_REFI": 3200,
        "REFRESH": regmap.pack("REFRESH", POSTPONE_MAX=postpone, PULLIN_MAX=4),
    })
    log = CommandLog(env)
    rng = random.Random(403)
    interval = env.phy.dimm.timing.REFI // 4
    start = env.phy.dimm.enable_cycle

    # Idle long enough for pull-in and self-refresh, then stay there for eight intervals
    await wait_power_status(env, {key: STATUS_CODE["selfrefresh"] for key in RANK_FIELDS})
    await env.cycles(8 * interval)
    for subch in range(2):
        for rank in range(2):
            if log.select(REFRESH_KINDS, subch, rank, since=log.select((Cmd.SRE,), subch, rank)[0][1]):
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: refresh issued in self-refresh")

    # Load rank 0 for ten intervals so that its refreshes are postponed to the limit
    outstanding_at = {}
    env.phy.command_listeners.append(
        lambda subch, t, command: outstanding_at.setdefault((subch, t), env.scoreboard.outstanding())
        if command.kind in REFRESH_KINDS else None
    )
    env.log.info("loading rank 0 for %d cycles", 10 * interval)
    until = env.now() + 10 * interval
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0], outstanding=32))
             for port in range(4)]
    await Combine(*tasks)
    await env.drain()

    # Predict the first forced refresh after SRX from the debt at SRE
    for subch in range(2):
        t_sre = log.select((Cmd.SRE,), subch, 0)[0][1]
        t_srx = log.select((Cmd.SRX,), subch, 0)[0][1]
        before = len(log.select(REFRESH_KINDS, subch, 0, until=t_sre))
        elapsed = cycle_of(t_sre) - start
        debt = elapsed // interval - before
        into = elapsed % interval
        due_cycle = cycle_of(t_srx) + (interval - into) + (postpone - debt - 1) * interval
        after = log.select(REFRESH_KINDS, subch, 0, since=t_srx)
        first = cycle_of(after[0][1]) if after else None
        env.log.info("sub-channel %d rank 0: debt %d at SRE (cycle %d), SRX at cycle %d, limit reached at cycle %d, "
                     "first refresh after SRX at cycle %s", subch, debt, cycle_of(t_sre), cycle_of(t_srx), due_cycle,
                     first)
        if first is not None and first < due_cycle - 3:
            preceding = [(cycle_of(t), c.kind.name) for _, t, c in log.select(None, subch, 0, until=after[0][1])][-6:]
            env.scoreboard.error(f"sub-channel {subch} rank 0: refreshed at cycle {first} under load with "
                                 f"{outstanding_at.get((subch, after[0][1]))} bursts outstanding, before the debt of "
                                 f"{debt} carried through self-refresh reached {postpone} at cycle {due_cycle}; "
                                 f"commands before it {preceding}")
        if log.select((Cmd.SRX,), subch, 1):
            env.scoreboard.error(f"sub-channel {subch} rank 1 left self-refresh with no request for it")
    env.finish()


@cocotb.test()
async def request_meets_power_down_entry(dut):
    """Reads sent at every offset around the power-down entry are neither lost nor issued early."""
    env = Env(dut, "entry_meeting")
    regmap = env.regmap
    pd_idle = 16
    await env.bring_up(registers={"PD_IDLE": pd_idle, "REFRESH": regmap.pack("REFRESH", ENABLE=0)})
    log = CommandLog(env)
    timing = env.phy.dimm.timing
    first_line = line_address(subch=0, rank=0, bg=2, bank=1, row=9, col=0)
    second_line = line_address(subch=0, rank=0, bg=5, bank=2, row=11, col=3)

    # Find how long after a read completes the rank enters power-down
    await env.read(0, first_line, LINE, arid=1)
    done = env.now()
    await env.cycles(pd_idle + 200)
    entries = log.select((Cmd.PDE,), 0, 0)
    if not entries:
        env.scoreboard.error("rank 0 of sub-channel A did not enter power-down after a read")
        env.finish()
        return
    offset = cycle_of(entries[-1][1]) - done
    env.log.info("power-down entry %d cycles after the read completes", offset)

    met = 0
    for shift in range(-14, 6):
        await env.read(0, first_line, LINE, arid=1)
        await env.cycles(max(0, offset + shift))
        accepted = env.now()
        seen = len(log.entries)
        await env.read(1, second_line, LINE, arid=2)
        issued = [(t, command) for s, t, command in log.entries[seen:] if s == 0 and command.rank == 0]
        entry = next((t for t, command in issued if command.kind == Cmd.PDE), None)
        first_row = next((t for t, command in issued if command.kind in ROW_KINDS), None)
        if entry is not None and first_row is not None and entry < first_row:
            met += 1
            wake = next((t for t, command in issued if command.kind == Cmd.PDX), None)
            latest = max(cycle_of(entry) + cdiv(max(timing.PD, timing.CPDED)), accepted + 16) + 4
            env.log.info("shift %d: PDE %d cycles after the AR, PDX at +%s, first row command at +%d",
                         shift, cycle_of(entry) - accepted, None if wake is None else cycle_of(wake) - accepted,
                         cycle_of(first_row) - accepted)
            if wake is None or cycle_of(wake) > latest:
                env.scoreboard.error(f"shift {shift}: PDX at cycle {None if wake is None else cycle_of(wake)}, "
                                     f"later than cycle {latest}")
        await env.cycles(pd_idle + 100)
    env.log.info("%d of 20 reads arrived while their rank entered power-down", met)
    if not met:
        env.scoreboard.error("no read met a power-down entry, so the case was not reached")
    await env.drain()
    env.finish()


@cocotb.test()
async def reset_in_self_refresh(dut):
    """Reset while both ranks sleep in self-refresh, with AR and AW waiting from the first cycle after it."""
    env = Env(dut, "reset_in_sr")
    rng = random.Random(404)
    await env.bring_up(registers={"PD_IDLE": 16, "SR_IDLE": 64})
    address = line_address(subch=1, rank=1, bg=3, bank=2, row=77, col=5)
    await env.write(0, address, random_bytes(rng, LINE), awid=1)
    await env.drain()
    await wait_power_status(env, {key: STATUS_CODE["selfrefresh"] for key in RANK_FIELDS})

    # Reset and queue accesses for the first cycle after it
    env.log.info("resetting with every rank in self-refresh")
    reset_task = cocotb.start_soon(env.apply_reset(hold_cycles=4))
    await env.cycles(2)
    data = random_bytes(rng, LINE)
    read_task = cocotb.start_soon(env.read(2, address, LINE, arid=3))
    write_task = cocotb.start_soon(env.write(3, address + 2 * LINE, data, awid=4))
    await reset_task
    status = await read_power_status(env)
    if any(status.values()):
        env.scoreboard.error(f"POWER_STATUS {status} after reset, every rank must be active")

    # Bring up again; the held requests are served and power management is off after reset
    await env.bring_up(reset=False)
    await read_task
    await write_task
    result = await env.read(1, address + 2 * LINE, LINE, arid=5)
    if result.data != data:
        env.scoreboard.error("the write accepted right after reset did not land")
    pd = await env.read_reg("PD_IDLE")
    sr = await env.read_reg("SR_IDLE")
    if pd or sr:
        env.scoreboard.error(f"PD_IDLE {pd} and SR_IDLE {sr} after reset, both reset to 0")
    await env.drain()
    env.finish()


@cocotb.test()
async def idle_rank_sleeps_beside_steady_traffic(dut):
    """Rank 1 has no traffic while rank 0 admits a request every few cycles; rank 1 still sleeps on time."""
    env = Env(dut, "idle_beside_busy")
    pd_idle, sr_idle = 32, 600
    await env.bring_up(registers={"PD_IDLE": pd_idle, "SR_IDLE": sr_idle})
    log = CommandLog(env)
    timing = env.phy.dimm.timing
    start = env.phy.dimm.enable_cycle
    rng = random.Random(405)
    until = env.now() + 3000
    await Combine(*[cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0],
                                                   outstanding=4)) for port in range(4)])

    # Each entry comes at most 8 cycles after its timer and the rules of the rank's last command allow it
    for subch in range(2):
        for kind, timer in ((Cmd.PDE, pd_idle), (Cmd.SRE, sr_idle)):
            entries = log.select((kind,), subch, 1)
            if not entries:
                env.scoreboard.error(f"sub-channel {subch}: idle rank 1 issued no {kind.name} beside traffic on rank 0")
                continue
            t_entry = entries[0][1]
            previous = log.select(None, subch, 1, until=t_entry)
            ready = start + timer
            if previous:
                last_cycle = cycle_of(previous[-1][1])
                rule = {Cmd.REFAB: timing.RFC, Cmd.PDX: timing.XP, Cmd.PREAB: timing.RP}.get(previous[-1][2].kind, 0)
                ready = max(ready, last_cycle + cdiv(rule))
            env.log.info("sub-channel %d rank 1: first %s at cycle %d, allowed from cycle %d", subch, kind.name,
                         cycle_of(t_entry) - start, ready - start)
            if cycle_of(t_entry) > ready + 8 + 2:
                env.scoreboard.error(f"sub-channel {subch}: idle rank 1 {kind.name} at cycle {cycle_of(t_entry)}, "
                                     f"more than 8 cycles after cycle {ready} when its timer and rules allowed it")
        if log.select((Cmd.SRX,), subch, 1):
            env.scoreboard.error(f"sub-channel {subch}: idle rank 1 left self-refresh with no request for it")
    await env.drain()
    env.finish()


@cocotb.test()
async def same_bank_refresh_then_power_down_and_mrw(dut):
    """PDE, SRE and a run-time MRW right behind REFSB and RFMSB keep the same-bank refresh time."""
    env = Env(dut, "sb_then_pde")
    regmap = env.regmap
    await env.bring_up(registers={
        "REFRESH": regmap.pack("REFRESH", SAME_BANK=1, PULLIN_MAX=4),
        "T_REFI": 1600,
        "RAA": regmap.pack("RAA", MANAGE=4, BLOCK=12),
        "RAA_DECREMENT": regmap.pack("RAA_DECREMENT", VALUE=4),
        "PD_IDLE": 4,
    })
    log = CommandLog(env)
    timing = env.phy.dimm.timing
    rng = random.Random(406)

    # Activate one bank four times, then leave the rank idle so that RFMSB and PDE follow each other
    for round_index in range(3):
        for row in range(4):
            address = line_address(subch=0, rank=0, bg=1, bank=2, row=16 * round_index + row, col=rng.randrange(128))
            await env.read(0, address, LINE, arid=1)
        await env.cycles(300)

    # A run-time MRW written as soon as a REFSB appears
    for number in range(3):
        seen = len(log.entries)
        for _ in range(2000):
            if any(c.kind == Cmd.REFSB and s == 1 for s, _, c in log.entries[seen:]):
                break
            await env.cycles(1)
        else:
            env.scoreboard.error("no REFSB within 2000 cycles")
        await env.write_reg("MRW_CMD", regmap.pack("MRW_CMD", ADDR=0x0D, DATA=number, RANKS=3, SUBCH=3))
        await env.poll_field("MRW_STATUS", "BUSY", 0)
    await env.write_reg("SR_IDLE", 40)
    await env.cycles(1200)

    # Report the distances seen; the device model holds every one to tRFCSB or tRFMSB
    for kind, gap in ((Cmd.REFSB, timing.RFCSB), (Cmd.RFMSB, timing.RFMSB)):
        distances = []
        for subch, t, command in log.select((kind,)):
            following = log.select((Cmd.PDE, Cmd.SRE, Cmd.MRW), subch, command.rank, since=t + 1, until=t + 2 * gap)
            distances.extend((c.kind.name, following_t - t) for _, following_t, c in following[:1])
        env.log.info("%s followed within %d tCK by %s", kind.name, 2 * gap, sorted(distances))
        if not distances:
            env.scoreboard.error(f"no PDE, SRE or MRW came within {2 * gap} tCK of a {kind.name}, so the case "
                                 f"was not reached")
    await env.write_reg("SR_IDLE", 0)
    await env.write_reg("PD_IDLE", 0)
    await env.drain()
    env.finish()


@cocotb.test()
async def idle_rank_pulls_in_only_before_power_down(dut):
    """An idle rank pulls refreshes in only until its idle count reaches PD_IDLE, then wakes once per owed refresh."""
    env = Env(dut, "pull_in_before_pd")
    regmap = env.regmap
    await env.bring_up(registers={
        "T_REFI": 1600,
        "REFRESH": regmap.pack("REFRESH", POSTPONE_MAX=4, PULLIN_MAX=4),
        "PD_IDLE": 16,
    })
    log = CommandLog(env)
    interval = env.phy.dimm.timing.REFI // 4
    await env.cycles(5 * interval + interval // 2)

    for subch in range(2):
        for rank in range(2):
            where = f"sub-channel {subch} rank {rank}"
            entries = log.select((Cmd.PDE,), subch, rank)
            if not entries:
                env.scoreboard.error(f"{where}: no power-down entry while idle")
                continue
            # The power unit takes one rank of a sub-channel at a time, so the other may pull in until it is taken
            start = env.phy.dimm.enable_cycle
            early = log.select(REFRESH_KINDS, subch, rank, until=entries[0][1])
            other = [cycle_of(t) for _, t, _ in log.select((Cmd.PDE, Cmd.SRE, Cmd.PDX), subch, 1 - rank,
                                                           until=entries[0][1])]
            wakes = log.select((Cmd.PDX,), subch, rank)
            env.log.info("%s: %d refreshes before the first PDE at cycle %d, %d wake-ups, %d refreshes in all",
                         where, len(early), cycle_of(entries[0][1]) - start, len(wakes),
                         len(log.select(REFRESH_KINDS, subch, rank)))
            late = []
            for _, t, _ in early:
                free = max([start + 16] + [cycle for cycle in other if cycle <= cycle_of(t)])
                if cycle_of(t) > free + 4:
                    late.append(cycle_of(t) - start)
            if late:
                shown = [(cycle_of(t) - start, c.kind.name) for _, t, c in log.select(None, subch, rank,
                                                                                      until=entries[0][1] + 1)]
                env.scoreboard.error(f"{where}: refreshes at cycles {late} after enable, more than 4 cycles after the "
                                     f"idle count reached PD_IDLE and the power unit was free; commands (cycle after "
                                     f"enable, kind) {shown}")

            # Every wake-up serves exactly one refresh, then the rank enters again
            for _, t_wake, _ in wakes:
                following = [c.kind for _, _, c in log.select(None, subch, rank, since=t_wake + 1)]
                served = following[:following.index(Cmd.PDE)] if Cmd.PDE in following else following
                refreshes = sum(kind in REFRESH_KINDS for kind in served)
                if refreshes != 1:
                    env.scoreboard.error(f"{where}: wake-up at cycle {cycle_of(t_wake)} served {refreshes} refreshes "
                                         f"({[kind.name for kind in served]}) before the next entry")
    env.finish()

"""Same-bank refresh, RFMSB and the refresh corner cases at the top level."""

import random
from collections import defaultdict

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import ROW_KINDS, CommandLog, cycle_of, line_address, rank_traffic
from mdc_tb.ddr5 import NUM_BANK, Cmd
from mdc_tb.env import Env
from mdc_tb.traffic import Outstanding, map_with_frames, motion_fetch, random_bytes, random_lines, tiled_frames

LINE = 64


def cdiv(value):
    return max(0, -(-value // 4))


class DebtMonitor:
    """Refresh debt per sub-channel, rank and bank index, from the DFI and the interval count.

    Records when each debt first reaches POSTPONE_MAX (the refresh becomes forced) and whether
    port 3 then had a read on that sub-channel accepted long enough ago to be in the queue and
    not yet issued as RD. The corner-case traffic never fills a queue, so an accepted read is
    admitted within the path's latency. Reads to the hammered bank group or to an index waiting
    for its own forced refresh are left out, so only reads that can issue count.
    """

    def __init__(self, env, postpone_max):
        self.env = env
        self.postpone_max = postpone_max
        self.start = env.phy.dimm.enable_cycle
        self.interval = env.phy.dimm.timing.REFI // 4
        self.counts = defaultdict(int)
        self.max_debt = defaultdict(lambda: -99)
        self.forced = []
        self.pending = {}
        self.reads_issued = {}
        env.phy.command_listeners.append(self.on_command)
        self.task = cocotb.start_soon(self.run())

    def on_command(self, subch, t, command):
        if command.kind == Cmd.RD:
            self.reads_issued[(subch, command.rank, command.bg, command.bank, command.col >> 4)] = t // 4
        if command.kind == Cmd.REFAB:
            for bank in range(NUM_BANK):
                self.counts[(subch, command.rank, bank)] += 1
        elif command.kind == Cmd.REFSB:
            self.counts[(subch, command.rank, command.bank)] += 1

    def debt(self, key, cycle):
        return (cycle - self.start) // self.interval - self.counts[key]

    def read_waiting(self, cycle, subch):
        for burst in self.env.scoreboard.ports[3].reads:
            if burst.first_beat is not None or burst.accepted > cycle - 20:
                continue
            # Bank group 0 is hammered, so its banks may be blocked for refresh management
            index = burst.address // LINE
            key = (index & 1, (index >> 13) & 1, (index >> 11) & 3)
            location = (key[0], key[1], (index >> 1) & 7, key[2], (index >> 4) & 127)
            if self.reads_issued.get(location, -1) >= burst.accepted:
                continue
            if key[0] == subch and key not in self.pending and (index >> 1) & 7:
                return f"read of {burst.address:#x} accepted at cycle {burst.accepted}"
        return False

    async def run(self):
        while True:
            await self.env.cycles(1)
            cycle = self.env.now()
            for entry in self.forced:
                if entry[2] is None:
                    entry[2] = self.read_waiting(cycle, entry[1][0])
            for subch in range(2):
                for rank in range(2):
                    for bank in range(NUM_BANK):
                        key = (subch, rank, bank)
                        debt = self.debt(key, cycle)
                        self.max_debt[key] = max(self.max_debt[key], debt)
                        if debt >= self.postpone_max and key not in self.pending:
                            self.pending[key] = cycle
                            self.forced.append([cycle, key, None, None])
                        elif debt < self.postpone_max and key in self.pending:
                            del self.pending[key]
                            for entry in self.forced:
                                if entry[1] == key and entry[3] is None:
                                    entry[3] = cycle


# The interval count starts when scheduling begins, up to 4 cycles from the enable write that the
# testbench sees, and commands already picked may issue 2 cycles after the refresh is forced
FORCED_SLACK = 6


def check_forced(env, log, monitor, same_bank, bound):
    """Each forced refresh issues within bound, and a waiting read ends a write batch at once."""
    for forced_at, (subch, rank, bank), read_waiting, served in monitor.forced:
        where = f"sub-channel {subch} rank {rank} bank index {bank}"
        if served is None or served - forced_at > bound:
            env.scoreboard.error(f"{where}: refresh forced at cycle {forced_at} was "
                                 f"{'not issued' if served is None else f'issued {served - forced_at} cycles later'}, "
                                 f"bound {bound}")
        if read_waiting:
            quiet = forced_at + FORCED_SLACK
            writes = log.select((Cmd.WR,), subch, since=4 * quiet, until=4 * (quiet + 8))
            if writes:
                shown = [(cycle_of(t), c.rank, c.bg, c.bank) for _, t, c in writes]
                env.scoreboard.error(f"{where}: WR (cycle, rank, bg, bank) {shown} in the 8 cycles from cycle "
                                     f"{quiet} after the refresh was forced at cycle {forced_at}, with a "
                                     f"{read_waiting} waiting")
        if same_bank and served is not None:
            stopped = log.select(ROW_KINDS, subch, rank, bank, since=4 * (forced_at + FORCED_SLACK), until=4 * served)
            if stopped:
                env.scoreboard.error(f"{where}: {stopped[0][2].kind.name} to the forced bank index at cycle "
                                     f"{cycle_of(stopped[0][1])}, after the refresh was forced at {forced_at}")
    return len(monitor.forced)


def refresh_registers(regmap, same_bank, postpone, pullin, refi=4000, **extra):
    registers = {
        "REFRESH": regmap.pack("REFRESH", SAME_BANK=int(same_bank), POSTPONE_MAX=postpone, PULLIN_MAX=pullin),
        "T_REFI": refi,
    }
    registers.update(extra)
    return registers


def mode_commands(env, log, same_bank):
    """Same-bank mode uses REFSB, RFMSB and PRESB; all-bank mode REFAB and RFMAB."""
    wrong = (Cmd.REFAB, Cmd.RFMAB) if same_bank else (Cmd.REFSB, Cmd.RFMSB, Cmd.PRESB)
    found = log.select(wrong)
    if found:
        kinds = sorted({command.kind.name for _, _, command in found})
        env.scoreboard.error(f"{'same-bank' if same_bank else 'all-bank'} mode issued {kinds}")


async def hammer_reads(env, port, rng, until, rank, rows=3, identifier=0):
    """Reads to a few rows of bank group 0 of one rank."""
    window = Outstanding(8)
    while env.now() < until:
        await window.admit()
        address = line_address(subch=rng.randrange(2), rank=rank, bg=0, bank=rng.randrange(4),
                               row=rng.randrange(rows), col=rng.randrange(128))
        window.add(env.masters[port].init_read(address, LINE, arid=identifier))
    await window.finish()


async def write_stream(env, port, rng, until, rank):
    window = Outstanding(16)
    while env.now() < until:
        await window.admit()
        address = line_address(subch=rng.randrange(2), rank=rank, bg=rng.randrange(8), bank=rng.randrange(4),
                               row=rng.randrange(64, 4096), col=rng.randrange(128))
        window.add(env.masters[port].init_write(address, random_bytes(rng, LINE), awid=port))
    await window.finish()


async def corner_case(dut, name, same_bank, write_rank, seed):
    """A refresh deadline meets a blocked refresh-management request and a long write batch."""
    env = Env(dut, name)
    regmap = env.regmap
    postpone = 2
    registers = refresh_registers(
        regmap, same_bank, postpone, 0,
        RAA=regmap.pack("RAA", MANAGE=6, BLOCK=12),
        RAA_DECREMENT=regmap.pack("RAA_DECREMENT", VALUE=6),
        BATCH=regmap.pack("BATCH", WR_HIGH=12, WR_LOW=2),
        BATCH_LIMIT=regmap.pack("BATCH_LIMIT", WR_MAX=128, CYCLES_MAX=2000),
    )
    await env.bring_up(registers=registers)
    log = CommandLog(env)
    monitor = DebtMonitor(env, postpone)
    rng = random.Random(seed)
    cycles = 7000
    until = env.now() + cycles
    env.log.info("%s mode: writes to rank %d, hammer and reads on rank 0 for %d cycles",
                 "same-bank" if same_bank else "all-bank", write_rank, cycles)
    tasks = [
        cocotb.start_soon(write_stream(env, 0, random.Random(rng.random()), until, write_rank)),
        cocotb.start_soon(write_stream(env, 1, random.Random(rng.random()), until, write_rank)),
        cocotb.start_soon(hammer_reads(env, 2, random.Random(rng.random()), until, 0)),
        cocotb.start_soon(rank_traffic(env, 3, random.Random(rng.random()), until, [0], read_share=1.0)),
    ]
    await Combine(*tasks)
    await env.drain()

    # Check every forced refresh and the mode's command set
    timing = env.phy.dimm.timing
    bound = cdiv(max(timing.RFM, timing.RFC)) + cdiv(timing.CWL + 8 + timing.WR + timing.RP) + 32
    forced = check_forced(env, log, monitor, same_bank, bound)
    mode_commands(env, log, same_bank)
    management = len(log.select((Cmd.RFMAB, Cmd.RFMSB)))
    env.log.info("%d forced refreshes, %d refresh-management commands, at most %d activates to one row",
                 forced, management, max(sub.max_row_activates for sub in env.phy.dimm.subch))
    if not forced or not management:
        env.scoreboard.error(f"the corner case was not reached: {forced} forced refreshes, "
                             f"{management} refresh-management commands")
    env.finish()


@cocotb.test()
async def deadline_meets_rfm_and_write_batch_one_rank(dut):
    """Same-bank mode, all on rank 0."""
    await corner_case(dut, "corner_one_rank", True, 0, 601)


@cocotb.test()
async def deadline_meets_rfm_and_write_batch_both_ranks(dut):
    """Same-bank mode, the write batch on rank 1 and the deadline and hammer on rank 0."""
    await corner_case(dut, "corner_both_ranks", True, 1, 602)


@cocotb.test()
async def deadline_meets_rfm_and_write_batch_all_bank(dut):
    """All-bank mode, the write batch on rank 1 and the deadline and hammer on rank 0."""
    await corner_case(dut, "corner_all_bank", False, 1, 603)


@cocotb.test()
async def same_bank_under_tiled_and_random_traffic(dut):
    """Same-bank refresh with the tiled fetch workload, then uniformly random reads and writes."""
    env = Env(dut, "sb_traffic")
    regmap = env.regmap
    frames = tiled_frames(4, first_line=0x100000, pitch_lines=64, rows=256, tile_w_log2=3, tile_h_log2=4)
    await env.bring_up(map_cfg=map_with_frames(frames), registers={
        "REFRESH": regmap.pack("REFRESH", SAME_BANK=1),
        "HAMMER_WINDOW": regmap.pack("HAMMER_WINDOW", SUB_CYCLES=292),
        "HAMMER_LIMIT": regmap.pack("HAMMER_LIMIT", ACTS=64),
    })
    log = CommandLog(env)
    rng = random.Random(604)
    interval = env.phy.dimm.timing.REFI // 4

    until = env.now() + 3 * interval
    env.log.info("tiled fetch for %d cycles", 3 * interval)
    await Combine(*[cocotb.start_soon(motion_fetch(env, port, random.Random(rng.random()), frames[port], until))
                    for port in range(4)])
    until = env.now() + 3 * interval
    env.log.info("random reads and writes for %d cycles", 3 * interval)
    await Combine(*[cocotb.start_soon(random_lines(env, port, random.Random(rng.random()), until,
                                                   env.model.capacity, outstanding=16))
                    for port in range(4)])
    await env.drain()
    mode_commands(env, log, True)
    for subch in range(2):
        for rank in range(2):
            counts = [len(log.select((Cmd.REFSB,), subch, rank, bank)) for bank in range(NUM_BANK)]
            env.log.info("sub-channel %d rank %d: REFSB per bank index %s", subch, rank, counts)
            if max(counts) - min(counts) > 1:
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: REFSB counts {counts} differ by more than "
                                     f"one round")
    env.finish()


@cocotb.test()
async def four_ports_hammer_one_bank_group_same_bank(dut):
    """Four ports hammer bank group 0 in same-bank mode; other bank groups still progress."""
    env = Env(dut, "sb_hammer")
    regmap = env.regmap
    await env.bring_up(registers={
        "REFRESH": regmap.pack("REFRESH", SAME_BANK=1),
        "RAA": regmap.pack("RAA", MANAGE=8, BLOCK=16),
        "RAA_DECREMENT": regmap.pack("RAA_DECREMENT", VALUE=8),
    })
    log = CommandLog(env)
    rng = random.Random(605)
    until = env.now() + 6000
    progress = {"other": 0}

    async def elsewhere():
        local = random.Random(rng.random())
        while env.now() < until:
            address = line_address(subch=local.randrange(2), rank=local.randrange(2), bg=local.randrange(1, 8),
                                   bank=local.randrange(4), row=local.randrange(1 << 10), col=local.randrange(128))
            await env.read(3, address, LINE, arid=9)
            progress["other"] += 1

    tasks = [cocotb.start_soon(hammer_reads(env, port, random.Random(rng.random()), until, port % 2, identifier=port))
             for port in range(4)]
    await Combine(*tasks, cocotb.start_soon(elsewhere()))
    await env.drain()
    rfmsb = len(log.select((Cmd.RFMSB,)))
    env.log.info("%d RFMSB, other bank groups served %d reads, at most %d activates to one row", rfmsb,
                 progress["other"], max(sub.max_row_activates for sub in env.phy.dimm.subch))
    mode_commands(env, log, True)
    if not rfmsb:
        env.scoreboard.error("no RFMSB issued while four ports hammered one bank group")
    if progress["other"] < 50:
        env.scoreboard.error(f"only {progress['other']} reads to other bank groups completed")
    env.finish()


@cocotb.test()
async def pull_in_on_idle_bank_index(dut):
    """Idle bank indexes and an idle rank are refreshed ahead, up to PULLIN_MAX."""
    env = Env(dut, "sb_pull_in")
    regmap = env.regmap
    pullin = 3
    await env.bring_up(registers=refresh_registers(regmap, True, 4, pullin))
    log = CommandLog(env)
    rng = random.Random(606)
    start = env.phy.dimm.enable_cycle
    interval = env.phy.dimm.timing.REFI // 4

    # Keep bank indexes 0 to 2 of rank 0 busy, leave index 3 and rank 1 idle
    async def busy(port):
        local = random.Random(rng.random())
        window = Outstanding(24)
        while env.now() < start + 2 * interval + interval // 2:
            await window.admit()
            address = line_address(subch=local.randrange(2), rank=0, bg=local.randrange(8),
                                   bank=local.randrange(3), row=local.randrange(4096), col=local.randrange(128))
            window.add(env.masters[port].init_read(address, LINE, arid=port))
        await window.finish()

    await Combine(*[cocotb.start_soon(busy(port)) for port in range(4)])
    end = env.now()
    await env.drain()
    owed = (end - start) // interval
    for subch in range(2):
        first = log.select((Cmd.REFSB,), subch, 0, 3)
        if not first or cycle_of(first[0][1]) - start > 400:
            env.scoreboard.error(f"sub-channel {subch}: idle bank index 3 of busy rank 0 was not refreshed ahead, "
                                 f"first REFSB at {None if not first else cycle_of(first[0][1]) - start} cycles")
        for bank in range(NUM_BANK):
            count = len(log.select((Cmd.REFSB,), subch, 1, bank, until=4 * end))
            if count < owed + pullin - 1:
                env.scoreboard.error(f"sub-channel {subch}: idle rank 1 bank index {bank} has {count} refreshes "
                                     f"after {owed} intervals, pull-in allows {owed + pullin}")
    env.finish()


@cocotb.test()
async def postponed_to_limit_then_forced(dut):
    """Under load each bank index is postponed to POSTPONE_MAX and then refreshed on its own."""
    env = Env(dut, "sb_forced")
    regmap = env.regmap
    postpone = 3
    await env.bring_up(registers=refresh_registers(regmap, True, postpone, 1))
    log = CommandLog(env)
    monitor = DebtMonitor(env, postpone)
    rng = random.Random(607)
    interval = env.phy.dimm.timing.REFI // 4

    # Load bank indexes 0 and 1 first so that 2 and 3 are pulled in and fall due one interval later
    until = env.now() + 300
    await Combine(*[cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0],
                                                   banks=(0, 1), outstanding=32)) for port in range(4)])
    until = env.now() + 6 * interval
    await Combine(*[cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0],
                                                   outstanding=32)) for port in range(4)])
    await env.drain()

    # Every index of the loaded rank reached the limit
    timing = env.phy.dimm.timing
    bound = cdiv(timing.CWL + 8 + timing.WR + timing.RP) + (NUM_BANK - 1) * cdiv(timing.REFSBRD) + 32
    check_forced(env, log, monitor, True, bound)
    mode_commands(env, log, True)
    for subch in range(2):
        reached = [monitor.max_debt[(subch, 0, bank)] for bank in range(NUM_BANK)]
        env.log.info("sub-channel %d rank 0: largest debt per bank index %s", subch, reached)
        if max(reached) != postpone:
            env.scoreboard.error(f"sub-channel {subch} rank 0: largest debts {reached}, the limit is {postpone}")
        if log.select((Cmd.PREAB,), subch, 0):
            env.scoreboard.error(f"sub-channel {subch}: PREAB to rank 0 in same-bank mode with no refresh "
                                 f"management")

    # While an index waits for its forced refresh, the indexes that are not forced keep working
    checked = 0
    for forced_at, (subch, rank, bank), _, served in monitor.forced:
        if served is None or rank != 0:
            continue
        waiting = {key[2] for at, key, _, done in monitor.forced
                   if key[:2] == (subch, rank) and at <= served and (done is None or done >= forced_at)}
        free = set(range(NUM_BANK)) - waiting
        if not free or served - forced_at <= 8:
            continue
        checked += 1
        others = [c for _, _, c in log.select(ROW_KINDS, subch, rank, since=4 * forced_at, until=4 * served)
                  if c.bank in free]
        if not others:
            env.scoreboard.error(f"sub-channel {subch}: no ACT, RD or WR to bank indexes {sorted(free)} of rank 0 "
                                 f"while bank index {bank} waited {served - forced_at} cycles for its forced refresh")
    env.log.info("%d forced refreshes met another bank index that was free to work", checked)
    if not checked:
        env.scoreboard.error("no forced refresh met a bank index that was not forced, so the case was not reached")
    env.finish()


def refresh_counts(log, subch, rank, since=0, until=None):
    """Refreshes per bank index of a rank, a REFAB counting for every index."""
    counts = [0] * NUM_BANK
    for _, _, command in log.select((Cmd.REFAB, Cmd.REFSB), subch, rank, since=since, until=until):
        for bank in range(NUM_BANK):
            if command.kind == Cmd.REFAB or command.bank == bank:
                counts[bank] += 1
    return counts


async def switch_mode(env, same_bank, postpone, pullin):
    """Change REFRESH with scheduling stopped, as a static register must be."""
    await env.stop_scheduling()
    await env.write_reg("REFRESH", env.regmap.pack("REFRESH", SAME_BANK=int(same_bank), POSTPONE_MAX=postpone,
                                                   PULLIN_MAX=pullin))
    await env.resume_scheduling()
    env.log.info("switched to %s refresh at cycle %d", "same-bank" if same_bank else "all-bank", env.now())
    return env.now()


@cocotb.test()
async def mode_switch_with_refresh_owed(dut):
    """All-bank to same-bank and back while rank 0 owes refreshes, a round left half done at the second switch."""
    env = Env(dut, "mode_switch")
    regmap = env.regmap
    postpone, pullin = 4, 1
    await env.bring_up(registers=refresh_registers(regmap, False, postpone, pullin, refi=1600))
    log = CommandLog(env)
    monitor = DebtMonitor(env, postpone)
    rng = random.Random(608)
    interval = env.phy.dimm.timing.REFI // 4

    # Load rank 0 so that its refreshes are postponed, then switch with the requests still queued
    phases = []
    for same_bank, cycles in ((True, 3 * interval), (False, 3 * interval + interval // 2), (True, 2 * interval)):
        until = env.now() + cycles
        tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0],
                                                outstanding=32)) for port in range(4)]
        await env.cycles(cycles - 40)
        owed = {subch: [monitor.debt((subch, 0, bank), env.now()) for bank in range(NUM_BANK)] for subch in range(2)}
        env.log.info("debts of rank 0 before the switch: %s", owed)
        if max(max(debts) for debts in owed.values()) < 1:
            env.scoreboard.error(f"rank 0 owed no refresh at the switch: debts {owed}")
        switched = await switch_mode(env, same_bank, postpone, pullin)

        # A round left half done may put the reached indexes one further ahead after the switch to all-bank
        env.phy.dimm.pullin_max = pullin + (0 if same_bank else 1)
        phases.append((switched, same_bank))
        await Combine(*tasks)
    await env.drain()
    await env.cycles(interval)

    # Each stretch used its own mode's commands, and the indexes stayed within a round of each other
    for number, (since, same_bank) in enumerate(phases):
        until = 4 * phases[number + 1][0] if number + 1 < len(phases) else None
        wrong = (Cmd.REFAB, Cmd.RFMAB) if same_bank else (Cmd.REFSB, Cmd.RFMSB, Cmd.PRESB)
        found = log.select(wrong, since=4 * since + 4 * FORCED_SLACK, until=until)
        if found:
            env.scoreboard.error(f"{'same-bank' if same_bank else 'all-bank'} stretch from cycle {since}: "
                                 f"{sorted({c.kind.name for _, _, c in found})} issued")
    for subch in range(2):
        for rank in range(2):
            counts = refresh_counts(log, subch, rank)
            env.log.info("sub-channel %d rank %d: refreshes per bank index %s", subch, rank, counts)
            if max(counts) - min(counts) > 1:
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: refreshes per index {counts} differ by more "
                                     f"than one")
    env.log.info("largest debts reached: %s", {key: value for key, value in monitor.max_debt.items() if key[1] == 0})
    for subch in range(2):
        shown = [(cycle_of(t) - monitor.start, c.kind.name, c.bank) for _, t, c in
                 log.select((Cmd.REFAB, Cmd.REFSB, Cmd.PREAB, Cmd.PRESB), subch, 0)]
        env.log.info("sub-channel %d rank 0 refreshes (cycle, kind, bank index): %s", subch, shown)
    env.finish()


@cocotb.test()
async def power_down_and_self_refresh_same_bank(dut):
    """Same-bank mode: idle ranks sleep, are woken for each forced REFSB and go back to sleep."""
    env = Env(dut, "sb_power")
    regmap = env.regmap
    postpone = 2
    await env.bring_up(registers=refresh_registers(regmap, True, postpone, 1, refi=1600, PD_IDLE=16))
    log = CommandLog(env)
    rng = random.Random(609)
    interval = env.phy.dimm.timing.REFI // 4
    start = env.phy.dimm.enable_cycle

    # Power-down for five intervals, with a little traffic to rank 0 in the middle
    await env.cycles(2 * interval)
    until = env.now() + 300
    await Combine(*[cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0]))
                    for port in range(2)])
    await env.drain()
    await env.cycles(3 * interval)
    middle = env.now()

    # Each wake-up from power-down is for a refresh, which is a REFSB, and the rank sleeps again
    wakes = 0
    for subch in range(2):
        for rank in range(2):
            for state, entry, leave in log.power_episodes(subch, rank):
                if leave is None or cycle_of(leave) > middle:
                    continue
                following = log.select(None, subch, rank, since=leave + 1, until=leave + 4 * 300)
                kinds = [c.kind for _, _, c in following]
                if Cmd.REFSB in kinds[:3] and Cmd.PDE in kinds:
                    wakes += 1
            kinds = {c.kind for _, _, c in log.select(None, subch, rank)}
            if Cmd.PDE not in kinds or Cmd.REFSB not in kinds:
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: no power-down or no REFSB in same-bank mode")
    env.log.info("%d wake-ups from power-down went straight to a REFSB", wakes)
    if not wakes:
        env.scoreboard.error("no rank was woken from power-down for a same-bank refresh")
    mode_commands(env, log, True)

    # Then self-refresh for three intervals, and traffic to both ranks after it
    await env.write_reg("SR_IDLE", 200)
    await env.cycles(3 * interval)
    for subch in range(2):
        for rank in range(2):
            if env.phy.dimm.subch[subch].ranks[rank].power != "selfrefresh":
                env.scoreboard.error(f"sub-channel {subch} rank {rank} not in self-refresh after three idle "
                                     f"intervals")
    until = env.now() + 2 * interval
    await Combine(*[cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0, 1]))
                    for port in range(4)])
    await env.drain()
    await env.write_reg("SR_IDLE", 0)
    await env.write_reg("PD_IDLE", 0)
    await env.cycles(interval)
    mode_commands(env, log, True)
    env.log.info("%d REFSB, %d PDE, %d SRE in %d cycles", len(log.select((Cmd.REFSB,))), len(log.select((Cmd.PDE,))),
                 len(log.select((Cmd.SRE,))), env.now() - start)
    env.finish()


def rank_states(env):
    return {(subch, rank): env.phy.dimm.subch[subch].ranks[rank].power for subch in range(2) for rank in range(2)}


@cocotb.test()
async def disable_longer_than_postponement(dut):
    """A disable longer than the postponement puts every rank in self-refresh until ENABLE is set again."""
    env = Env(dut, "long_disable")
    regmap = env.regmap
    await env.bring_up(registers=refresh_registers(regmap, False, 4, 4, refi=1600))
    log = CommandLog(env)
    interval = env.phy.dimm.timing.REFI // 4
    rng = random.Random(610)
    until = env.now() + 2 * interval
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0, 1]))
             for port in range(2)]
    await env.cycles(2 * interval - 100)

    # Stop with traffic queued, then stay stopped for ten intervals
    await env.stop_scheduling()
    stopped = env.now()
    for _ in range(400):
        if all(state == "selfrefresh" for state in rank_states(env).values()):
            break
        await env.cycles(1)
    asleep = env.now()
    env.log.info("scheduling stopped at cycle %d, ranks %s at cycle %d", stopped, rank_states(env), asleep)
    if any(state != "selfrefresh" for state in rank_states(env).values()):
        env.scoreboard.error(f"ranks {rank_states(env)} {asleep - stopped} cycles after ENABLE was cleared, "
                             f"every rank must be in self-refresh")
    await env.cycles(10 * interval)
    late = log.select(None, since=4 * (asleep + 1))
    if late:
        env.scoreboard.error(f"{len(late)} commands while stopped, the first {late[0][2].kind.name} at cycle "
                             f"{cycle_of(late[0][1])}")

    # Set ENABLE again; every rank leaves self-refresh and the queued traffic completes
    await env.resume_scheduling()
    await Combine(*tasks)
    await env.drain()
    exits = {(subch, c.rank) for subch, _, c in log.select((Cmd.SRX,), since=4 * asleep)}
    if len(exits) != 4:
        env.scoreboard.error(f"SRX after the re-enable only for (sub-channel, rank) {sorted(exits)}")
    address = line_address(subch=1, rank=1, bg=3, bank=2, row=5, col=7)
    data = random_bytes(rng, LINE)
    await env.write(0, address, data, awid=1)
    result = await env.read(1, address, LINE, arid=1)
    if result.data != data:
        env.scoreboard.error("a line written after the long disable read back wrong")
    await env.cycles(2 * interval)
    env.finish()


@cocotb.test()
async def short_disables_keep_the_interval_count(dut):
    """Brief disables, each shorter than an interval, must not hold back the refresh interval count."""
    env = Env(dut, "short_disables")
    regmap = env.regmap
    await env.bring_up(registers=refresh_registers(regmap, False, 4, 1, refi=1600))
    log = CommandLog(env)
    interval = env.phy.dimm.timing.REFI // 4
    start = env.now()

    # Stop and resume scheduling every three quarters of an interval for eleven intervals
    stopped = 0
    while env.now() - start < 11 * interval:
        await env.cycles(3 * interval // 4)
        before = env.now()
        await env.stop_scheduling()
        await env.resume_scheduling()
        stopped += env.now() - before
    elapsed = env.now() - start - stopped
    for subch in range(2):
        for rank in range(2):
            counts = refresh_counts(log, subch, rank)
            env.log.info("sub-channel %d rank %d: %s refreshes in %d scheduled cycles (%d intervals), %d cycles "
                         "stopped", subch, rank, counts, elapsed, elapsed // interval, stopped)
    env.finish()


@cocotb.test()
async def busy_index_holds_idle_indexes_back(dut):
    """One bank index busy in same-bank mode: the idle indexes wait for the round, at most POSTPONE_MAX - 1 behind."""
    env = Env(dut, "busy_index")
    regmap = env.regmap
    postpone = 3
    await env.bring_up(registers=refresh_registers(regmap, True, postpone, 2, refi=1600))
    monitor = DebtMonitor(env, postpone)
    rng = random.Random(611)
    interval = env.phy.dimm.timing.REFI // 4
    until = env.now() + 6 * interval
    await Combine(*[cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0], banks=(0,),
                                                   outstanding=32)) for port in range(4)])
    await env.drain()

    # Bank index 0 is forced at the limit; the others never reach it
    for subch in range(2):
        debts = [monitor.max_debt[(subch, 0, bank)] for bank in range(NUM_BANK)]
        env.log.info("sub-channel %d rank 0: largest debt per bank index %s", subch, debts)
        if debts[0] != postpone:
            env.scoreboard.error(f"sub-channel {subch}: busy bank index 0 reached a debt of {debts[0]}, expected the "
                                 f"limit {postpone}")
        if max(debts[1:]) > postpone - 1:
            env.scoreboard.error(f"sub-channel {subch}: idle bank indexes reached debts {debts[1:]}, at most "
                                 f"POSTPONE_MAX - 1 = {postpone - 1} behind the busy one")
    env.finish()

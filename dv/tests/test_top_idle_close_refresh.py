"""Closing of idle rows beside refresh, power states and replay."""

import random
from collections import defaultdict

import cocotb
from cocotb.triggers import Combine

from mdc_tb import mapping
from mdc_tb.ddr5 import BURST_PHASES, NUM_BANK, NUM_BG, PHASES, Cmd
from mdc_tb.env import NUM_PORTS, Env
from mdc_tb.rcd import at_random, fit, on_command
from mdc_tb.traffic import Outstanding, random_bytes
from test_top_idle_close import Bank, BankWatch, ReadWatch, Rules, cdiv
from test_top_replay import bring_up, check_registers, log_events, trace_errors, wait_replays

# A request leaves the queue a few cycles after its data returns or its acknowledgement, and the
# close is picked from readiness taken three cycles before it is shown, so allow this many cycles
FREE_SLACK = 8


class GapRules(Rules):
    """The close rules, with the cycle from a RD to the end of its data."""

    def __init__(self, env):
        super().__init__(env)
        self.read_data = cdiv(self.timing.CL + BURST_PHASES)

LINE = 64
LATENCY = 16
T_REFI = 2000
COLUMN_KINDS = (Cmd.RD, Cmd.WR)
ENTRY_KINDS = (Cmd.PDE, Cmd.SRE)
EXIT_KINDS = (Cmd.PDX, Cmd.SRX)

# The interval count starts when scheduling begins, up to 4 cycles after the enable write that the
# testbench sees, and a PRE picked before the refresh became forced may still show 2 cycles later
FORCED_SLACK = 6
# Each self-refresh stay may move the later interval ends by 2 cycles
STAY_SLACK = 2
# Power commands of both ranks and the entry bound of Entry and exit
POWER_SLACK = 16
# Slots that the refreshes of other ranks may take from a close in the directed cases
SLOT_SLACK = 4
# Freeze, the cycle before it and the two after it, beyond the shift
FREEZE_EXTRA = 4

# Seed 2 runs without power timers, pull-in or refresh management and with a long interval, so that
# mostly the idle close itself empties the banks in its gaps
SEED_SETTINGS = {
    1: dict(same_bank=0, postpone=1, pullin=2, pd_idle=10, sr_idle=0, raa=(6, 12, 6), age_cap=512),
    2: dict(same_bank=1, postpone=1, pullin=0, pd_idle=0, sr_idle=0, raa=None, age_cap=0, refi=6000),
    3: dict(same_bank=0, postpone=0, pullin=0, pd_idle=24, sr_idle=200, raa=(6, 12, 6), age_cap=0),
    4: dict(same_bank=1, postpone=2, pullin=4, pd_idle=6, sr_idle=0, raa=(8, 16, 8), age_cap=0),
}


def registers_for(regmap, same_bank=0, postpone=4, pullin=4, pd_idle=0, sr_idle=0, raa=None, age_cap=512,
                  refi=T_REFI, extra=None):
    registers = {
        "REFRESH": regmap.pack("REFRESH", ENABLE=1, SAME_BANK=same_bank, POSTPONE_MAX=postpone, PULLIN_MAX=pullin),
        "T_REFI": refi,
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=age_cap),
        "PD_IDLE": pd_idle,
        "SR_IDLE": sr_idle,
    }
    if raa is not None:
        registers["RAA"] = regmap.pack("RAA", MANAGE=raa[0], BLOCK=raa[1])
        registers["RAA_DECREMENT"] = regmap.pack("RAA_DECREMENT", VALUE=raa[2])
    registers.update(extra or {})
    return registers


def refresh_cycles(timing, same_bank):
    """C_refresh of Starved requests, for the refresh mode in use."""
    if not same_bank:
        return max(cdiv(timing.RFC), cdiv(timing.RFM))
    close = max(cdiv(timing.RAS), cdiv(timing.RTP - 2), cdiv(timing.CWL + 8 + timing.WR - 2))
    return 4 * (close + cdiv(timing.RP) + cdiv(timing.REFSBRD) + 8) + max(cdiv(timing.RFCSB), cdiv(timing.RFMSB))


class CloseLog:
    """Commands that reach the device, the lines waiting for a column command and the PREs of idle banks."""

    def __init__(self, env, rules):
        self.env = env
        self.rules = rules
        self.entries = []
        self.waiting = defaultdict(int)
        self.bank_waiting = defaultdict(int)
        self.waiting_history = defaultdict(list)
        self.last_column_at = {}
        self.open = {}
        self.closing = {}
        self.idle_pres = []
        self.busy_pres = 0
        self.preabs = {}
        self.unmatched = []
        self.last_column = 0
        self.last_act = 0
        self.last_read = {}
        env.phy.dimm.delivered_listeners.append(self.on_command)

    def expect(self, bank, row, col, columns):
        self.waiting[(bank, row, col)] += columns
        self.bank_waiting[bank] += columns
        self.waiting_history[bank].append((self.env.now(), self.bank_waiting[bank]))

    def idle_at(self, bank, cycle):
        count = 0
        for when, value in self.waiting_history[bank]:
            if when > cycle:
                break
            count = value
        return count == 0

    def line_free(self, bank, row, col, now, acknowledge):
        key = (bank, row, col)
        return not self.waiting[key] and now > self.last_column_at.get(key, -1000) + acknowledge + FREE_SLACK

    def on_command(self, subch, t, command):
        cycle = t // PHASES
        kind = command.kind
        self.entries.append((subch, cycle, command))
        bank = Bank(subch, command.rank, command.bg, command.bank)
        if kind == Cmd.ACT:
            self.open[bank] = command.row
            self.last_act = cycle
        elif kind in COLUMN_KINDS:
            self.take_column(bank, cycle, command)
        elif kind == Cmd.PRE:
            self.open.pop(bank, None)
            if self.bank_waiting[bank]:
                self.busy_pres += 1
            else:
                self.idle_pres.append((cycle, bank))
                self.check_freed(bank, cycle)
        elif kind == Cmd.PRESB:
            for bg in range(NUM_BG):
                self.open.pop(Bank(subch, command.rank, bg, command.bank), None)
        elif kind == Cmd.PREAB:
            ranked = [other for other in list(self.open) + list(self.closing)
                      if (other.subch, other.rank) == (subch, command.rank)]
            closing = [other for other in ranked if self.closing.get(other, -1) >= cycle]
            opened = [other for other in ranked if other in self.open]
            self.preabs[(subch, cycle)] = (len(opened), len(closing))
            for other in opened:
                self.open.pop(other, None)

    def check_freed(self, bank, cycle):
        """A bank with no request waiting for a column command is closed only once its last request is freed."""
        read = self.last_read.get(bank)
        if read is not None and cycle < read + self.rules.read_data:
            self.env.scoreboard.error(f"PRE to {bank} at cycle {cycle}, before the data of its RD at cycle {read} "
                                      f"has returned (cycle {read + self.rules.read_data - 1})")

    def take_column(self, bank, cycle, command):
        row = self.open.get(bank)
        key = (bank, row, command.col >> 4)
        if self.waiting[key] > 0:
            self.waiting[key] -= 1
            self.bank_waiting[bank] -= 1
            self.waiting_history[bank].append((cycle, self.bank_waiting[bank]))
        else:
            self.unmatched.append((cycle, command.kind.name, bank, row, command.col >> 4))
        self.last_column_at[key] = cycle
        self.last_column = cycle
        if command.kind == Cmd.RD:
            self.last_read[bank] = cycle
        if command.ap:
            self.open.pop(bank, None)
            rules = self.rules
            self.closing[bank] = cycle + (rules.rtp if command.kind == Cmd.RD else rules.wr_to_pre)

    def ranks(self, subch, rank):
        return [(cycle, command) for where, cycle, command in self.entries
                if where == subch and command.rank == rank]


class Bench:
    """Environment, RCD model and the close observers of one case."""

    def __init__(self, env, rcd, settings):
        self.env = env
        self.rcd = rcd
        self.settings = settings
        self.rules = GapRules(env)
        self.watch = BankWatch(env)
        # Judge the banks by what reaches the device, so that discarded commands and their copies count once
        env.phy.command_listeners.remove(self.watch.on_command)
        env.phy.dimm.delivered_listeners.append(self.watch.on_command)
        self.reads = ReadWatch(env)
        self.log = CloseLog(env, self.rules)
        self.gaps = 0
        timing = env.phy.dimm.timing
        self.refresh_allowance = refresh_cycles(timing, settings.get("same_bank", 0))

    @property
    def acknowledge(self):
        return self.rcd.acknowledge_cycles

    def replay_allowance(self, first, last):
        """Freeze cycles of the ALERTs acted on between two cycles."""
        return sum(event.cycle_shift + FREEZE_EXTRA for event in self.rcd.events
                   if first - event.cycle_shift - FREEZE_EXTRA <= event.alert_cycle <= last)

    def send(self, port, bank, row, col, kind, rng, awid=None):
        """Start one request and count the column commands it needs."""
        address = bank.address(row, col)
        master = self.env.masters[port]
        identifier = port if awid is None else awid
        if kind == "read":
            self.log.expect(bank, row, col, 1)
            return master.init_read(address, LINE, arid=identifier)
        if kind == "write":
            self.log.expect(bank, row, col, 1)
            return master.init_write(address, random_bytes(rng, LINE), awid=identifier)
        offset = 8 * rng.randrange(8)
        self.log.expect(bank, row, col, 2)
        return master.init_write(address + offset, random_bytes(rng, 8), awid=identifier)

    def settle_from(self, drained):
        """Cycle from which every bank with no queued request may be closed, by the timing rules and the frees."""
        rules = self.rules
        column = self.log.last_column + max(rules.read_data + FREE_SLACK, self.acknowledge + FREE_SLACK,
                                            rules.wr_to_pre, rules.rtp)
        return max(drained, column, self.log.last_act + rules.ras)

    async def columns_done(self, label, limit=2000):
        """Wait for the column command of every request, because B returns at admission."""
        env = self.env
        for _ in range(limit // 4):
            if not any(self.log.bank_waiting.values()):
                return
            await env.cycles(4)
        waiting = {str(bank): count for bank, count in self.log.bank_waiting.items() if count}
        env.scoreboard.error(f"{label}: column commands still missing {limit} cycles after the responses: {waiting}")

    def open_banks(self):
        """Open banks of ranks that are active, from the device model."""
        found = []
        for sub in self.env.phy.dimm.subch:
            for index, rank in sub.populated():
                if rank.power != "active":
                    continue
                for (rank_index, bg, bank), state in sub.banks.items():
                    if rank_index == index and state.open_row is not None:
                        found.append((Bank(sub.index, index, bg, bank), state.open_row))
        return found

    async def idle_gap(self, label, extra=0):
        """Wait past the close bound after the traffic ends, then check that no bank of an active rank is open."""
        env = self.env
        await env.drain()
        await self.columns_done(label)
        await wait_replays(env, self.rcd)
        drained = env.now()
        start = self.settle_from(drained)
        waiting = max(sum(1 for bank, _ in self.open_banks() if bank.subch == subch) for subch in range(2))
        base = start + waiting + self.refresh_allowance + POWER_SLACK + extra
        bound = base
        while env.now() < bound:
            await env.cycles(bound - env.now())
            bound = base + self.replay_allowance(start, env.now())
        self.gaps += 1

        # Check the banks and the column commands counted against the requests
        still_open = self.open_banks()
        asleep = [f"{'AB'[sub.index]}{index}:{rank.power}" for sub in env.phy.dimm.subch
                  for index, rank in sub.populated() if rank.power != "active"]
        env.log.info("%s: drained at cycle %d, closes allowed from %d, %d banks waiting, checked at cycle %d "
                     "(bound %d), %d open, ranks asleep %s", label, drained, start, waiting, env.now(), bound,
                     len(still_open), asleep or "none")
        for bank, row in still_open:
            last = self.watch.history[bank][-1] if self.watch.history[bank] else (None, None, None)
            shown = "no command" if last[2] is None else f"{last[2].kind.name} at cycle {last[0]}"
            env.scoreboard.error(f"{label}: {bank} open at row {row:#x} at cycle {env.now()}, after the idle gap "
                                 f"that began at cycle {drained} (last {shown}, bound {bound})")
        left = {key: count for key, count in self.log.waiting.items() if count}
        if left:
            env.scoreboard.error(f"{label}: {len(left)} lines still wait for column commands after the gap, "
                                 f"for example {next(iter(left.items()))}")

    def judge_close(self, bank, since, label, allowance=0):
        """The bank closes by the later of the timing rules and the free of its last request, plus the slack."""
        env = self.env
        watch = self.watch
        rules = self.rules
        closed, command = watch.close_after(bank, since)
        if closed is None:
            env.scoreboard.error(f"{label}: {bank} never closed after cycle {since}")
            return None
        allowed = watch.close_allowed(bank, closed, rules)
        freed = [allowed + 1]
        for cycle, seen in watch.commands(bank, since=since, until=closed - 1):
            if seen.kind == Cmd.RD:
                freed.append(cycle + rules.read_data)
            elif seen.kind == Cmd.WR:
                freed.append(cycle + self.acknowledge)
        freed += [read.first_beat for read in self.reads.done
                  if read.first_beat is not None and read.accepted >= since
                  and self.bank_of(read.address) == bank]
        replay = self.replay_allowance(since, closed)
        bound = max(freed) + FREE_SLACK + allowance + replay
        how = f"{command.kind.name}{' with ap' if command.ap else ''}"
        shown = " ".join(f"{seen.kind.name}@{cycle}" for cycle, seen in watch.commands(bank, since=since, until=closed))
        env.log.info("%s: %s closed by %s at cycle %d, rules allow cycle %d, free by cycle %d, bound %d%s (%s)", label,
                     bank, how, closed, allowed, max(freed), bound, f" with {replay} freeze cycles" if replay else "",
                     shown)
        if command.kind == Cmd.PRE and closed < allowed + 1:
            env.scoreboard.error(f"{label}: {bank} takes its PRE at cycle {closed}, before cycle {allowed + 1}, one "
                                 f"cycle after the timing rules allow it")
        if closed > bound:
            env.scoreboard.error(f"{label}: {bank} closed by {how} at cycle {closed}, expected by cycle {bound} "
                                 f"(rules allow cycle {allowed}, free by cycle {max(freed)})")
        return closed, command

    def bank_of(self, address):
        location = mapping.map_line(self.env.map_cfg, address // LINE)
        return Bank(location.subch, location.rank, location.bg, location.bank)

    def pick_line(self, rng, banks):
        """A line of the given banks with no request of the test left on it, or None."""
        for _ in range(32):
            bank = rng.choice(banks)
            row, col = rng.randrange(4), rng.randrange(128)
            if self.log.line_free(bank, row, col, self.env.now(), self.acknowledge):
                return bank, row, col
        return None

    def forced_windows(self, end):
        """Cycles in which a refresh is forced, as (subch, rank, index, first, last, margin).

        The index is the bank index in same-bank mode and None in all-bank mode. The interval count of
        a rank pauses from its SRE to its SRX.
        """
        env = self.env
        start = env.phy.dimm.enable_cycle
        interval = env.phy.dimm.timing.REFI // PHASES
        postpone = self.settings.get("postpone", 4)
        same_bank = self.settings.get("same_bank", 0)
        indexes = range(NUM_BANK) if same_bank else (None,)
        windows = []
        for subch in range(2):
            for rank in range(2):
                by_cycle = defaultdict(list)
                for cycle, command in self.log.ranks(subch, rank):
                    by_cycle[cycle].append(command)
                counts = defaultdict(int)
                asleep_since = None
                asleep = 0
                stays = 0
                forced_since = {}
                for cycle in range(start, end + 1):
                    for command in by_cycle.get(cycle, ()):
                        if command.kind == Cmd.REFAB:
                            for index in indexes:
                                counts[index] += 1
                        elif command.kind == Cmd.REFSB:
                            counts[command.bank if same_bank else None] += 1
                        elif command.kind == Cmd.SRE:
                            asleep_since = cycle
                        elif command.kind == Cmd.SRX and asleep_since is not None:
                            asleep += cycle - asleep_since
                            asleep_since = None
                            stays += 1
                    elapsed = cycle - start - asleep
                    for index in indexes:
                        forced = asleep_since is None and elapsed // interval - counts[index] >= postpone
                        if forced and index not in forced_since:
                            margin = FORCED_SLACK + STAY_SLACK * stays + self.replay_allowance(start, cycle)
                            forced_since[index] = (cycle, margin)
                        elif not forced and index in forced_since:
                            first, margin = forced_since.pop(index)
                            windows.append((subch, rank, index, first, cycle - 1, margin))
                for index, (first, margin) in forced_since.items():
                    windows.append((subch, rank, index, first, end, margin))
        return windows

    def taken_windows(self):
        """Cycles from the PREAB right before each power entry, or the entry, to the exit, per sub-channel and rank."""
        windows = []
        for subch in range(2):
            for rank in range(2):
                preab = None
                entry = None
                for cycle, command in self.log.ranks(subch, rank):
                    kind = command.kind
                    if kind == Cmd.PREAB:
                        preab = cycle
                    elif kind in ENTRY_KINDS:
                        entry = (preab if preab is not None else cycle, cycle, kind, preab)
                    elif kind in EXIT_KINDS and entry is not None:
                        windows.append((subch, rank) + entry + (cycle,))
                        entry = None
                        preab = None
                    elif kind != Cmd.PRE:
                        preab = None
                if entry is not None:
                    windows.append((subch, rank) + entry + (None,))
        return windows

    def check_excluded(self):
        """No PRE to an idle bank while its refresh is forced or its rank is taken for a power entry."""
        env = self.env
        end = env.now()
        forced = self.forced_windows(end)
        taken = self.taken_windows()
        judged = 0
        for cycle, bank in self.log.idle_pres:
            for subch, rank, index, first, last, margin in forced:
                if (subch, rank) != (bank.subch, bank.rank) or index not in (None, bank.bank):
                    continue
                if first + margin <= cycle <= last:
                    scope = "rank" if index is None else f"bank index {index}"
                    env.scoreboard.error(f"PRE to idle {bank} at cycle {cycle}, while the refresh of its {scope} is "
                                         f"forced (from cycle {first}, judged from {first + margin}, refreshed at "
                                         f"cycle {last + 1})")
                if first <= cycle < first + margin:
                    judged += 1
                    env.log.info("PRE to idle %s at cycle %d, %d cycles after the refresh of its rank became forced "
                                 "at the earliest, inside the margin of %d", bank, cycle, cycle - first, margin)
        for subch, rank, first, entry, kind, preab, leave in taken:
            shown = [(cycle, command) for cycle, command in self.log.ranks(subch, rank)
                     if command.kind == Cmd.PRE and first <= cycle and (leave is None or cycle <= leave)]
            for cycle, command in shown:
                env.scoreboard.error(f"PRE to {'AB'[subch]} rank {rank} bg {command.bg} bank {command.bank} at cycle "
                                     f"{cycle}, after the PREAB at cycle {first} before the {kind.name} at cycle "
                                     f"{entry}, before the exit at cycle {leave}")
            if preab is not None:
                opened, closing = self.log.preabs.get((subch, preab), (0, 0))
                if not opened and not closing:
                    env.scoreboard.error(f"PREAB to {'AB'[subch]} rank {rank} at cycle {preab} before the "
                                         f"{kind.name} at cycle {entry} with every bank of the rank closed")
        # Count the idle open banks that a forced refresh had to close
        closers = defaultdict(int)
        for subch, rank, index, first, last, margin in forced:
            for bank in list(self.watch.history):
                if (bank.subch, bank.rank) != (subch, rank) or index not in (None, bank.bank):
                    continue
                if self.watch.open_at(bank, first) is None:
                    continue
                if self.log.idle_at(bank, first):
                    _, command = self.watch.close_after(bank, first)
                    closers[command.kind.name if command is not None else "nothing"] += 1
        self.forced_closes = dict(closers)
        forced_cycles = sum(last - first + 1 for *_, first, last, _ in forced)
        env.log.info("excluded rows: %d forced refresh windows over %d cycles, %d power entries (%d after a PREAB), "
                     "%d PREs of idle banks, %d of them inside a forced window before its margin, idle open banks "
                     "at a forced refresh closed by %s", len(forced), forced_cycles, len(taken),
                     sum(1 for window in taken if window[5] is not None), len(self.log.idle_pres), judged,
                     self.forced_closes or "none")

    async def finish(self, require_forced_close=False):
        env = self.env
        await env.drain()
        await wait_replays(env, self.rcd)
        await env.wait_idle()
        env.check_device_contents()
        self.rcd.check_done()
        log_events(env, self.rcd)
        trace_errors(env, self.rcd)
        await check_registers(env, self.rcd)
        self.check_excluded()
        if require_forced_close and not {"PREAB", "PRESB"} & set(self.forced_closes):
            env.scoreboard.error("no forced refresh closed an idle open bank of its rank with PREAB or PRESB")
        for cycle, kind, bank, row, col in self.log.unmatched[:4]:
            env.scoreboard.error(f"{kind} to {bank} row {row} column {col} at cycle {cycle} with no request of the "
                                 f"test waiting for it")
        env.log.info("%d idle gaps checked, %d PREs of idle banks, %d PREs with requests waiting, %d column commands "
                     "with ap", self.gaps, len(self.log.idle_pres), self.log.busy_pres, self.watch.ap_commands)
        env.finish()


async def started(dut, name, settings, latency=LATENCY, extra=None):
    env = Env(dut, name)
    rcd = fit(env, latency)
    registers = registers_for(env.regmap, extra=extra, **settings)
    await bring_up(env, rcd, latency=latency, registers=registers)
    env.log.info("%s: %s, ALERT latency %d tCK", name, settings, latency)
    return Bench(env, rcd, settings)


async def until(env, cycle):
    if cycle > env.now():
        await env.cycles(cycle - env.now())


async def port_traffic(bench, port, rng, banks, count, partial_share=0.15):
    """Random reads, full writes and partial writes to a few rows of the given banks."""
    env = bench.env
    window = Outstanding(4)
    for _ in range(count):
        await window.admit()
        line = bench.pick_line(rng, banks)
        if line is None:
            continue
        bank, row, col = line
        choice = rng.random()
        kind = "read" if choice < 0.5 else "partial" if choice < 0.5 + partial_share else "write"
        window.add(bench.send(port, bank, row, col, kind, rng, awid=rng.randrange(4)))
        if rng.random() < 0.3:
            await env.cycles(rng.randrange(1, 12))
    await window.finish()


def traffic(bench, rng, banks, low, high):
    count = rng.randint(low, high)
    return [cocotb.start_soon(port_traffic(bench, port, random.Random(rng.random()), banks, count))
            for port in range(NUM_PORTS)]


async def stop_and_resume(bench, rng, banks, label):
    """Clear ENABLE with requests in flight, send more while stopped, and set it again."""
    env = bench.env
    env.log.info("%s: clearing ENABLE at cycle %d", label, env.now())
    await env.stop_scheduling()
    stopped = env.now()
    for sub in env.phy.dimm.subch:
        for index, rank in sub.populated():
            if rank.power != "selfrefresh":
                env.scoreboard.error(f"{label}: {'AB'[sub.index]} rank {index} is {rank.power} once STOPPING reads 0")
    lines = [line for line in (bench.pick_line(rng, banks) for _ in range(2)) if line is not None]
    late = [bench.send(port, *line, "read", rng) for port, line in enumerate(lines)]
    await env.cycles(rng.randint(80, 200))
    shown = [entry for entry in bench.log.entries if entry[1] > stopped]
    if shown:
        env.scoreboard.error(f"{label}: {shown[0][2].kind.name} reached the device at cycle {shown[0][1]} while "
                             f"the block was stopped")
    await env.resume_scheduling()
    env.log.info("%s: ENABLE set again at cycle %d after a stop from cycle %d", label, env.now(), stopped)
    return late


@cocotb.test()
@cocotb.parametrize(seed=[1, 2, 3, 4])
async def random_gaps_beside_refresh_power_and_replay(dut, seed):
    """Random traffic with idle gaps leaves no bank of an active rank open, with every neighbour of the close on."""
    settings = SEED_SETTINGS[seed]
    bench = await started(dut, f"random_{seed}", settings)
    env = bench.env
    rng = random.Random(6100 + seed)
    banks = [Bank(subch, rank, rng.randrange(NUM_BG), rng.randrange(NUM_BANK)) for subch in range(2)
             for rank in range(2)]
    banks += [Bank(rng.randrange(2), rng.randrange(2), rng.randrange(NUM_BG), rng.randrange(NUM_BANK))
              for _ in range(2)]
    banks = list(dict.fromkeys(banks))
    bench.rcd.add_fault(at_random(7100 + seed, 0.006, limit=5, after=PHASES * (env.now() + 200), min_gap=PHASES * 200),
                        repeat=True)
    stop_round = rng.randrange(1, 4)
    env.log.info("seed %d: banks %s, stop in round %d", seed, ", ".join(str(bank) for bank in banks), stop_round)

    for round_index in range(6):
        tasks = traffic(bench, rng, banks, 4, 9)
        late = []
        if round_index == stop_round:
            await env.cycles(rng.randint(8, 40))
            late = await stop_and_resume(bench, rng, banks, f"seed {seed} round {round_index}")
        await Combine(*tasks)
        for event in late:
            await event.wait()

        # Leave a short gap after some rounds, so that the next traffic meets the close and the power entry
        if round_index % 3 == 1:
            await env.drain()
            gap = rng.randint(0, 60)
            env.log.info("seed %d round %d: short gap of %d cycles at cycle %d", seed, round_index, gap, env.now())
            await env.cycles(gap + 1)
            continue
        await bench.idle_gap(f"seed {seed} round {round_index}", extra=rng.randint(0, 40))

    await bench.finish()


# Cycles from the AR of the lone read to the refresh interval's end, and from there to the next request
DUE_ARRANGEMENTS = ((40, -6), (34, -2), (30, 0), (26, 2), (22, 6))


@cocotb.test()
@cocotb.parametrize(postpone=[4, 0])
async def gap_ends_as_refresh_falls_due(dut, postpone):
    """A lone read's bank is open when a refresh of its rank becomes owed or forced, as the next request arrives."""
    settings = dict(postpone=postpone, pullin=0)
    bench = await started(dut, f"refresh_due_{postpone}", settings)
    env = bench.env
    rng = random.Random(6200 + postpone)
    interval = env.phy.dimm.timing.REFI // PHASES
    start = env.phy.dimm.enable_cycle
    lone = Bank(0, 0, 3, 1)
    follower = Bank(0, 0, 6, 2)

    for trial, (lead, late) in enumerate(DUE_ARRANGEMENTS):
        # Find the next interval end with room for the lone read ahead of it
        boundary = start + interval * (1 + (env.now() + lead + 20 - start) // interval)
        await until(env, boundary - lead)
        since = env.now()
        first = bench.send(0, lone, 0x20 + trial, 5, "read", rng)
        await until(env, boundary + late)
        second = bench.send(1, follower, 0x40 + trial, 9, "read", rng)
        await first.wait()
        await second.wait()

        # Check the lone bank's close and show where the refreshes fell
        label = f"trial {trial} (AR {lead} cycles before the interval end at {boundary}, next request {late:+d})"
        await bench.idle_gap(label)
        bench.judge_close(lone, since, label, allowance=SLOT_SLACK)
        for subch, rank in ((0, 0), (0, 1), (1, 0)):
            shown = [f"{command.kind.name}@{cycle}" for cycle, command in bench.log.ranks(subch, rank)
                     if since <= cycle <= boundary + 200]
            env.log.info("%s: %s rank %d shows %s", label, "AB"[subch], rank, " ".join(shown))
        second_read = bench.reads.of(follower.address(0x40 + trial, 9))
        if second_read:
            env.log.info("%s: the next read waits %d cycles from its AR to its first R beat", label,
                         second_read[0].latency)

    # Check that a forced refresh met an idle open bank at least once
    await bench.finish(require_forced_close=postpone == 0)




# Lone accesses with a long T_RAS, so that the read's free comes before the close is allowed
RACE_TIMING = {"T_RAS": 160, "T_RC": 200}
RACE_IDLE = (4, 7, 9, 10, 11, 12, 13, 15)
RACE_WRITE_IDLE = (8, 12, 14, 15, 16, 17)
RACE_SELF_REFRESH = (9, 12)
# Start each access this many cycles after an interval end, once the refresh it brings has ended
AFTER_REFRESH = 200


@cocotb.test()
async def power_entry_races_the_close(dut):
    """With PD_IDLE or SR_IDLE shorter than T_RAS the power entry and the close of a lone access's bank meet."""
    # Without pull-in an idle rank takes no refresh that would close the bank ahead of both
    settings = dict(pd_idle=RACE_IDLE[0], pullin=0)
    bench = await started(dut, "entry_race", settings, extra=RACE_TIMING)
    env = bench.env
    rng = random.Random(6300)
    interval = env.phy.dimm.timing.REFI // PHASES
    start = env.phy.dimm.enable_cycle
    trials = [("read", "PD_IDLE", idle) for idle in RACE_IDLE]
    trials += [("write", "PD_IDLE", idle) for idle in RACE_WRITE_IDLE]
    trials += [("read", "SR_IDLE", idle) for idle in RACE_SELF_REFRESH]
    outcomes = defaultdict(list)

    for trial, (kind, timer, idle) in enumerate(trials):
        boundary = start + interval * (1 + (env.now() - start) // interval)
        await until(env, boundary + AFTER_REFRESH - 10)
        if timer == "SR_IDLE":
            await env.write_reg("PD_IDLE", 0)
        await env.write_reg(timer, idle)
        await until(env, boundary + AFTER_REFRESH)
        bank = Bank(trial % 2, 0, trial % NUM_BG, trial % NUM_BANK)
        since = env.now()
        await bench.send(trial % NUM_PORTS, bank, 0x100 + trial, 3 + trial, kind, rng).wait()
        label = f"trial {trial} (lone {kind}, {timer} {idle})"
        await bench.idle_gap(label)
        result = bench.judge_close(bank, since, label, allowance=POWER_SLACK)
        following = [(cycle, command.kind.name) for cycle, command in bench.log.ranks(bank.subch, 0)
                     if result is not None and cycle >= result[0]]
        env.log.info("%s: %s", label, " ".join(f"{name}@{cycle}" for cycle, name in following[:3]))
        if result is not None:
            outcomes[(kind, timer)].append(f"{idle}:{result[1].kind.name}")
    env.log.info("closes by timer: %s", dict(outcomes))
    await env.write_reg("SR_IDLE", 0)
    await bench.finish()


# Latency 64 tCK puts the ALERT 16 cycles after the bad command and freezes the schedulers for 20 cycles
FREEZE_LATENCY = 64
OWN_FAULTS = ((Cmd.ACT, "read", 0), (Cmd.ACT, "write", 0), (Cmd.RD, "read", 0), (Cmd.WR, "write", 0),
              (Cmd.PRE, "read", 0), (Cmd.ACT, "read", 10), (Cmd.RD, "read", 10), (Cmd.ACT, "write", 10))
# Cycles of the freeze that lie before the lone read's close would show; -1 puts the close in cycle A + 1,
# which is issued but never shown, and -2 in cycle A, which is shown and discarded
FREEZE_DEPTHS = (-3, -2, -1, 0, 1, 8, 18, 19, 20)


def bank_matcher(bank):
    def match(seen):
        command = seen.command
        return (seen.subch, command.rank, command.bg, command.bank) == (bank.subch, bank.rank, bank.bg, bank.bank)
    return match


def log_alert(bench, before, label):
    env = bench.env
    if len(bench.rcd.events) == before:
        env.log.info("%s: no ALERT", label)
        return None
    event = bench.rcd.events[before]
    env.log.info("%s: bad %s at cycle %d, ALERT in cycle %d, frozen cycles %d to %d", label, event.bad_kind,
                 event.bad_cycle, event.alert_cycle, event.alert_cycle + 2, event.alert_cycle + 1 + event.cycle_shift)
    return event


@cocotb.test()
async def replay_freeze_covers_the_close(dut):
    """ALERTs on the commands of a lone access, and on the ACT of another lone read placed so that the freeze covers
    the close."""
    bench = await started(dut, "freeze_close", dict(pullin=0), latency=FREEZE_LATENCY)
    env = bench.env
    rng = random.Random(6400)

    # Corrupt a command of the lone access's own bank
    for trial, (kind, access, pd_idle) in enumerate(OWN_FAULTS):
        await env.write_reg("PD_IDLE", pd_idle)
        bank = Bank(trial % 2, trial // 5, (3 * trial) % NUM_BG, trial % NUM_BANK)
        since = env.now()
        before = len(bench.rcd.events)
        bench.rcd.add_fault(on_command(kind=kind, after=PHASES * since, copy=False, match=bank_matcher(bank)))
        await bench.send(trial % NUM_PORTS, bank, 0x200 + trial, 7 + trial, access, rng).wait()
        label = f"own trial {trial} (ALERT on the {kind.name} of a lone {access}, PD_IDLE {pd_idle})"
        await bench.idle_gap(label)
        if log_alert(bench, before, label) is None:
            env.scoreboard.error(f"{label}: the {kind.name} was never shown, so no ALERT was raised")
            bench.rcd.clear_faults()
        bench.judge_close(bank, since, label, allowance=POWER_SLACK if pd_idle else 0)
    await env.write_reg("PD_IDLE", 0)

    # Measure when a lone read shows its ACT and its close, away from a refresh of its rank
    lone = Bank(0, 0, 5, 2)
    close_after_act = None
    for attempt in range(3):
        since = env.now()
        await bench.send(0, lone, 0x300 + attempt, 1, "read", rng).wait()
        await bench.idle_gap(f"timing of a lone read, attempt {attempt}")
        result = bench.judge_close(lone, since, f"timing of a lone read, attempt {attempt}")
        acts = bench.watch.commands(lone, since=since, kinds=(Cmd.ACT,))
        if result is None or not acts:
            continue
        act_delay, close_after_act = acts[0][0] - since, result[0] - acts[0][0]
        if act_delay < 30 and result[1].kind == Cmd.PRE:
            break
    if close_after_act is None:
        env.scoreboard.error("a lone read never closed its bank, so the freezes cannot be placed around the close")
        await bench.finish()
        return
    env.log.info("a lone read shows its ACT %d cycles after the request starts and its PRE %d cycles after the ACT",
                 act_delay, close_after_act)

    # Corrupt the ACT of a second lone read so that the freeze begins the given cycles before the close
    covered = 0
    for trial, depth in enumerate(FREEZE_DEPTHS):
        other = Bank(trial % 2, 1, (2 * trial + 1) % NUM_BG, (trial + 1) % NUM_BANK)
        # An ACT in cycle c raises the ALERT in A = c + 17 and freezes from A + 2
        offset = close_after_act - depth - (FREEZE_LATENCY // PHASES + 1 + 2)
        before = len(bench.rcd.events)
        since = env.now()
        bench.rcd.add_fault(on_command(kind=Cmd.ACT, after=PHASES * since, copy=False, match=bank_matcher(other)))
        starts = sorted(((0, "lone"), (offset, "other")))
        events = {}
        base = env.now() + 2
        for when, which in starts:
            await until(env, base + when)
            if which == "lone":
                events[which] = bench.send(0, lone, 0x310 + trial, 2 + trial, "read", rng)
            else:
                events[which] = bench.send(1, other, 0x320 + trial, 3 + trial, "read", rng)
        for event in events.values():
            await event.wait()
        label = f"freeze trial {trial} (ACT of {other} {offset:+d} cycles from the lone read, depth {depth})"
        await bench.idle_gap(label)
        event = log_alert(bench, before, label)
        if event is None:
            env.scoreboard.error(f"{label}: the ACT of the second read was never shown, so no ALERT was raised")
            bench.rcd.clear_faults()
            continue
        result = bench.judge_close(lone, since, label)
        if result is not None and event.alert_cycle - 1 <= result[0] - event.cycle_shift <= \
                event.alert_cycle + 1 + event.cycle_shift:
            covered += 1
    env.log.info("%d of %d closes fell in cycles A - 1 to A + 1 + S of their ALERT, or were moved there by it",
                 covered, len(FREEZE_DEPTHS))
    if covered < len(FREEZE_DEPTHS) // 2:
        env.scoreboard.error(f"only {covered} of {len(FREEZE_DEPTHS)} closes met the freeze of their ALERT")
    await bench.finish()

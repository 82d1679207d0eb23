"""Starved requests across replay freezes, random traffic."""

import os
import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb import ecc
from mdc_tb.commands import line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.faults import fault_mask
from mdc_tb.rcd import at_random, describe, fit
from mdc_tb.refmodel import LINE_MASK_ALL
from mdc_tb.traffic import Outstanding, random_bytes
from test_top_replay import bring_up, check_registers, wait_replays

LINE = 64
SEEDS = tuple(int(text) for text in os.environ.get("MDC_SEEDS", "10,13,15,18").split(","))
RUN_CYCLES = int(os.environ.get("MDC_RUN_CYCLES", "2500"))

# Pool in row 0 of banks 0 and 1 of every bank group of rank 0, columns 0 to 7, on both sub-channels
POOL_BANKS = (0, 1)
POOL_COLUMNS = 8
HOT_LINES = 16
HOT_SHARE = 0.4
PARTIAL_SHARE = 0.5
READ_SHARE = 0.5
OUTSTANDING = 8

# Lines with a stored fault on one device, and lines whose next read sees a two-device fault
STORED_FAULT_LINES = 48
REREAD_LINES = 64
REPLANT_CYCLES = 200
REPLANT_IDLE_TCK = PHASES * 150

SCRUB_INTERVAL = 3
SCRUB_PROMOTE = 3
OCC_CAPS = range(1, 9)
PARITY_RATE = 0.06

# Keep parity errors far enough apart that each replay is acknowledged before the next
PARITY_GAP_TCK = PHASES * 70
ALERT_LIMIT = 15

# A bank opened again this soon after a held auto-precharge had a request waiting for it
REOPEN_CYCLES = 64


def pool_lines():
    return [line_address(subch=subch, bank=bank, bg=bg, col=col) // LINE
            for subch in (0, 1) for bank in POOL_BANKS for bg in range(8) for col in range(POOL_COLUMNS)]


class FaultPlan:
    """Stored single-device faults that ECC corrects and transient faults that force a re-read."""

    def __init__(self, env, rng, lines):
        self.env = env
        self.rng = rng
        picked = rng.sample(lines, STORED_FAULT_LINES + REREAD_LINES)
        self.stored = picked[:STORED_FAULT_LINES]
        self.reread = picked[STORED_FAULT_LINES:]
        # Keep one device per stored-fault line, so that faults planted again stay correctable
        self.devices = {line: rng.randrange(10) for line in self.stored}
        self.last_read = {}
        self.planted = {"stored": 0, "reread": 0}
        for sub in env.phy.dimm.subch:
            sub.read_listeners.append(self.on_read)

    def on_read(self, subch, t, key, burst):
        self.last_read[(subch, key)] = t

    def place(self, line):
        subch, key = self.env.device_key(line)
        return self.env.phy.dimm.subch[subch], (subch, key)

    def plant(self):
        """Plant a stored fault on every stored-fault line and a read fault on every idle re-read line."""
        now = PHASES * self.env.now()
        for line in self.stored:
            sub, (_, key) = self.place(line)
            sub.corrupt_stored(key, fault_mask(self.rng, [self.devices[line]], "corrected"))
            self.planted["stored"] += 1

        # A read fault planted before the re-read of the last one would make that re-read fail as well
        for line in self.reread:
            sub, place = self.place(line)
            if place[1] in sub.transient_faults or now - self.last_read.get(place, -REPLANT_IDLE_TCK) < \
                    REPLANT_IDLE_TCK:
                continue
            sub.add_line_fault(place[1], fault_mask(self.rng, self.rng.sample(range(10), 2), "uncorrectable"),
                               transient=True)
            self.planted["reread"] += 1

    def clear(self):
        for sub in self.env.phy.dimm.subch:
            sub.transient_faults.clear()


def preload(env, rng, lines):
    """Place clean random data in every pool line, in the device and in the reference model."""
    for line in lines:
        data = random_bytes(rng, LINE)
        subch, key = env.device_key(line)
        env.phy.dimm.subch[subch].memory[key] = ecc.encode_line(data)
        records = env.model.start_write(-1, 0, {line: (LINE_MASK_ALL, ecc.line_to_int(data))})
        env.model.end_write(records, 0)


async def pool_traffic(env, port, rng, lines, hot, until):
    """Single-line reads, full writes and partial writes to the pool until a cycle number."""
    master = env.masters[port]
    window = Outstanding(OUTSTANDING)
    counts = {"read": 0, "full": 0, "partial": 0}
    while env.now() < until:
        await window.admit()
        line = rng.choice(hot) if rng.random() < HOT_SHARE else rng.choice(lines)
        identifier = rng.randrange(4)
        if rng.random() < READ_SHARE:
            window.add(master.init_read(line * LINE, LINE, arid=identifier))
            counts["read"] += 1
        elif rng.random() < PARTIAL_SHARE:
            offset = rng.randrange(LINE - 1)
            length = rng.randint(1, LINE - 1 - offset)
            window.add(master.init_write(line * LINE + offset, random_bytes(rng, length), awid=identifier))
            counts["partial"] += 1
        else:
            window.add(master.init_write(line * LINE, random_bytes(rng, LINE), awid=identifier))
            counts["full"] += 1
    await window.finish()
    return counts


async def change_policy(env, rng, until):
    """Move ADMIT.OCC_CAP between 1 and 8 and the urgent inputs at random times."""
    changes = 0
    while env.now() < until:
        await env.cycles(rng.randint(40, 200))
        if rng.random() < 0.5:
            await env.write_reg("ADMIT", env.regmap.pack("ADMIT", OCC_CAP=rng.choice(OCC_CAPS)))
        else:
            env.dut.urgent.value = rng.randrange(16)
        changes += 1
    await env.write_reg("ADMIT", env.regmap["ADMIT"].reset)
    env.dut.urgent.value = 0
    return changes


async def replant_faults(env, plan, until):
    while env.now() < until:
        plan.plant()
        await env.cycles(REPLANT_CYCLES)


def held_commands(rcd, event):
    """Commands shown in cycle A + 2 + S, which the schedulers chose in cycle A + 2."""
    cycle = event.alert_cycle + 2 + event.cycle_shift
    return [(t, subch, command) for t, subch, command, fate in rcd.history
            if fate == "passed" and t // PHASES == cycle]


def closes_or_opens(command):
    return command.kind == Cmd.ACT or (command.kind in (Cmd.RD, Cmd.WR) and command.ap)


def next_activate(rcd, subch, bank, after):
    """Cycle of the first ACT to a bank after tCK after that reached the device, or None."""
    for t, entry_subch, command, fate in rcd.history:
        if t > after and fate in ("passed", "copy") and entry_subch == subch and command.kind == Cmd.ACT and \
                (command.rank, command.bg, command.bank) == bank:
            return t // PHASES
    return None


def report_replays(env, rcd):
    """Log every replay with A, S and its held commands, and count the held commands that close or open a row.

    Returns the count and how many of the closing ones saw their bank opened again within REOPEN_CYCLES,
    which shows that a request was waiting for the row that the held command closed.
    """
    closing_or_opening = reopened = 0
    for number, event in enumerate(rcd.epoch()):
        held = held_commands(rcd, event)
        shown = ", ".join(describe(subch, t, command) for t, subch, command in held) or "none"
        env.log.info("replay %d: bad %s %s in cycle %d, A %d, S %d, held command in cycle %d: %s%s", number,
                     "AB"[event.bad_subch], event.bad_kind, event.bad_cycle, event.alert_cycle, event.cycle_shift,
                     event.alert_cycle + 2 + event.cycle_shift, shown,
                     ", cut short by the next ALERT" if event.interrupted else "")
        if event.interrupted:
            continue
        for t, subch, command in held:
            if not closes_or_opens(command):
                continue
            closing_or_opening += 1
            if command.kind == Cmd.ACT:
                continue

            # Find the next ACT to the bank that the held command closed
            bank = (command.rank, command.bg, command.bank)
            opened = next_activate(rcd, subch, bank, t)
            gap = None if opened is None else opened - t // PHASES
            env.log.info("replay %d: %s with ap closed sub-channel %s bank %s, next ACT to it %s", number,
                         command.kind.name, "AB"[subch], bank, "never" if gap is None else f"{gap} cycles later")
            if gap is not None and gap <= REOPEN_CYCLES:
                reopened += 1
    return closing_or_opening, reopened


async def run_case(dut, seed):
    env = Env(dut, f"starved_freeze_random_{seed}")
    rng = random.Random(seed)
    latency = rng.randint(40, 64)
    age_cap = rng.randint(6, 24)
    occ_cap = rng.choice(OCC_CAPS)
    rcd = fit(env, latency, limit=ALERT_LIMIT)
    regmap = env.regmap
    await bring_up(env, rcd, latency=latency, limit=ALERT_LIMIT, registers={
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=age_cap),
        "ADMIT": regmap.pack("ADMIT", OCC_CAP=occ_cap),
    })
    await env.write_reg("ERR_CTRL", regmap.pack("ERR_CTRL", MARK_COUNT=0))
    env.log.info("seed %d: ALERT_LATENCY %d, AGE_CAP %d, OCC_CAP %d at start, %d cycles of traffic", seed, latency,
                 age_cap, occ_cap, RUN_CYCLES)

    # Fill the pool and plant the first faults
    lines = pool_lines()
    hot = rng.sample(lines, HOT_LINES)
    preload(env, rng, lines)
    plan = FaultPlan(env, rng, lines)

    # Walk row 0 with a scrubber that falls behind and is promoted
    await env.write_reg("SCRUB_ROWS", regmap.pack("SCRUB_ROWS", LAST=0))
    await env.write_reg("SCRUB_CTRL", regmap.pack("SCRUB_CTRL", INTERVAL=SCRUB_INTERVAL, PROMOTE=SCRUB_PROMOTE))

    # Run the traffic with parity errors, policy changes and faults
    start = env.now()
    until = start + RUN_CYCLES
    rcd.add_fault(at_random(seed + 1, PARITY_RATE, after=PHASES * (start + 100), min_gap=PARITY_GAP_TCK), repeat=True)
    tasks = [cocotb.start_soon(pool_traffic(env, port, random.Random(rng.random()), lines, hot, until))
             for port in range(4)]
    policy = cocotb.start_soon(change_policy(env, random.Random(rng.random()), until))
    faults = cocotb.start_soon(replant_faults(env, plan, until))
    await Combine(*tasks, policy, faults)
    counts = [task.result() for task in tasks]
    rcd.clear_faults()
    env.log.info("traffic done at cycle %d: %s per port, %d policy changes, faults planted %s", env.now(), counts,
                 policy.result(), plan.planted)

    # Let every request and replay finish, then stop the scrubber
    plan.clear()
    await env.drain()
    await wait_replays(env, rcd)
    await env.write_reg("SCRUB_CTRL", regmap.pack("SCRUB_CTRL", INTERVAL=0, PROMOTE=SCRUB_PROMOTE))

    # Read the stored-fault lines once more, so that each is corrected and written back
    await Combine(*[env.masters[index % 4].init_read(line * LINE, LINE, arid=5).wait()
                    for index, line in enumerate(plan.stored)])
    await env.drain()
    await env.wait_idle()
    env.check_device_contents(lines)
    rcd.check_done()

    # Check that the freezes held commands that close or open a row
    judged, reopened = report_replays(env, rcd)
    env.log.info("RCD: %s", rcd.summary())
    env.log.info("%d replays, %d held commands with auto-precharge or ACT, %d closed banks opened again within %d "
                 "cycles", len(rcd.epoch()), judged, reopened, REOPEN_CYCLES)
    if not judged:
        env.scoreboard.error(f"seed {seed}: no replay held a column command with auto-precharge or an ACT, so no "
                             "freeze fell where a starved request could meet a closing or opening row")
    elif not reopened:
        env.scoreboard.error(f"seed {seed}: no bank closed by a held column command was opened again within "
                             f"{REOPEN_CYCLES} cycles, so no request was shown to wait for its row")
    await check_registers(env, rcd)
    env.finish()


@cocotb.test()
@cocotb.parametrize(seed=list(SEEDS))
async def pool_in_row_zero_with_alerts(dut, seed):
    """Hot lines, partial writes, scrub, device faults and admission changes in row 0 across ALERT replays."""
    await run_case(dut, seed)

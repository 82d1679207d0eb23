"""CTRL.ENABLE cleared inside an ALERT freeze."""

import random

import cocotb

from mdc_tb.commands import CommandLog, cycle_of, line_address
from mdc_tb.ddr5 import PHASES, Cmd, seq_done, seq_mrw, seq_wait
from mdc_tb.env import Env
from mdc_tb.rcd import fit, on_command
from mdc_tb.traffic import Outstanding, random_bytes
from test_top_disable import check_episode, resume, stop
from test_top_init import load_list, start_list, wait_list_end
from test_top_replay import LATENCY, seed, settle, tck, wait_for, wait_replays

QUEUED_KINDS = (Cmd.ACT, Cmd.RD, Cmd.WR)
FAULT_KINDS = (Cmd.ACT, Cmd.RD, Cmd.WR)
IDS = range(2)
LINE = 64
ROWS = 64
READ_SHARE = 0.67

# Keep enough requests in flight that both schedulers have a command chosen in most cycles
OUTSTANDING = 32

# Commands chosen before the edge that clears ENABLE may still reach the DFI in the next few cycles
CHOSEN_SLACK = 4

# Cycles of traffic before the first fault, and after each resume, which covers tXS
WARM_CYCLES = 300
RECOVER_CYCLES = 260
STOPPED_CYCLES = 24
RANDOM_ROUNDS = 5

# The APB setup phase takes the cycle before the access phase
APB_SETUP_CYCLES = 2

BRING_UP_LIST = [
    seq_mrw(0x00, 0x24),
    seq_wait(60),
    seq_mrw(0x02, 0x11),
    seq_mrw(0x03, 0x22),
    seq_done(),
]


class Traffic:
    """Random reads and writes to both ranks and sub-channels on all four ports until told to stop."""

    def __init__(self, env, rng):
        self.env = env
        self.running = True
        self.tasks = [cocotb.start_soon(self.port(port, random.Random(rng.random()))) for port in range(4)]

    async def port(self, port, rng):
        master = self.env.masters[port]
        window = Outstanding(OUTSTANDING)
        while self.running:
            await window.admit()
            address = line_address(rng.randrange(2), rng.randrange(2), rng.randrange(8), rng.randrange(4),
                                   rng.randrange(ROWS), rng.randrange(128))
            identifier = rng.choice(IDS)
            if rng.random() < READ_SHARE:
                window.add(master.init_read(address, LINE, arid=identifier))
            else:
                window.add(master.init_write(address, random_bytes(rng, LINE), awid=identifier))
        await window.finish()

    async def finish(self):
        self.running = False
        for task in self.tasks:
            await task


async def start_case(dut, name, rng):
    """Bring up with a command list, same-bank refresh and RAA thresholds, then stop and resume once."""
    env = Env(dut, name)
    regmap = env.regmap
    rcd = fit(env, LATENCY)
    clear = regmap.unpack("REPLAY_CLEAR", regmap["REPLAY_CLEAR"].reset)
    rcd.configure(clear_address=clear["ADDR"], clear_data=clear["DATA"])
    await env.bring_up(skip_init=False, registers={
        "REPLAY_CFG": regmap.pack("REPLAY_CFG", ALERT_LATENCY=LATENCY, ALERT_LIMIT=rcd.limit),
        "REFRESH": regmap.pack("REFRESH", ENABLE=1, SAME_BANK=1, POSTPONE_MAX=4, PULLIN_MAX=4),
        "RAA": regmap.pack("RAA", MANAGE=8, BLOCK=16),
        "RAA_DECREMENT": regmap.pack("RAA_DECREMENT", VALUE=8),
    })

    # Run the command list before scheduling begins
    await load_list(env, BRING_UP_LIST)
    await start_list(env)
    status = await wait_list_end(env)
    env.phy.dimm.set_enabled(env.now())
    env.log.info("command list done at cycle %d: %s", env.now(), status)
    if status["ERR"] or not status["DONE"]:
        env.scoreboard.error(f"INIT_STATUS {status} after the command list")

    log = CommandLog(env)
    traffic = Traffic(env, rng)
    await env.cycles(WARM_CYCLES)

    # Stop and resume once under traffic
    env.log.info("stop and resume under traffic")
    await env.stop_scheduling()
    await env.cycles(STOPPED_CYCLES)
    await env.resume_scheduling()
    await env.cycles(RECOVER_CYCLES)
    return env, rcd, log, traffic


def shown_between(rcd, first, last, kinds=None, fates=("passed",)):
    """Commands that the RCD took from cycle first to cycle last, as (cycle, subch, command)."""
    return [(t // PHASES, subch, command) for t, subch, command, fate in rcd.history
            if fate in fates and first <= t // PHASES <= last and (kinds is None or command.kind in kinds)]


def describe(found):
    return ", ".join(f"{'AB'[subch]} {command.kind.name}/r{command.rank} in {cycle}"
                     for cycle, subch, command in found) or "none"


async def disable_round(env, rcd, log, pick_offset, fault, name):
    """Clear ENABLE with the access phase in cycle A + offset of an ALERT on the chosen command.

    pick_offset gives the offset from the shift S. Returns the sub-channels that showed a command
    held through the freeze in cycle A + 2 + S after the write, or None when no ALERT came.
    """
    start = tck(env)
    before = len(rcd.events)
    rcd.add_fault(fault(start))
    if not await wait_for(env, lambda: len(rcd.events) > before, 1000, f"{name}: an ALERT"):
        rcd.clear_faults()
        return None
    event = rcd.events[before]
    alert = event.alert_cycle
    shift = event.cycle_shift
    held_cycle = alert + 2 + shift
    offset = pick_offset(shift)
    label = f"{name}, write in A + {offset}"

    # Place the access phase of the CTRL write in cycle A + offset
    write_cycle = alert + offset
    await env.cycles(write_cycle - APB_SETUP_CYCLES - env.now())
    stop_cycle = await stop(env)
    env.phy.dimm.stop_scheduling(stop_cycle)
    env.enabled = False
    parked_tck = tck(env)
    if stop_cycle != write_cycle:
        env.scoreboard.error(f"{label}: CTRL write took effect in cycle {stop_cycle}, expected {write_cycle}")

    # Resume and let the ranks leave self-refresh
    await env.cycles(STOPPED_CYCLES)
    await resume(env, log, parked_tck)
    env.phy.dimm.resume_scheduling(env.now())
    env.enabled = True
    resume_tck = tck(env)
    await wait_replays(env, rcd)
    await env.cycles(RECOVER_CYCLES)
    check_episode(env, log, PHASES * stop_cycle, resume_tck)

    # Report the freeze and the commands held through it
    held = shown_between(rcd, held_cycle, held_cycle)
    env.log.info("%s: bad %s %s in cycle %d, A %d, S %d, CTRL write in cycle %d, held commands in A + 2 + S "
                 "(%d): %s", label, "AB"[event.bad_subch], event.bad_kind, event.bad_cycle, alert, shift,
                 write_cycle, held_cycle, describe(held))

    # Check that nothing for queued requests follows the held commands and those chosen before the write
    quiet_from = max(held_cycle, write_cycle + CHOSEN_SLACK) + 1
    late = shown_between(rcd, quiet_from, cycle_of(parked_tck), QUEUED_KINDS)
    if late:
        env.scoreboard.error(f"{label}: commands for queued requests after the stop: {describe(late[:4])}")

    if write_cycle > held_cycle - 1:
        return set()
    return {subch for _, subch, _ in held}


def fault_on(kind, skip=0):
    return lambda start: on_command(kind=kind, after=start, skip=skip)


async def finish_case(env, rcd, traffic, reached, what):
    env.log.info("%s: held commands after the write in sub-channels %s", what,
                 " and ".join("AB"[subch] for subch in sorted(reached)) or "none")
    await traffic.finish()
    await settle(env, rcd)


@cocotb.test()
async def disable_write_swept_across_freeze(dut):
    """The CTRL write that clears ENABLE lands in each cycle from A to A + 2 + S of an ALERT on an ACT."""
    rng = random.Random(seed(4811))
    env, rcd, log, traffic = await start_case(dut, "disable_sweep", rng)
    reached = set()
    both = 0
    offset = 0
    last = None
    while last is None or offset <= last:
        held = await disable_round(env, rcd, log, lambda shift, step=offset: step, fault_on(Cmd.ACT), "sweep")
        if held is None:
            break
        last = 2 + rcd.epoch()[-1].cycle_shift
        reached |= held
        both += held == {0, 1}
        offset += 1
    env.log.info("sweep: %d rounds held commands of both sub-channels through the freeze after the write", both)
    if not both:
        env.scoreboard.error("no round held commands of both sub-channels through the freeze after the write, "
                             "so the case was not reached")
    await finish_case(env, rcd, traffic, reached, "sweep")


async def random_rounds(dut, name, default_seed):
    rng = random.Random(seed(default_seed))
    env, rcd, log, traffic = await start_case(dut, name, rng)
    reached = set()
    for number in range(RANDOM_ROUNDS):
        kind = rng.choice(FAULT_KINDS)
        held = await disable_round(env, rcd, log, lambda shift: rng.randrange(3 + shift),
                                   fault_on(kind, rng.randrange(4)), f"round {number}, bad {kind.name}")
        reached |= held or set()
    await finish_case(env, rcd, traffic, reached, name)


@cocotb.test()
async def disable_write_random_a(dut):
    """Random fault kinds and write cycles in the freeze, first seed."""
    await random_rounds(dut, "disable_random_a", 4812)


@cocotb.test()
async def disable_write_random_b(dut):
    """Random fault kinds and write cycles in the freeze, second seed."""
    await random_rounds(dut, "disable_random_b", 4813)

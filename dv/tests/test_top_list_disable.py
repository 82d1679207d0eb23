"""Command list and run-time MRW across a cleared CTRL.ENABLE."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import CommandLog, cycle_of, line_address, rank_traffic
from mdc_tb.ddr5 import SEQ_ENTRY, Cmd, InitChecker, seq_done, seq_mrw, seq_wait
from mdc_tb.env import Env
from mdc_tb.traffic import random_bytes
from test_top_init import list_acknowledge, load_list, start_list, wait_list_end

LINE = 64
DISABLED_CYCLES = 400

# Commands chosen before the edge that clears ENABLE may still reach the DFI in the next few cycles
CHOSEN_SLACK = 4


def list_entries(rng):
    """MRW, WAIT, two MRWs to both ranks and sub-channels, DONE; every MRW has its own address."""
    return [
        seq_mrw(0x00, 0x24),
        seq_wait(rng.randrange(40, 141)),
        seq_mrw(0x02, 0x11),
        seq_mrw(0x03, 0x22),
        seq_done(),
    ]


async def wait_for_commands(env, log, kind, count, limit=2000):
    """Wait until count commands of one kind have reached the DFI."""
    for _ in range(limit):
        if len(log.select((kind,))) >= count:
            return
        await env.cycles(1)
    env.scoreboard.error(f"fewer than {count} {kind.name} commands within {limit} cycles")


def check_quiet(env, log, first_cycle, last_cycle, what):
    """No DFI command from first_cycle to last_cycle, both included."""
    stray = log.select(since=4 * first_cycle, until=4 * (last_cycle + 1))
    for subch, t, command in stray[:4]:
        address = f" address {command.mr_addr:#04x}" if command.kind == Cmd.MRW else ""
        env.scoreboard.error(f"{what}: {command.kind.name} rank {command.rank}{address} "
                             f"on sub-channel {'AB'[subch]} in cycle {cycle_of(t)}")
    env.log.info("%s: %d commands in cycles %d to %d", what, len(stray), first_cycle, last_cycle)


async def interrupt(env, log, what):
    """Clear ENABLE, check that the list waits with RUNNING at 0, then set ENABLE again."""
    regmap = env.regmap
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1))
    cleared = env.now()
    env.log.info("%s: ENABLE cleared at cycle %d", what, cleared)
    status = await env.read_reg("STATUS")
    if regmap.get_field("STATUS", "RUNNING", status):
        env.scoreboard.error(f"{what}: STATUS {status:#x} shows RUNNING after ENABLE was cleared")
    await env.cycles(DISABLED_CYCLES)
    state = regmap.unpack("INIT_STATUS", await env.read_reg("INIT_STATUS"))
    if not state["BUSY"] or state["DONE"]:
        env.scoreboard.error(f"{what}: INIT_STATUS {state} while disabled, expected the list waiting")
    check_quiet(env, log, cleared + CHOSEN_SLACK + 1, env.now(), what)
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1, ENABLE=1))
    env.log.info("%s: ENABLE set again at cycle %d", what, env.now())


@cocotb.test()
async def list_waits_while_disabled(dut):
    """A list interrupted twice by clearing ENABLE waits, goes on where it stopped and issues each MRW once."""
    env = Env(dut, "list_disable")
    regmap = env.regmap
    rng = random.Random(4104)
    await env.bring_up(skip_init=False)
    entries = list_entries(rng)
    checker = InitChecker(entries, log=env.log, acknowledge=list_acknowledge(env))
    env.phy.command_listeners.append(checker.command)
    log = CommandLog(env)
    await load_list(env, entries)

    # A request that must wait for the list
    address = line_address(subch=1, rank=1, bg=3, bank=1, row=77, col=5)
    data = random_bytes(rng, LINE)
    write_event = env.masters[0].init_write(address, data, awid=1)

    # Interrupt after the first MRW, then after the first MRW of the third entry
    await start_list(env)
    env.log.info("list started at cycle %d, WAIT %d cycles", env.now(), SEQ_ENTRY.unpack(entries[1])[1]["CYCLES"])
    await wait_for_commands(env, log, Cmd.MRW, 1)
    await interrupt(env, log, "after the first MRW")
    await wait_for_commands(env, log, Cmd.MRW, 2 * 2 + 1)
    if len(log.select((Cmd.MRW,))) < 3 * 2 * 2:
        await interrupt(env, log, "inside the third entry")
    else:
        env.log.info("every MRW of the list has issued, so the second interruption is left out")

    # The list ends with DONE and scheduling begins
    status = await wait_list_end(env)
    env.phy.dimm.set_enabled(env.now())
    expected = {"BUSY": 0, "DONE": 1, "ERR": 0, "POINTER": entries.index(seq_done())}
    if status != expected:
        env.scoreboard.error(f"INIT_STATUS {status} at the end, expected {expected}")
    mode_writes = len(log.select((Cmd.MRW,)))
    env.log.info("list done at cycle %d with %d MRW commands", env.now(), mode_writes)
    if mode_writes != 3 * 2 * 2:
        env.scoreboard.error(f"{mode_writes} MRW commands for a list of three MRW entries to two ranks and "
                             f"two sub-channels, expected 12")

    # The held write lands
    await write_event.wait()
    result = await env.read(1, address, LINE, arid=2)
    if result.data != data:
        env.scoreboard.error("the write held during the list did not land")
    await env.drain()
    for text in checker.finish():
        env.scoreboard.error(f"command list: {text}")
    env.finish()


@cocotb.test()
async def run_time_mrw_issues_before_self_refresh(dut):
    """A run-time MRW still waiting when ENABLE is cleared issues before the SRE of its rank."""
    env = Env(dut, "mrw_disable")
    regmap = env.regmap
    rng = random.Random(4105)
    await env.bring_up()
    log = CommandLog(env)

    # Keep both ranks busy, so that the MRW waits for chosen commands and a PREAB
    until = env.now() + 1500
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0, 1]))
             for port in range(4)]
    await env.cycles(600)
    value = regmap.pack("MRW_CMD", ADDR=0x2B, DATA=0x5A, RANKS=3, SUBCH=3)
    await env.write_reg("MRW_CMD", value)
    written = env.now()
    await env.stop_scheduling()
    cleared = written + 1
    env.log.info("MRW_CMD written at cycle %d, stopped by cycle %d", written, env.now())
    busy = regmap.get_field("MRW_STATUS", "BUSY", await env.read_reg("MRW_STATUS"))
    if busy:
        env.scoreboard.error("MRW_STATUS.BUSY is 1 after every rank entered self-refresh")

    # Each selected rank takes exactly one MRW, after the write and before its SRE
    late = 0
    for subch in range(2):
        for rank in range(2):
            mode_writes = log.select((Cmd.MRW,), subch, rank, since=4 * written)
            entries = log.select((Cmd.SRE,), subch, rank, since=4 * written)
            where = f"sub-channel {'AB'[subch]} rank {rank}"
            if len(mode_writes) != 1:
                env.scoreboard.error(f"{where}: {len(mode_writes)} MRW commands for one MRW_CMD write")
                continue
            mode_write = mode_writes[0][2]
            if (mode_write.mr_addr, mode_write.mr_data, mode_write.mr_rcd) != (0x2B, 0x5A, False):
                env.scoreboard.error(f"{where}: MRW address {mode_write.mr_addr:#04x} data "
                                     f"{mode_write.mr_data:#04x}, expected 0x2b and 0x5a")
            if not entries:
                env.scoreboard.error(f"{where}: no SRE after the stop")
            elif mode_writes[0][1] > entries[0][1]:
                env.scoreboard.error(f"{where}: MRW in cycle {cycle_of(mode_writes[0][1])} after the SRE in "
                                     f"cycle {cycle_of(entries[0][1])}")
            if cycle_of(mode_writes[0][1]) > cleared:
                late += 1
            steps = log.select((Cmd.MRW, Cmd.PREAB, Cmd.SRE, Cmd.SRX, Cmd.PDE, Cmd.PDX), subch, rank,
                               since=4 * written)
            env.log.info("%s: %s", where, ", ".join(f"{c.kind.name} {cycle_of(t)}" for _, t, c in steps))
    if not late:
        env.scoreboard.error("every MRW issued before ENABLE was cleared, so none was still waiting")

    # No rank leaves self-refresh while the block is stopped
    await env.cycles(200)
    for subch, t, command in log.select((Cmd.SRX,), since=4 * written):
        env.scoreboard.error(f"SRX rank {command.rank} on sub-channel {'AB'[subch]} in cycle {cycle_of(t)}, "
                             f"after ENABLE was cleared")

    # Resume and finish the traffic
    await env.resume_scheduling()
    await Combine(*tasks)
    await env.drain()
    env.finish()

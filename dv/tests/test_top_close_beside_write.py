"""Refresh closes beside delayed column commands."""

import random

import cocotb
from cocotb.triggers import Combine

from mdc_tb.commands import line_address
from mdc_tb.ddr5 import NUM_BANK, NUM_BG, Cmd
from mdc_tb.env import Env
from mdc_tb.faults import fault_mask
from mdc_tb.regs import RegisterMap
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
PORTS = 4
ROWS = 4
FIRST_ROW = 0x40
BURST_LINES = (4, 12)
GAPS = (20, 35, 50, 70)
ROUNDS_PER_GAP = 6
CLOSE_KINDS = (Cmd.PRESB, Cmd.PREAB)
RECENT_TCK = 200
FAULT_SHARE = 0.5
READ_SHARE = 0.4

# Short refresh timings, so that pulled-in refreshes come often and end quickly
SHORT_REFRESH = {"T_REFI": 600, "T_RFC": 160, "T_RFCSB": 40, "T_REFSBRD": 16}

REGMAP = RegisterMap()


def random_line(rng, rank, bank):
    """Pick a line in a few rows of one bank index, in any bank group and sub-channel."""
    return line_address(subch=rng.randrange(2), rank=rank, bg=rng.randrange(NUM_BG), bank=bank,
                        row=FIRST_ROW + rng.randrange(ROWS), col=rng.randrange(128)) // LINE


class CloseWatch:
    """Count closes of banks whose last column command was recent."""

    def __init__(self, env):
        self.last_column = {}
        self.closes = {kind: 0 for kind in CLOSE_KINDS}
        self.beside_column = {kind: 0 for kind in CLOSE_KINDS}
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if command.kind in (Cmd.RD, Cmd.WR):
            self.last_column[(subch, command.rank, command.bg, command.bank)] = t
        if command.kind not in CLOSE_KINDS:
            return
        self.closes[command.kind] += 1
        banks = range(NUM_BANK) if command.kind == Cmd.PREAB else (command.bank,)
        for bg in range(NUM_BG):
            for bank in banks:
                when = self.last_column.get((subch, command.rank, bg, bank))
                if when is not None and t - when < RECENT_TCK:
                    self.beside_column[command.kind] += 1
                    return


class FaultPlanter:
    """Make the next read of chosen lines uncorrectable, so that each is read again."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.planted = 0

    def plant(self, line):
        subch, key = self.env.device_key(line)
        device = self.env.phy.dimm.subch[subch]

        # Skip a line that still carries a fault, because two masks together can miscorrect
        if key in device.transient_faults:
            return
        devices = self.rng.sample(range(10), 2)
        device.add_line_fault(key, fault_mask(self.rng, devices, "uncorrectable"), transient=True)
        self.planted += 1


async def burst_port(env, port, rng, gaps, planter):
    """Send bursts of partial writes and reads, each followed by an idle gap."""
    master = env.masters[port]
    for gap in gaps:
        for _ in range(ROUNDS_PER_GAP):
            window = Outstanding(8)
            rank = rng.randrange(2)
            bank = rng.randrange(NUM_BANK)
            for _ in range(rng.randint(*BURST_LINES)):
                await window.admit()
                line = random_line(rng, rank, bank)
                identifier = rng.randrange(4)

                # Fault the old data of some lines before their read or read-modify-write
                if planter is not None and rng.random() < FAULT_SHARE:
                    planter.plant(line)
                if planter is not None and rng.random() < READ_SHARE:
                    window.add(master.init_read(line * LINE, LINE, arid=identifier))
                else:
                    offset = 8 * rng.randrange(8)
                    window.add(master.init_write(line * LINE + offset, random_bytes(rng, 8), awid=identifier))
            await window.finish()
            await env.cycles(gap + rng.randrange(gap))


def recovery_errors(env):
    return [text for text in env.phy.dimm.errors if "tWR" in text or "tRTP" in text]


async def close_case(dut, name, auto_precharge, same_bank, seed, faults):
    """Run partial-write bursts under short refresh and check every close in the device model."""
    registers = dict(SHORT_REFRESH)
    registers["SCHED"] = REGMAP.pack("SCHED", AUTO_PRECHARGE=auto_precharge)
    registers["REFRESH"] = REGMAP.pack("REFRESH", SAME_BANK=same_bank, POSTPONE_MAX=4, PULLIN_MAX=4)
    env = Env(dut, name)
    await env.bring_up(registers=registers)
    watch = CloseWatch(env)
    rng = random.Random(seed)
    planter = FaultPlanter(env, random.Random(seed + 1)) if faults else None

    # Run the bursts on every port
    env.log.info("%s: partial-write bursts with gaps %s, auto-precharge %d, %s refresh%s", name, GAPS,
                 auto_precharge, "same-bank" if same_bank else "all-bank",
                 ", uncorrectable first reads" if faults else "")
    tasks = [cocotb.start_soon(burst_port(env, port, random.Random(rng.random()), GAPS, planter))
             for port in range(PORTS)]
    await Combine(*tasks)
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()

    # Report how often a close came near a column command
    kind = Cmd.PRESB if same_bank else Cmd.PREAB
    env.log.info("%s: %d issued, %d beside a column command within %d tCK", kind.name, watch.closes[kind],
                 watch.beside_column[kind], RECENT_TCK)
    if planter is not None:
        env.log.info("faults planted on %d first reads", planter.planted)
    found = recovery_errors(env)
    env.log.info("device model: %d write recovery or read-to-precharge errors", len(found))
    for text in found[:4]:
        env.log.info("  %s", text)
    if not watch.beside_column[kind]:
        env.scoreboard.error(f"no {kind.name} closed a bank beside a column command, so the case was not reached")
    env.finish()


@cocotb.test()
@cocotb.parametrize(auto_precharge=[0, 1])
async def partial_writes(dut, auto_precharge):
    """Pulled-in REFSBs beside the writes of read-modify-writes."""
    await close_case(dut, f"rmw_ap{auto_precharge}", auto_precharge, 1, 6100 + auto_precharge, faults=False)


@cocotb.test()
@cocotb.parametrize(auto_precharge=[0, 1])
async def rereads(dut, auto_precharge):
    """Pulled-in REFSBs beside re-reads and the writes of re-read read-modify-writes."""
    await close_case(dut, f"reread_ap{auto_precharge}", auto_precharge, 1, 6200 + auto_precharge, faults=True)

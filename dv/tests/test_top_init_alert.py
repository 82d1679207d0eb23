"""ALERT replays of command-list MRWs next to RESET and WAIT entries."""

import cocotb
from cocotb.triggers import RisingEdge

from mdc_tb.ddr5 import PHASES, Cmd, seq_done, seq_mrw, seq_reset, seq_wait
from mdc_tb.env import Env, resolve
from mdc_tb.rcd import fit, on_command

LATENCY = 16
RESET_WAIT = 600
RELEASE_WAIT = 20
MRW_WAIT = 40

# One MRW right before a RESET entry, then one MRW, a WAIT and another MRW
ENTRIES = [
    seq_mrw(0x10, 0x5A, ranks=0b01, subch=0b01),
    seq_reset(0),
    seq_wait(RESET_WAIT),
    seq_reset(1),
    seq_wait(RELEASE_WAIT),
    seq_mrw(0x11, 0x3C, ranks=0b10, subch=0b10),
    seq_wait(MRW_WAIT),
    seq_mrw(0x12, 0x0F),
    seq_done(),
]


class ListWatch:
    """Cycles of every list MRW on the DFI and of every change of dfi_reset_n."""

    def __init__(self, env):
        self.env = env
        self.mrw = {}
        self.reset_changes = []
        env.phy.command_listeners.append(self.command)

    def command(self, subch, t, cmd):
        if cmd.kind == Cmd.MRW and not cmd.mr_rcd:
            self.mrw.setdefault(cmd.mr_addr, []).append(t // PHASES)

    async def watch_reset(self):
        dut = self.env.dut
        level = resolve(dut.dfi_reset_n)
        while True:
            await RisingEdge(dut.clk)
            now = resolve(dut.dfi_reset_n)
            if now != level:
                self.reset_changes.append((self.env.now(), now))
                level = now

    def first(self, address):
        return min(self.mrw.get(address, [0]))

    def last(self, address):
        return max(self.mrw.get(address, [0]))


async def run_list(env, entries, limit=20000):
    for index, entry in enumerate(entries):
        await env.write_reg(f"SEQ{index}_ENTRY", entry)
    await env.write_reg("INIT_CTRL", env.regmap.pack("INIT_CTRL", START=1))
    start = env.now()
    while env.now() - start < limit:
        fields = env.regmap.unpack("INIT_STATUS", await env.read_reg("INIT_STATUS"))
        if not fields["BUSY"]:
            return fields
    env.scoreboard.error(f"INIT_STATUS.BUSY still 1 after {limit} cycles")
    return fields


@cocotb.test()
async def alert_on_mrw_before_reset_and_wait(dut):
    """A replayed MRW reaches the DRAM before a RESET entry, and a WAIT stops during the replay freeze."""
    env = Env(dut, "init_alert")
    rcd = fit(env, LATENCY)
    registers = {"REPLAY_CFG": env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=LATENCY, ALERT_LIMIT=4)}
    rcd.configure(latency=LATENCY, limit=4)
    rcd.clear_faults()
    await env.bring_up(registers=registers, skip_init=False)
    ack = rcd.acknowledge_cycles
    env.log.info("K is %d cycles", ack)

    # Fail the parity of the first copy of the MRWs 0x10 and 0x11
    rcd.add_fault(on_command(kind=Cmd.MRW, copy=False, match=lambda seen: seen.command.mr_addr == 0x10))
    rcd.add_fault(on_command(kind=Cmd.MRW, copy=False, match=lambda seen: seen.command.mr_addr == 0x11))
    watch = ListWatch(env)
    watcher = cocotb.start_soon(watch.watch_reset())
    env.log.info("running the list with ALERTs on two MRWs")
    status = await run_list(env, ENTRIES)
    env.phy.dimm.set_enabled(env.now())
    watcher.cancel()
    env.log.info("list status %s, MRWs %s, reset changes %s", status, watch.mrw, watch.reset_changes)

    # Check the list ran to DONE with both replays
    if status != {"BUSY": 0, "DONE": 1, "ERR": 0, "POINTER": ENTRIES.index(seq_done())}:
        env.scoreboard.error(f"INIT_STATUS {status} at the end of the list")
    replays = [event for event in rcd.epoch() if not event.fails]
    if len(replays) != 2:
        env.scoreboard.error(f"{len(replays)} replays seen, the two faults need 2")
    for address in (0x10, 0x11):
        if len(watch.mrw.get(address, [])) < 2:
            env.scoreboard.error(f"MRW {address:#04x} appeared {len(watch.mrw.get(address, []))} times, "
                                 "expected its original and its copy")
    if [level for _, level in watch.reset_changes] != [0, 1]:
        env.scoreboard.error(f"dfi_reset_n changes {watch.reset_changes}, expected a fall and a rise")
        env.finish()
        return
    fall = watch.reset_changes[0][0]
    rise = watch.reset_changes[1][0]

    # Check the reset fall against the last appearance of the MRW before it
    copy = watch.last(0x10)
    if fall <= copy:
        env.scoreboard.error(f"dfi_reset_n fell in cycle {fall}, before the MRW copy in cycle {copy}")
    if fall > copy + ack + 4:
        env.scoreboard.error(f"dfi_reset_n fell {fall - copy} cycles after the MRW copy, more than K + 4 = {ack + 4}")

    # Check the reset pulse and the waits after it
    if rise - fall < RESET_WAIT:
        env.scoreboard.error(f"reset pulse of {rise - fall} cycles, the WAIT asks for {RESET_WAIT}")
    if watch.first(0x11) - rise < RELEASE_WAIT:
        env.scoreboard.error(f"MRW 0x11 {watch.first(0x11) - rise} cycles after the reset release, "
                             f"the WAIT asks for {RELEASE_WAIT}")
    gap = watch.first(0x12) - watch.last(0x11)
    if gap < MRW_WAIT:
        env.scoreboard.error(f"MRW 0x12 {gap} cycles after the copy of MRW 0x11, the WAIT asks for {MRW_WAIT}")
    env.log.info("reset fell %d cycles after the MRW copy, pulse %d cycles, WAIT gap after the copy %d cycles",
                 fall - copy, rise - fall, gap)
    env.finish()

"""APB writes and ALERTs at the edges of reset."""

import random

import cocotb
from cocotb.triggers import Combine, RisingEdge

from mdc_tb.alert import ALERT_HIGH, ClearWordLog, phase_mask
from mdc_tb.ddr5 import PHASES, seq_done, seq_mrw, seq_wait
from mdc_tb.env import PROT_NONSECURE, PROT_SECURE, Env, TestbenchError
from mdc_tb.phy import resolve
from mdc_tb.rcd import at_index, fit
from mdc_tb.traffic import RandomMix, random_traffic
from test_top_init import wait_list_end
from test_top_regs import expected_reset, strobe_mask
from test_top_replay import check_active, check_registers, log_events, trace_errors, wait_for, wait_replays

RESET_HOLD = 6

# Setup edges counted from the edge that samples rst_n high (edge 0). The block is in reset up to
# edge 1, so edge 2 is the first edge outside reset and edge 3 the first that can end a transfer.
SETUP_EDGES = (-2, -1, 0, 1, 2)
FIRST_TRANSFER_EDGE = 3
ACCESS_LIMIT = 8

# Each row: name, register, byte strobes (None rotates the partial patterns), secure PPROT
ROWS = (
    ("full write", "BATCH_LIMIT", 0xF, False),
    ("partial write", "PORT_WEIGHT", None, True),
    ("non-secure write to a secure register", "T_RCD", 0xF, False),
    ("secure write to a secure register", "T_RCD", 0xF, True),
    ("non-secure retirement", "RETIRE", 0xF, False),
    ("secure retirement", "RETIRE", 0xF, True),
)
PARTIAL_STROBES = (0b0101, 0b1010, 0b0110, 0b1001, 0b0011)
WATCHED = ("BATCH_LIMIT", "PORT_WEIGHT", "T_RCD", "RETIRE", "DEVSTATE0", "DEVSTATE1", "DEVSTATE2", "DEVSTATE3",
           "INT_STATUS")

# ALERT latency that puts the ALERT of a phase-2 command on phase 3 of its own cycle
LATENCY = 1
LIMIT = 4
HELD_CYCLES = 40
COMMAND_LIMIT = 400

# A short command list and the MRWs that each sub-channel must receive from it, as (rank, address, data)
COMMAND_LIST = (
    seq_mrw(0x10, 0x5A, ranks=0b01),
    seq_mrw(0x11, 0x3C),
    seq_wait(8),
    seq_mrw(0x12, 0x0F, ranks=0b10, subch=0b10),
    seq_done(),
)
LIST_MODE_WRITES = (
    [(0, 0x10, 0x5A), (0, 0x11, 0x3C), (1, 0x11, 0x3C)],
    [(0, 0x10, 0x5A), (0, 0x11, 0x3C), (1, 0x11, 0x3C), (1, 0x12, 0x0F)],
)
STARTS = ("list", "skip")


# APB write across the end of reset
async def drive_write(env, setup_edge, address, value, strobe, secure):
    """Drive one write whose setup phase is sampled at setup_edge and hold it until PREADY.

    Counting starts at the edge after the call, which is the edge at which apply_reset drives
    rst_n low. Returns the completion edge, PSLVERR and the PREADY seen at every access edge.
    """
    dut = env.dut
    edge = RisingEdge(dut.clk)
    first_high = RESET_HOLD + 3
    setup = first_high + setup_edge
    levels = {}
    readies = []
    completion = None
    error = None
    for index in range(1, first_high + FIRST_TRANSFER_EDGE + ACCESS_LIMIT):
        # Drive the setup phase, then the access phase, with the controls held
        if index == setup:
            dut.paddr.value = address
            dut.pwrite.value = 1
            dut.pwdata.value = value
            dut.pstrb.value = strobe
            dut.pprot.value = PROT_SECURE if secure else PROT_NONSECURE
            dut.psel.value = 1
            dut.penable.value = 0
        elif index == setup + 1:
            dut.penable.value = 1
        await edge
        relative = index - first_high
        levels[relative] = resolve(dut.rst_n)

        # Sample PREADY at every access edge
        if index > setup:
            ready = resolve(dut.pready)
            readies.append((relative, ready))
            if ready == 1:
                completion = relative
                error = resolve(dut.pslverr)
                break
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.pprot.value = PROT_SECURE
    if levels.get(-1) != 0 or levels.get(0) != 1:
        raise TestbenchError(f"rst_n sampled {levels.get(-1)} and {levels.get(0)} at edges -1 and 0, "
                             "so the setup phase is not where the case puts it")
    return completion, error, readies


def expected_values(env, name, value, strobe, refused):
    """What the watched registers read after the write, from the register description."""
    regmap = env.regmap
    expected = {watched: expected_reset(regmap[watched]) for watched in WATCHED}
    if refused:
        return expected
    mask = regmap[name].writable_mask & strobe_mask(strobe)
    expected[name] = (expected[name] & ~mask) | (value & mask)
    if name == "RETIRE":
        fields = regmap.unpack("RETIRE", value)
        slot = 2 * fields["SUBCH"] + fields["RANK"]
        expected[f"DEVSTATE{slot}"] = regmap.pack(f"DEVSTATE{slot}", MARKED=1, RETIRED=1, DEVICE=fields["DEVICE"])
        expected["INT_STATUS"] = regmap.pack("INT_STATUS", DEV_RETIRED=1)
    return expected


async def check_watched(env, expected, label, target):
    """Read every watched register; the written one is also read non-secure when it is secure."""
    for name in WATCHED:
        reg = env.regmap[name]
        modes = (True, False) if name == target and reg.secure else (True,)
        for secure in modes:
            data, error = await env.apb_access(reg.offset, False, secure=secure)
            kind = "secure" if secure else "non-secure"
            if error:
                env.scoreboard.error(f"{label}: {kind} read of {name} refused with PSLVERR")
            elif data != expected[name]:
                env.scoreboard.error(f"{label}: {kind} read of {name} returns {data:#010x}, "
                                     f"expected {expected[name]:#010x}")


@cocotb.test()
async def apb_write_across_reset_release(dut):
    """APB writes whose setup phase falls from two edges before rst_n samples high to the first edge outside reset."""
    env = Env(dut, "apb_reset_edges")
    regmap = env.regmap
    rng = random.Random(7101)
    await env.apply_reset()
    points = 0
    for setup_edge in SETUP_EDGES:
        for number, (name, register, strobe, secure) in enumerate(ROWS):
            reg = regmap[register]
            if strobe is None:
                strobe = PARTIAL_STROBES[(SETUP_EDGES.index(setup_edge) + number) % len(PARTIAL_STROBES)]
            if register == "RETIRE":
                slot = (SETUP_EDGES.index(setup_edge) + number) % 4
                value = regmap.pack("RETIRE", DEVICE=rng.randrange(10), RANK=slot % 2, SUBCH=slot // 2)
            else:
                value = rng.getrandbits(32)
            refused = reg.secure and not secure
            label = f"setup at edge {setup_edge}, {name} ({register} = {value:#010x}, PSTRB {strobe:04b})"

            # Reset the block with the write held across the end of reset
            await RisingEdge(dut.clk)
            driver = cocotb.start_soon(drive_write(env, setup_edge, reg.offset, value, strobe, secure))
            await env.apply_reset(hold_cycles=RESET_HOLD)
            completion, error, readies = await driver
            env.log.info("%s: PREADY %s, completed at edge %s with PSLVERR %s", label,
                         "".join(str(ready) for _, ready in readies), completion, error)

            # Check the transfer against Clock and reset and the register rules
            if completion != FIRST_TRANSFER_EDGE:
                env.scoreboard.error(f"{label}: transfer completed at edge {completion}, expected edge "
                                     f"{FIRST_TRANSFER_EDGE} (PREADY by edge {readies})")
            if completion is not None and error != int(refused):
                env.scoreboard.error(f"{label}: PSLVERR {error}, expected {int(refused)}")

            # Read back the written register and the others that a misplaced write could reach
            expected = expected_values(env, register, value, strobe, refused)
            await check_watched(env, expected, label, register)

            # Check that an applied retirement holds and refuses a second one in its slot
            if register == "RETIRE" and not refused:
                fields = regmap.unpack("RETIRE", value)
                other = regmap.pack("RETIRE", DEVICE=(fields["DEVICE"] + 1) % 10, RANK=fields["RANK"],
                                    SUBCH=fields["SUBCH"])
                _, error = await env.apb_access(reg.offset, True, other, secure=True)
                if not error:
                    env.scoreboard.error(f"{label}: a second retirement {other:#x} in the slot was not refused")
                await check_watched(env, expected, f"{label}, then a second retirement", register)
            points += 1
    env.log.info("%d writes across the end of reset checked", points)
    env.finish()


# ALERT at the first command after reset
class FirstCommand:
    """The first DFI command shown since the last clear, as (subch, tCK, command)."""

    def __init__(self, env):
        self.seen = None
        env.phy.command_listeners.append(self.command)

    def clear(self):
        self.seen = None

    def command(self, subch, t, command):
        if self.seen is None:
            self.seen = (subch, t, command)

    @property
    def cycle(self):
        return None if self.seen is None else self.seen[1] // PHASES


class AlertWatch:
    """Every cycle in which the block's input samples a low ALERT phase, as (cycle, dfi_alert_n)."""

    def __init__(self, env):
        self.env = env
        self.low = []
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            value = resolve(self.env.dut.dfi_alert_n)
            if value != ALERT_HIGH:
                self.low.append((self.env.now(), value))

    def since(self, cycle):
        return [entry for entry in self.low if entry[0] >= cycle]


async def bring_up_waiting(env, rcd):
    """Reset and enable the block with an ALERT latency of 1 tCK, with scheduling not yet begun."""
    registers = {"REPLAY_CFG": env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=LATENCY, ALERT_LIMIT=LIMIT)}
    rcd.configure(latency=LATENCY, limit=LIMIT)
    rcd.clear_faults()
    await env.bring_up(registers=registers, skip_init=False)


async def start_held(env, how, seed):
    """Queue traffic that the block holds, then start the command list or set SKIP.

    Returns the edge at which the starting write completed and the traffic tasks.
    """
    regmap = env.regmap
    if how == "list":
        for index, entry in enumerate(COMMAND_LIST):
            await env.write_reg(f"SEQ{index}_ENTRY", entry)
    rng = random.Random(seed)
    mix = RandomMix(base=0x10000000, span=1 << 22, read_share=0.5, max_bytes=256, sizes=(2, 5), outstanding=6)
    tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 10, mix)) for port in range(4)]

    # Let the ports accept the held requests before scheduling can begin
    await env.cycles(HELD_CYCLES)
    held = env.scoreboard.outstanding()
    if how == "list":
        await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", START=1))
    else:
        await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", SKIP=1))
    started = env.now()
    if how == "skip":
        env.phy.dimm.set_enabled(started)
    env.log.info("%s: %d bursts held, started at cycle %d", how, held, started)
    return started, tasks


async def finish_round(env, rcd, how, tasks, label):
    """Wait for the list and the traffic, then check the device, the replay and its registers."""
    if how == "list":
        status = await wait_list_end(env)
        env.phy.dimm.set_enabled(env.now())
        expected = {"BUSY": 0, "DONE": 1, "ERR": 0, "POINTER": len(COMMAND_LIST) - 1}
        if status != expected:
            env.scoreboard.error(f"{label}: INIT_STATUS {status} at the end of the list, expected {expected}")
    await Combine(*tasks)
    await env.drain()
    await wait_replays(env, rcd)
    await env.wait_idle()
    env.check_device_contents()
    rcd.check_done()
    log_events(env, rcd, rcd.epoch())
    trace_errors(env, rcd)
    await check_registers(env, rcd)

    # Check that the device took every list MRW exactly once and in order
    if how == "list":
        for subch, sub in enumerate(env.phy.dimm.subch):
            seen = [(rank, address, data) for _, rank, rcd_word, address, data in sub.mode_writes if not rcd_word]
            if seen != LIST_MODE_WRITES[subch]:
                env.scoreboard.error(f"{label}: sub-channel {'AB'[subch]} received MRWs {seen}, expected "
                                     f"{LIST_MODE_WRITES[subch]}")


@cocotb.test()
async def alert_in_first_armed_cycle(dut):
    """A parity error on the first command after reset, whose ALERT falls on phase 3 of that command's own cycle."""
    env = Env(dut, "alert_first_armed")
    rcd = fit(env, LATENCY, limit=LIMIT)
    first = FirstCommand(env)
    watch = AlertWatch(env)
    for number, how in enumerate(STARTS):
        label = f"first command of the {how} start"
        env.log.info("round %d: parity error on the %s", number, label)
        await bring_up_waiting(env, rcd)
        first.clear()
        rcd.add_fault(at_index(0))
        started, tasks = await start_held(env, how, 7201 + number)
        await wait_for(env, lambda: rcd.epoch() and first.seen is not None, COMMAND_LIMIT, f"the ALERT on the {label}")

        # Check that the ALERT sits in the cycle of the first command, on the phase after it
        events = rcd.epoch()
        if events:
            event = events[0]
            subch, t, command = first.seen
            env.log.info("round %d: first command %s on %s at cycle %d phase %d, %d cycles after the start, "
                         "ALERT edge at cycle %d phase %d", number, command.kind.name, "AB"[subch], t // PHASES,
                         t % PHASES, t // PHASES - started, event.edge_cycle, event.alert % PHASES)
            if event.bad != t or event.edge_cycle != t // PHASES:
                env.scoreboard.error(f"{label}: ALERT edge at cycle {event.edge_cycle} for tCK {event.bad}, but the "
                                     f"first command is at tCK {t}, so the case missed the first armed cycle")
            pins = watch.since(started)
            if pins[:1] != [(t // PHASES, ALERT_HIGH & ~phase_mask(event.alert % PHASES))]:
                env.scoreboard.error(f"{label}: dfi_alert_n sampled low in {pins[:3]}, expected one phase in cycle "
                                     f"{t // PHASES}")
            await check_active(env, rcd, event)
        await finish_round(env, rcd, how, tasks, label)
        if len(rcd.epoch()) != 1 or rcd.failed:
            env.scoreboard.error(f"{label}: {len(rcd.epoch())} ALERTs (failed {rcd.failed}), expected one replay")
    env.finish()


@cocotb.test()
async def alert_in_cycle_before_first_command(dut):
    """An ALERT on phase 3 of the cycle before the first command after reset is ignored and not counted."""
    env = Env(dut, "alert_before_armed")
    rcd = fit(env, LATENCY, limit=LIMIT)
    first = FirstCommand(env)
    watch = AlertWatch(env)
    words = ClearWordLog(env)
    for number, how in enumerate(STARTS):
        seed = 7301 + number

        # Find the cycle of the first command on a round without an ALERT
        await bring_up_waiting(env, rcd)
        first.clear()
        started, tasks = await start_held(env, how, seed)
        await wait_for(env, lambda: first.seen is not None, COMMAND_LIMIT, f"the first command of the {how} start")
        offset = None if first.cycle is None else first.cycle - started
        env.log.info("round %d: first command %d cycles after the %s start", number, offset, how)
        await finish_round(env, rcd, how, tasks, f"{how} start without an ALERT")
        if offset is None or offset < 2:
            env.scoreboard.error(f"{how} start: first command {offset} cycles after the start, too early to place "
                                 "an ALERT in the cycle before it")
            continue

        # Repeat the round with an ALERT in the cycle before that command
        label = f"ALERT in the cycle before the first command of the {how} start"
        await bring_up_waiting(env, rcd)
        first.clear()
        started, tasks = await start_held(env, how, seed)
        target = started + offset - 1
        rcd.alerts[target] = phase_mask(PHASES - 1)
        await wait_for(env, lambda: first.seen is not None, COMMAND_LIMIT, f"the first command of the {how} start")
        if first.cycle != target + 1:
            env.scoreboard.error(f"{label}: first command at cycle {first.cycle}, the first round put it at "
                                 f"{target + 1}, so the ALERT is not in the cycle before it")
        pins = watch.since(started)
        if pins != [(target, ALERT_HIGH & ~phase_mask(PHASES - 1))]:
            env.scoreboard.error(f"{label}: dfi_alert_n sampled low in {pins[:3]}, expected phase 3 of cycle {target}")
        await finish_round(env, rcd, how, tasks, label)
        if words.since(started):
            env.scoreboard.error(f"{label}: clear words {words.since(started)} without a parity error")
        env.log.info("round %d: %s, ALERT at cycle %d, first command at cycle %s", number, label, target, first.cycle)
    env.finish()

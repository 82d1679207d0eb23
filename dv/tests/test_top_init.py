"""Initialization command list and run-time mode-register writes."""

import random

import cocotb
from cocotb.triggers import Combine, RisingEdge

from mdc_tb.commands import STATUS_CODE, CommandLog, line_address, rank_traffic
from mdc_tb.ddr5 import Cmd, InitChecker, acknowledge_cycles, seq_done, seq_illegal, seq_mrw, seq_reset, seq_wait
from mdc_tb.env import Env, resolve
from mdc_tb.regs import RegisterMap
from mdc_tb.traffic import random_bytes

LINE = 64
RCD = True
REGMAP = RegisterMap()

# DDR5 RDIMM bring-up, waits scaled down for simulation: reset pulse, RCD control words,
# then the DRAM mode registers of both ranks and sub-channels
BRING_UP = [
    seq_reset(0),
    seq_wait(600),
    seq_reset(1),
    seq_wait(300),
    seq_mrw(0x00, 0x00, rcd=RCD),
    seq_mrw(0x01, 0x00, rcd=RCD),
    seq_mrw(0x04, 0x00, rcd=RCD),
    seq_wait(100),
    seq_mrw(0x00, 0x24),
    seq_mrw(0x02, 0x00),
    seq_mrw(0x08, 0x08, ranks=0b01),
    seq_mrw(0x08, 0x08, ranks=0b10),
    seq_mrw(0x0A, 0x2D, subch=0b01),
    seq_mrw(0x0A, 0x2D, subch=0b10),
    seq_mrw(0x0B, 0x2D, ranks=0),
    seq_mrw(0x0D, 0x01, subch=0),
    seq_mrw(0x0D, 0x02),
    seq_wait(40),
    seq_mrw(0x37, 0x00, ranks=0b10, subch=0b01),
    seq_wait(16),
    seq_done(),
]


async def watch_reset_level(env, on_change):
    """Report every change of dfi_reset_n as (cycle, level)."""
    level = resolve(env.dut.dfi_reset_n)
    while True:
        await RisingEdge(env.dut.clk)
        now = resolve(env.dut.dfi_reset_n)
        if now != level:
            on_change(env.now(), now)
            level = now


def list_acknowledge(env):
    """K of the replay registers as programmed, which a RESET entry waits for after an MRW."""
    replay = env.reg_values.get("REPLAY_CFG", env.regmap["REPLAY_CFG"].reset)
    latency = env.regmap.get_field("REPLAY_CFG", "ALERT_LATENCY", replay)
    return acknowledge_cycles(latency, env.phy.dimm.timing.CWL)


async def load_list(env, entries):
    for index, entry in enumerate(entries):
        await env.write_reg(f"SEQ{index}_ENTRY", entry)


async def start_list(env):
    await env.write_reg("INIT_CTRL", env.regmap.pack("INIT_CTRL", START=1))


async def wait_list_end(env, limit=20000):
    start = env.now()
    while env.now() - start < limit:
        status = await env.read_reg("INIT_STATUS")
        fields = env.regmap.unpack("INIT_STATUS", status)
        if not fields["BUSY"]:
            return fields
    env.scoreboard.error(f"INIT_STATUS.BUSY still 1 after {limit} cycles")
    return env.regmap.unpack("INIT_STATUS", status)


@cocotb.test()
async def bring_up_list(dut):
    """A DDR5 bring-up list runs in order with its waits; nothing else issues before it is done."""
    env = Env(dut, "bring_up_list")
    regmap = env.regmap
    rng = random.Random(501)
    await env.bring_up(skip_init=False)
    checker = InitChecker(BRING_UP, log=env.log, acknowledge=list_acknowledge(env))
    env.phy.command_listeners.append(checker.command)
    watcher = cocotb.start_soon(watch_reset_level(env, checker.reset_level))
    await load_list(env, BRING_UP)

    # Start the list and queue requests that must wait for it
    await start_list(env)
    started = env.now()
    address = line_address(subch=1, rank=1, bg=4, bank=2, row=40, col=9)
    data = random_bytes(rng, LINE)
    write_event = env.masters[0].init_write(address, data, awid=1)
    read_event = env.masters[1].init_read(line_address(subch=0, rank=0, bg=1, row=3), 4 * LINE, arid=2)

    # Refuse list writes, a second start, SKIP and a run-time MRW while the list runs
    env.log.info("checking refusals while the list runs")
    before = await env.read_reg("SEQ5_ENTRY")
    await env.write_reg("SEQ5_ENTRY", before ^ 0xFFFF, expect_error=True)
    await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", START=1), expect_error=True)
    await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", SKIP=1), expect_error=True)
    await env.write_reg("MRW_CMD", regmap.pack("MRW_CMD", ADDR=1, RANKS=1, SUBCH=1), expect_error=True)
    after = await env.read_reg("SEQ5_ENTRY")
    if after != before:
        env.scoreboard.error(f"SEQ5_ENTRY changed from {before:#x} to {after:#x} by a refused write")
    status = regmap.unpack("INIT_STATUS", await env.read_reg("INIT_STATUS"))
    if not status["BUSY"] or status["DONE"]:
        env.scoreboard.error(f"INIT_STATUS {status} while the list runs")

    # Wait for the end and compare
    status = await wait_list_end(env)
    done_at = env.now()
    env.phy.dimm.set_enabled(done_at)
    env.log.info("list ended after %d cycles: %s", done_at - started, status)
    expected_status = {"BUSY": 0, "DONE": 1, "ERR": 0, "POINTER": BRING_UP.index(seq_done())}
    if status != expected_status:
        env.scoreboard.error(f"INIT_STATUS {status} at the end, expected {expected_status}")
    await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", START=1), expect_error=True)

    # The held requests are served once scheduling begins
    await write_event.wait()
    await read_event.wait()
    result = await env.read(2, address, LINE, arid=3)
    if result.data != data:
        env.scoreboard.error("the write held during the list did not land")
    await env.drain()
    watcher.cancel()
    errors = checker.finish()
    modes = sum(len(sub.mode_writes) for sub in env.phy.dimm.subch)
    env.log.info("%d MRW commands seen, %d list errors", modes, len(errors))
    for text in errors:
        env.scoreboard.error(f"command list: {text}")
    env.finish()


@cocotb.test()
async def one_rank_list_and_bad_entry(dut):
    """With one rank the list skips rank 1; an illegal opcode stops it with ERR until SKIP is set."""
    env = Env(dut, "list_errors")
    regmap = env.regmap
    geometry = regmap.pack("GEOMETRY", TWO_RANKS=0)
    await env.bring_up(registers={"GEOMETRY": geometry}, skip_init=False)
    entries = [seq_mrw(0x00, 0x24), seq_wait(20), seq_mrw(0x02, 0x01, ranks=0b10), seq_done()]
    checker = InitChecker(entries, two_ranks=False, log=env.log, acknowledge=list_acknowledge(env))
    env.phy.command_listeners.append(checker.command)
    await load_list(env, entries)
    await start_list(env)
    status = await wait_list_end(env)
    if status["DONE"] != 1 or status["ERR"]:
        env.scoreboard.error(f"INIT_STATUS {status} after a one-rank list")
    for text in checker.finish():
        env.scoreboard.error(f"command list: {text}")

    # Reset and run a list with an illegal opcode
    await env.apply_reset()
    await env.bring_up(reset=False, skip_init=False)
    log = CommandLog(env)
    bad = [seq_mrw(0x00, 0x24, ranks=0b01), seq_illegal(5), seq_mrw(0x02, 0x01), seq_done()]
    await load_list(env, bad)
    await start_list(env)
    status = await wait_list_end(env)
    if status != {"BUSY": 0, "DONE": 0, "ERR": 1, "POINTER": 1}:
        env.scoreboard.error(f"INIT_STATUS {status} after an illegal opcode in entry 1")
    await env.write_reg("MRW_CMD", regmap.pack("MRW_CMD", ADDR=1, RANKS=1, SUBCH=1), expect_error=True)

    # No scheduling until SKIP; then the held read is served
    event = env.masters[0].init_read(line_address(subch=0, rank=0, bg=2, row=5), LINE, arid=1)
    await env.cycles(300)
    if log.select((Cmd.ACT, Cmd.RD, Cmd.REFAB)):
        env.scoreboard.error("commands issued after a list that stopped with ERR, before SKIP")
    await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", SKIP=1))
    env.phy.dimm.set_enabled(env.now())
    await event.wait()

    # A list of 64 entries with no DONE ends with ERR after entry 63
    await env.apply_reset()
    await env.bring_up(reset=False, skip_init=False)
    await load_list(env, [seq_wait(1)] * 64)
    await start_list(env)
    status = await wait_list_end(env)
    if status != {"BUSY": 0, "DONE": 0, "ERR": 1, "POINTER": 63}:
        env.scoreboard.error(f"INIT_STATUS {status} after 64 entries without DONE")
    await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", SKIP=1))
    env.phy.dimm.set_enabled(env.now())
    await env.drain()
    env.finish()


def expected_mode_writes(command, two_ranks=True):
    """MRWs per sub-channel, in rank order, for one MRW_CMD value."""
    fields = REGMAP.unpack("MRW_CMD", command)
    ranks = [r for r in range(2 if two_ranks else 1) if (fields["RANKS"] >> r) & 1]
    mode_write = (fields["RCD"], fields["ADDR"], fields["DATA"])
    return {s: [(r,) + mode_write for r in ranks] for s in range(2) if (fields["SUBCH"] >> s) & 1}


@cocotb.test()
async def run_time_mode_register_writes(dut):
    """MRW_CMD under traffic and to sleeping ranks issues exactly its MRWs, and a second write waits its turn."""
    env = Env(dut, "run_time_mrw")
    regmap = env.regmap
    rng = random.Random(502)
    await env.bring_up()
    log = CommandLog(env)

    async def write_mrw(value, refuse_second=False):
        seen = [len(sub.mode_writes) for sub in env.phy.dimm.subch]
        await env.write_reg("MRW_CMD", value)
        if refuse_second:
            await env.write_reg("MRW_CMD", value ^ 0xFF, expect_error=True)
        await env.poll_field("MRW_STATUS", "BUSY", 0)
        for subch, wanted in expected_mode_writes(value).items():
            got = [entry[1:] for entry in env.phy.dimm.subch[subch].mode_writes[seen[subch]:]]
            got = [(rank, int(rcd), address, data) for rank, rcd, address, data in got]
            if got != wanted:
                env.scoreboard.error(f"MRW_CMD {value:#010x}: sub-channel {subch} issued {got}, expected {wanted}")
        for subch in range(2):
            if subch not in expected_mode_writes(value) and len(env.phy.dimm.subch[subch].mode_writes) > seen[subch]:
                env.scoreboard.error(f"MRW_CMD {value:#010x}: MRW on sub-channel {subch}, which was not selected")

    # Issue mode-register writes while four ports run
    until = env.now() + 4000
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0, 1]))
             for port in range(4)]
    for index in range(8):
        await env.cycles(rng.randrange(100, 400))
        value = regmap.pack("MRW_CMD", ADDR=rng.randrange(256), DATA=rng.randrange(256), RANKS=rng.randrange(1, 4),
                            SUBCH=rng.randrange(1, 4), RCD=rng.randrange(2))
        env.log.info("run-time MRW %d: %#010x", index, value)
        await write_mrw(value)
    await Combine(*tasks)
    await env.drain()

    # Wake sleeping ranks for an MRW
    await env.write_reg("PD_IDLE", 16)
    await env.write_reg("SR_IDLE", 64)
    for state in ("selfrefresh", "powerdown"):
        if state == "powerdown":
            await env.write_reg("SR_IDLE", 0)
        await env.cycles(400)
        for subch in range(2):
            for rank in range(2):
                if log.state_at(subch, rank, 4 * env.now()) != state:
                    env.scoreboard.error(f"sub-channel {subch} rank {rank} is not in {state} after 400 idle cycles")
        seen = len(log.entries)
        value = regmap.pack("MRW_CMD", ADDR=0x0D, DATA=0x11, RANKS=3, SUBCH=3)
        env.log.info("run-time MRW to ranks in %s", state)

        # Self-refresh exit takes tXS, so a second write right after the first finds BUSY set
        await write_mrw(value, refuse_second=state == "selfrefresh")
        exit_kind = Cmd.SRX if state == "selfrefresh" else Cmd.PDX
        for subch in range(2):
            for rank in range(2):
                kinds = [c.kind for s, _, c in log.entries[seen:] if s == subch and c.rank == rank]
                if exit_kind not in kinds or Cmd.MRW not in kinds or kinds.index(exit_kind) > kinds.index(Cmd.MRW):
                    env.scoreboard.error(f"sub-channel {subch} rank {rank} in {state}: commands "
                                         f"{[k.name for k in kinds[:6]]} do not wake the rank before the MRW")
    await env.write_reg("PD_IDLE", 0)
    await env.write_reg("SR_IDLE", 0)
    await env.drain()
    env.finish()


@cocotb.test()
async def reset_pulse_width_follows_wait(dut):
    """A WAIT after a RESET entry holds the next entry, RESET included, for its cycles after dfi_reset_n changes."""
    env = Env(dut, "reset_pulse")
    await env.bring_up(skip_init=False)
    pulses = (1, 7, 40)
    entries = []
    for width in pulses:
        entries += [seq_reset(0), seq_wait(width), seq_reset(1), seq_wait(width)]
    entries += [seq_mrw(0x00, 0x24), seq_done()]
    checker = InitChecker(entries, log=env.log, acknowledge=list_acknowledge(env))
    env.phy.command_listeners.append(checker.command)
    changes = []

    # Record every change of dfi_reset_n for the checker and for the pulse widths
    def on_change(cycle, level):
        changes.append((cycle, level))
        checker.reset_level(cycle, level)

    watcher = cocotb.start_soon(watch_reset_level(env, on_change))
    await load_list(env, entries)
    await start_list(env)
    status = await wait_list_end(env)
    env.phy.dimm.set_enabled(env.now())
    watcher.cancel()

    # Each low and high level lasts at least its WAIT
    widths = [later[0] - earlier[0] for earlier, later in zip(changes, changes[1:])]
    env.log.info("dfi_reset_n changes %s, levels lasted %s cycles", changes, widths)
    wanted = [width for width in pulses for _ in range(2)][:len(widths)]
    if len(changes) != 2 * len(pulses):
        env.scoreboard.error(f"{len(changes)} changes of dfi_reset_n, the list has {2 * len(pulses)}")
    for seen, width in zip(widths, wanted):
        if seen < width:
            env.scoreboard.error(f"dfi_reset_n level lasted {seen} cycles after a WAIT of {width}")
    if status["DONE"] != 1 or status["ERR"]:
        env.scoreboard.error(f"INIT_STATUS {status} at the end of the list")
    for text in checker.finish():
        env.scoreboard.error(f"command list: {text}")
    env.finish()

"""ALERT replay of power, mode-register and limited activate commands."""

import random

import cocotb
from cocotb.triggers import Combine, RisingEdge

from mdc_tb.commands import STATUS_CODE, line_address, rank_traffic
from mdc_tb.ddr5 import PHASES, Cmd, InitChecker, seq_done, seq_mrw, seq_reset, seq_wait
from mdc_tb.env import Env, resolve
from mdc_tb.rcd import fit, on_command
from mdc_tb.traffic import random_bytes
from test_top_replay import bring_up, settle, wait_for, wait_replays, window_of

LINE = 64
LATENCY = 64
SHORT_LATENCY = 16
RANK_FIELDS = {(0, 0): "A_RANK0", (0, 1): "A_RANK1", (1, 0): "B_RANK0", (1, 1): "B_RANK1"}
RESUME_LIMIT = 64


def tck(env):
    return PHASES * env.now()


def of_rank(subch, rank):
    return lambda seen: seen.subch == subch and seen.command.rank == rank


def model_states(env):
    return {key: STATUS_CODE[env.phy.dimm.subch[key[0]].ranks[key[1]].power] for key in RANK_FIELDS}


async def check_power_states(env, rcd, what):
    """POWER_STATUS agrees with the state the device model reached, once no replay is owed."""
    await wait_replays(env, rcd)
    for _ in range(8):
        before = model_states(env)
        value = await env.read_reg("POWER_STATUS")
        if model_states(env) != before:
            continue
        status = {key: env.regmap.get_field("POWER_STATUS", name, value) for key, name in RANK_FIELDS.items()}
        if status != before:
            env.scoreboard.error(f"{what}: POWER_STATUS {status}, the device reached {before}")
        return status
    env.scoreboard.error(f"{what}: the device state kept changing while POWER_STATUS was read")
    return None


def check_resume(env, rcd):
    for event in rcd.events:
        if event.resume_cycles is not None and event.resume_cycles > RESUME_LIMIT:
            env.scoreboard.error(f"ALERT at cycle {event.alert_cycle} on {event.bad_kind}: first replayed command "
                                 f"{event.resume_cycles} cycles later, limit {RESUME_LIMIT}")


async def wake_and_settle(env, rcd, timers=("SR_IDLE", "PD_IDLE")):
    """Check the resume bound, clear the idle timers so every rank wakes, and settle."""
    check_resume(env, rcd)
    for timer in timers:
        await env.write_reg(timer, 0)
    await env.cycles(100)
    await settle(env, rcd)


async def hit(env, rcd, picker, trigger=None, limit=3000, what="the command"):
    """Give the picked command bad parity, run the trigger, and wait for the ALERT and its replay."""
    before = len(rcd.events)
    rcd.add_fault(picker)
    task = cocotb.start_soon(trigger()) if trigger is not None else None
    found = await wait_for(env, lambda: len(rcd.events) > before, limit, f"an ALERT on {what}")
    if task is not None:
        await task
    if not found:
        rcd.clear_faults()
        return None
    await wait_replays(env, rcd)
    event = rcd.events[before]
    env.log.info("ALERT on %s %s at tCK %d, %d commands discarded, first copy %s cycles after the ALERT",
                 "AB"[event.bad_subch], event.bad_kind, event.bad, event.window, event.resume_cycles)
    return event


async def read_back(env, rng, port, subch, rank, data=None):
    """Read a line of a rank, after writing it when data is given; the scoreboard checks the data."""
    address = line_address(subch=subch, rank=rank, bg=rng.randrange(8), bank=rng.randrange(4),
                           row=rng.randrange(256), col=rng.randrange(128))
    if data is not None:
        await env.write(port, address, data, awid=port)
    start = env.now()
    await env.read(port, address, LINE, arid=port)
    return env.now() - start


async def wait_state(env, subch, rank, state, limit=3000):
    return await wait_for(env, lambda: env.phy.dimm.subch[subch].ranks[rank].power == state, limit,
                          f"sub-channel {'AB'[subch]} rank {rank} in {state}")


async def entry_and_exit_replays(env, rcd, rng, entry, leave, state, ranks):
    """Bad parity on the entry and then the exit of one rank, for each rank given in turn."""
    for subch, rank in ranks:
        where = f"sub-channel {'AB'[subch]} rank {rank}"

        # Hit the entry after a write, so that the idle timer runs out with every rank idle
        env.log.info("%s: parity error on %s", where, entry.name)
        data = random_bytes(rng, LINE)
        event = await hit(env, rcd, on_command(kind=entry, after=tck(env), match=of_rank(subch, rank)),
                          lambda: read_back(env, rng, 0, subch, rank, data), what=f"{entry.name} of {where}")
        if event is None:
            continue
        await wait_state(env, subch, rank, state)
        await check_power_states(env, rcd, f"after the {entry.name} of {where}")

        # Hit the exit that a read causes
        env.log.info("%s: parity error on %s", where, leave.name)
        latency = {}

        async def wake():
            latency["read"] = await read_back(env, rng, 1, subch, rank)

        await hit(env, rcd, on_command(kind=leave, after=tck(env), match=of_rank(subch, rank)), wake,
                  what=f"{leave.name} of {where}")
        env.log.info("%s: read through the %s replay took %s cycles", where, leave.name, latency.get("read"))
        await wait_state(env, subch, rank, state)
        await check_power_states(env, rcd, f"after the {leave.name} of {where}")


async def single_rank_power_down_replays(env, rcd, rng):
    """Bad parity on the PDE and then the PDX of one rank, for two ranks in turn."""
    await entry_and_exit_replays(env, rcd, rng, Cmd.PDE, Cmd.PDX, "powerdown", ((0, 0), (1, 1)))


@cocotb.test()
async def alert_on_power_down_entry_and_exit(dut):
    """Bad parity on PDE, then on PDX; the rank ends in the right state and serves reads."""
    env = Env(dut, "alert_pd")
    rcd = fit(env, LATENCY)
    await bring_up(env, rcd, latency=LATENCY, registers={"PD_IDLE": 16})
    await single_rank_power_down_replays(env, rcd, random.Random(2101))
    await wake_and_settle(env, rcd, ("PD_IDLE",))


async def every_rank_window(env, rcd, rng, kind, state):
    """Wake all four ranks together and give the first following entry bad parity, so its window holds the others."""
    env.log.info("all ranks: parity error on the first %s after a write and a read to every rank", kind.name)

    async def every_rank():
        await Combine(*[cocotb.start_soon(read_back(env, rng, 2 * subch + rank, subch, rank, random_bytes(rng, LINE)))
                        for subch in range(2) for rank in range(2)])

    event = await hit(env, rcd, on_command(kind=kind, after=tck(env) + 40), every_rank, what=f"the first {kind.name}")
    if event is not None:
        kinds = [command.kind.name for _, _, command in window_of(rcd, event)]
        env.log.info("the window of the first %s held %s", kind.name, kinds)
        if kinds.count(kind.name) < 2:
            env.scoreboard.error(f"the window of the first {kind.name} held {kinds}, so no good {kind.name} was "
                                 f"replayed")
    for key in RANK_FIELDS:
        await wait_state(env, key[0], key[1], state)
    await check_power_states(env, rcd, f"after the {kind.name} window of every rank")


@cocotb.test()
async def alert_on_power_down_window_of_every_rank(dut):
    """Bad parity on the first of the PDEs, then of the SREs, that every rank issues after a write and a read each."""
    env = Env(dut, "alert_pd_window")
    rcd = fit(env, LATENCY)
    await bring_up(env, rcd, latency=LATENCY, registers={"PD_IDLE": 16})
    rng = random.Random(2106)
    await env.cycles(200)
    await every_rank_window(env, rcd, rng, Cmd.PDE, "powerdown")

    # The idle count has passed SR_IDLE already, so each rank leaves power-down for self-refresh at once
    await env.write_reg("SR_IDLE", 120)
    await every_rank_window(env, rcd, rng, Cmd.SRE, "selfrefresh")
    await wake_and_settle(env, rcd)


@cocotb.test()
async def alert_on_self_refresh_entry_and_exit(dut):
    """Bad parity on SRE, then on SRX; the rank ends in the right state and serves reads."""
    env = Env(dut, "alert_sr")
    rcd = fit(env, LATENCY)
    await bring_up(env, rcd, latency=LATENCY, registers={"PD_IDLE": 16, "SR_IDLE": 96})
    rng = random.Random(2102)
    await entry_and_exit_replays(env, rcd, rng, Cmd.SRE, Cmd.SRX, "selfrefresh", ((1, 0), (0, 1)))
    check_resume(env, rcd)
    await env.write_reg("SR_IDLE", 0)
    await env.write_reg("PD_IDLE", 0)
    await settle(env, rcd)


def expected_mode_writes(regmap, command):
    fields = regmap.unpack("MRW_CMD", command)
    ranks = [r for r in range(2) if (fields["RANKS"] >> r) & 1]
    mode_write = (bool(fields["RCD"]), fields["ADDR"], fields["DATA"])
    return {s: [(r,) + mode_write for r in ranks] for s in range(2) if (fields["SUBCH"] >> s) & 1}


async def mode_write(env, value):
    """Write MRW_CMD, wait for BUSY to clear and return the MRWs each sub-channel delivered."""
    seen = [len(sub.mode_writes) for sub in env.phy.dimm.subch]
    await env.write_reg("MRW_CMD", value)
    await env.poll_field("MRW_STATUS", "BUSY", 0)
    return seen


def check_mode_writes(env, value, seen):
    for subch in range(2):
        got = [entry[1:] for entry in env.phy.dimm.subch[subch].mode_writes[seen[subch]:]]
        wanted = expected_mode_writes(env.regmap, value).get(subch, [])
        if got != wanted:
            env.scoreboard.error(f"MRW_CMD {value:#010x}: sub-channel {'AB'[subch]} delivered {got}, "
                                 f"expected {wanted} once each")


@cocotb.test()
async def alert_on_run_time_mode_register_write(dut):
    """Bad parity on run-time MRWs under traffic, on the second rank's MRW and on one to a sleeping rank."""
    env = Env(dut, "alert_mrw")
    rcd = fit(env, SHORT_LATENCY)
    await bring_up(env, rcd, latency=SHORT_LATENCY)
    regmap = env.regmap
    rng = random.Random(2103)
    until = env.now() + 2500
    tasks = [cocotb.start_soon(rank_traffic(env, port, random.Random(rng.random()), until, [0, 1]))
             for port in range(4)]

    # MRW to both ranks and sub-channels, bad parity on the first and then on a rank 1 MRW
    for number, match in enumerate((of_rank(0, 0), of_rank(1, 1))):
        await env.cycles(300)
        value = regmap.pack("MRW_CMD", ADDR=0x20 + number, DATA=rng.randrange(256), RANKS=3, SUBCH=3)
        env.log.info("run-time MRW %#010x under traffic, parity error on one of its MRWs", value)
        before = len(rcd.events)
        rcd.add_fault(on_command(kind=Cmd.MRW, after=tck(env), match=match))
        seen = await mode_write(env, value)
        await wait_replays(env, rcd)
        if len(rcd.events) == before:
            env.scoreboard.error(f"MRW_CMD {value:#010x}: no ALERT on its MRW")
            rcd.clear_faults()

        # BUSY can clear while an MRW is still held in the freeze, so give it time to reach the device
        await env.cycles(40)
        check_mode_writes(env, value, seen)
    await Combine(*tasks)
    await env.drain()

    # Put every rank in self-refresh and hit the SRX and the MRW that follows it
    await env.write_reg("PD_IDLE", 16)
    await env.write_reg("SR_IDLE", 64)
    await wait_state(env, 0, 1, "selfrefresh")
    await env.cycles(50)
    for kind in (Cmd.SRX, Cmd.MRW):
        await wait_state(env, 0, 1, "selfrefresh")
        value = regmap.pack("MRW_CMD", ADDR=0x0D, DATA=rng.randrange(256), RANKS=2, SUBCH=1)
        env.log.info("run-time MRW %#010x to rank 1 in self-refresh, parity error on its %s", value, kind.name)
        before = len(rcd.events)
        rcd.add_fault(on_command(kind=kind, after=tck(env), match=of_rank(0, 1)))
        seen = await mode_write(env, value)
        await wait_replays(env, rcd)
        if len(rcd.events) == before:
            env.scoreboard.error(f"no ALERT on the {kind.name} of a run-time MRW to a sleeping rank")
            rcd.clear_faults()
        check_mode_writes(env, value, seen)
        await check_power_states(env, rcd, f"after the {kind.name} of a run-time MRW")
    check_resume(env, rcd)
    await env.write_reg("SR_IDLE", 0)
    await env.write_reg("PD_IDLE", 0)
    await read_back(env, rng, 2, 0, 1, random_bytes(rng, LINE))
    await settle(env, rcd)


async def watch_reset_level(env, checker):
    level = resolve(env.dut.dfi_reset_n)
    while True:
        await RisingEdge(env.dut.clk)
        now = resolve(env.dut.dfi_reset_n)
        if now != level:
            checker.reset_level(env.now(), now)
            level = now


async def run_list(env, rcd, entries, picker, name):
    """Run a command list with one bad MRW; the device must receive the list in order with its waits."""
    checker = InitChecker(entries, log=env.log, acknowledge=rcd.acknowledge_cycles,
                          freezes=lambda: [(event.alert_cycle, event.cycle_shift) for event in rcd.events])
    env.phy.dimm.delivered_listeners.append(checker.command)
    watcher = cocotb.start_soon(watch_reset_level(env, checker))
    for index, entry in enumerate(entries):
        await env.write_reg(f"SEQ{index}_ENTRY", entry)
    rcd.add_fault(picker)
    before = len(rcd.events)
    await env.write_reg("INIT_CTRL", env.regmap.pack("INIT_CTRL", START=1))
    for _ in range(400):
        status = env.regmap.unpack("INIT_STATUS", await env.read_reg("INIT_STATUS"))
        if not status["BUSY"]:
            break
        await env.cycles(8)
    env.phy.dimm.set_enabled(env.now())
    await wait_replays(env, rcd)
    watcher.cancel()
    env.phy.dimm.delivered_listeners.remove(checker.command)
    if status != {"BUSY": 0, "DONE": 1, "ERR": 0, "POINTER": entries.index(seq_done())}:
        env.scoreboard.error(f"{name}: INIT_STATUS {status} at the end of the list")
    if len(rcd.events) == before:
        env.scoreboard.error(f"{name}: the list's MRW found no parity error")
        rcd.clear_faults()
    for text in checker.finish():
        env.scoreboard.error(f"{name}: command list at the device: {text}")


def list_mrw(address, rank):
    return lambda seen: seen.command.kind == Cmd.MRW and seen.command.mr_addr == address and \
        seen.command.rank == rank and seen.subch == 0


# Back-to-back MRWs, then an MRW right before a WAIT, then before a RESET entry
LIST_ORDER = [
    seq_mrw(0x00, 0x00, rcd=True),
    seq_mrw(0x01, 0x00, rcd=True),
    seq_mrw(0x04, 0x00, rcd=True),
    seq_mrw(0x0D, 0x02),
    seq_done(),
]
LIST_WAIT = [
    seq_mrw(0x00, 0x24),
    seq_mrw(0x02, 0x00, ranks=0b10),
    seq_wait(60),
    seq_mrw(0x08, 0x08),
    seq_done(),
]
LIST_RESET = [
    seq_mrw(0x00, 0x24, ranks=0b01),
    seq_reset(0),
    seq_wait(40),
    seq_reset(1),
    seq_wait(20),
    seq_mrw(0x08, 0x08),
    seq_done(),
]


async def list_case(dut, name, entries, picker):
    env = Env(dut, name)
    rcd = fit(env, LATENCY)
    rcd.configure(latency=LATENCY)
    await env.bring_up(registers={"REPLAY_CFG": env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=LATENCY,
                                                                 ALERT_LIMIT=4)}, skip_init=False)
    await run_list(env, rcd, entries, picker, name)
    rng = random.Random(2104)
    for rank in range(2):
        await read_back(env, rng, rank, rank, rank, random_bytes(rng, LINE))
    check_resume(env, rcd)
    await settle(env, rcd)


@cocotb.test()
async def alert_on_init_list_mrw(dut):
    """Bad parity on an MRW of the command list with more MRWs right behind it."""
    await list_case(dut, "alert_list_mrw", LIST_ORDER, list_mrw(0x01, 0))


@cocotb.test()
async def alert_on_init_list_mrw_before_wait(dut):
    """Bad parity on the last MRW before a WAIT: the next MRW keeps the WAIT after the copy."""
    await list_case(dut, "alert_list_wait", LIST_WAIT, list_mrw(0x02, 1))


@cocotb.test()
async def alert_on_init_list_mrw_before_reset(dut):
    """Bad parity on the MRW right before a RESET entry: dfi_reset_n may change only after its copy."""
    await list_case(dut, "alert_list_reset", LIST_RESET, list_mrw(0x00, 0))


@cocotb.test()
async def limiter_sub_window_frozen_in_replay(dut):
    """Activates to one bank group around ALERTs with L 64, CL 123 and CWL 16 stay within the limiter."""
    env = Env(dut, "alert_limiter")
    rcd = fit(env, 64)
    regmap = env.regmap
    registers = {
        "T_CL": 123,
        "T_CWL": 16,
        "T_RDWR": 123 - 16 + 8 + 2,
        "HAMMER_WINDOW": regmap.pack("HAMMER_WINDOW", SUB_CYCLES=4),
        "HAMMER_LIMIT": regmap.pack("HAMMER_LIMIT", ACTS=3),
    }
    await bring_up(env, rcd, latency=64, registers=registers)
    rng = random.Random(2105)
    stop = {"now": False}

    # Row misses to bank group 0 of rank 0 keep the limiter busy on both sub-channels
    async def bank_group_reads(port, local):
        while not stop["now"]:
            address = line_address(subch=local.randrange(2), rank=0, bg=0, bank=local.randrange(4),
                                   row=local.randrange(1 << 12), col=local.randrange(128))
            await env.read(port, address, LINE, arid=port)

    tasks = [cocotb.start_soon(bank_group_reads(port, random.Random(rng.random()))) for port in range(3)]
    await env.cycles(300)
    for number in range(4):
        env.log.info("round %d: parity error on an ACT to bank group 0", number)
        await hit(env, rcd, on_command(kind=Cmd.ACT, after=tck(env), skip=2,
                                       match=lambda seen: seen.command.bg == 0 and seen.command.rank == 0),
                  what="an ACT to bank group 0")
        await env.cycles(200)
    stop["now"] = True
    await Combine(*tasks)

    # The limiter must have been the bound, or the case says nothing
    windows = [event.window for event in rcd.events]
    fullest = max(sub.max_bg_window for sub in env.phy.dimm.subch)
    env.log.info("%d ALERTs with %s commands discarded; at most %d activates to one bank group in 8 sub-windows",
                 len(rcd.events), windows, fullest)
    if fullest < 3:
        env.scoreboard.error(f"at most {fullest} activates in 8 sub-windows, so the limiter of 3 never bound")
    check_resume(env, rcd)
    await settle(env, rcd)


@cocotb.test()
async def failed_replay_in_list_still_resets(dut):
    """A replay that fails on a list MRW leaves the RESET entries after it free to run."""
    env = Env(dut, "failed_list_reset")
    rcd = fit(env, LATENCY, limit=1)
    await env.bring_up(registers={"REPLAY_CFG": env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=LATENCY,
                                                                 ALERT_LIMIT=1)}, skip_init=False)
    entries = [seq_mrw(0x00, 0x24), seq_reset(0), seq_wait(30), seq_reset(1), seq_done()]
    changes = []

    async def watch():
        level = resolve(env.dut.dfi_reset_n)
        while True:
            await RisingEdge(env.dut.clk)
            now = resolve(env.dut.dfi_reset_n)
            if now != level:
                changes.append((env.now(), now))
                level = now

    watcher = cocotb.start_soon(watch())
    for index, entry in enumerate(entries):
        await env.write_reg(f"SEQ{index}_ENTRY", entry)
    rcd.add_fault(on_command(kind=Cmd.MRW, match=of_rank(0, 0)))
    await env.write_reg("INIT_CTRL", env.regmap.pack("INIT_CTRL", START=1))
    await wait_for(env, lambda: len(changes) >= 2, 400, "both RESET entries after the failed replay")
    await env.cycles(20)
    watcher.cancel()
    status = env.regmap.unpack("INIT_STATUS", await env.read_reg("INIT_STATUS"))
    event = rcd.events[0] if rcd.events else None
    env.log.info("ALERT in cycle %s, fails %s; dfi_reset_n changes %s; INIT_STATUS %s",
                 None if event is None else event.alert_cycle, None if event is None else event.fails, changes, status)
    if event is None or not event.fails:
        env.scoreboard.error("the list MRW did not fail the replay")
    if [level for _, level in changes] != [0, 1] or (len(changes) == 2 and changes[1][0] - changes[0][0] < 30):
        env.scoreboard.error(f"dfi_reset_n changes {changes}, expected a low pulse of at least 30 cycles")
    if status["BUSY"] or status["ERR"] or not status["DONE"]:
        env.scoreboard.error(f"INIT_STATUS {status} after the list, expected DONE")
    await settle(env, rcd, contents=False)


@cocotb.test()
async def wake_request_during_replay_freeze(dut):
    """A read for a rank in power-down arrives during a replay freeze; its PDX keeps the exit bound outside the freeze."""
    env = Env(dut, "wake_in_freeze")
    rcd = fit(env, LATENCY)
    await bring_up(env, rcd, latency=LATENCY, registers={"PD_IDLE": 16})
    rng = random.Random(2107)
    stop = {"now": False}
    sent = []

    # Keep rank 0 of sub-channel A busy, so that rank 1 sleeps and an ACT of rank 0 can take the parity error
    async def rank0_reads(port, local):
        while not stop["now"]:
            address = line_address(subch=0, rank=0, bg=local.randrange(8), bank=local.randrange(4),
                                   row=local.randrange(64), col=local.randrange(128))
            await env.read(port, address, LINE, arid=port)

    async def wake_rank1(delay):
        await env.cycles(delay)
        sent.append(env.now())
        await read_back(env, rng, 3, 0, 1)

    def pick(seen):
        if seen.command.kind != Cmd.ACT or seen.subch != 0 or seen.command.rank != 0:
            return False
        if env.phy.dimm.subch[0].ranks[1].power != "powerdown":
            return False
        cocotb.start_soon(wake_rank1(delays[len(rcd.events) % len(delays)]))
        return True

    # Send the read at the parity error, and later so that it is admitted inside the freeze
    delays = (0, 10, 16, 22)
    tasks = [cocotb.start_soon(rank0_reads(port, random.Random(rng.random()))) for port in range(2)]
    await env.cycles(300)
    rounds = 0
    for number in range(len(delays)):
        start = tck(env)
        await hit(env, rcd, pick, what="an ACT of rank 0 while rank 1 sleeps")
        if not sent:
            continue
        event = rcd.events[-1]

        # Admission takes up to 16 cycles; the 4-cycle exit bound skips cycles A + 1 to A + 3 + S
        latest = sent[-1] + 16 + 4 + event.cycle_shift + 3
        while env.now() <= latest + 1:
            await env.cycles(1)
        wakes = [t for t, s, c, _ in rcd.history if s == 0 and c.kind == Cmd.PDX and c.rank == 1 and t >= start]
        first = min(wakes) // PHASES if wakes else None
        env.log.info("round %d: read for rank 1 sent in cycle %d, ALERT in cycle %d, S %d, PDX first shown in cycle %s, "
                     "bound %d", number, sent[-1], event.alert_cycle, event.cycle_shift, first, latest)
        if sent[-1] <= event.alert_cycle + 2 + event.cycle_shift:
            rounds += 1
        if first is None or first > latest:
            env.scoreboard.error(f"round {number}: PDX of rank 1 in cycle {first}, bound {latest}")
        sent.clear()
        await wait_state(env, 0, 1, "powerdown")
        await env.cycles(100)
    stop["now"] = True
    await Combine(*tasks)
    env.log.info("%d of %d wake-up reads were sent before the replay ended", rounds, len(delays))
    if not rounds:
        env.scoreboard.error("no wake-up read met a replay freeze, so the case was not reached")
    await wake_and_settle(env, rcd, ("PD_IDLE",))

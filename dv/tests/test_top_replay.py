"""Top-level tests of the ALERT replay."""

import os
import random
import re

import cocotb
from cocotb.triggers import Combine, RisingEdge

from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.phy import resolve
from mdc_tb.rcd import at_random, fit, on_command, persistent
from mdc_tb.refmodel import RESP_NAMES, RESP_SLVERR
from mdc_tb.traffic import Outstanding, RandomMix, random_bytes, random_traffic

LINE = 64
LATENCY = 16
COLUMN = (Cmd.RD, Cmd.WR)
SEED = os.environ.get("MDC_SEED")
FAILED_AFTER = 2
ROW = (Cmd.ACT, Cmd.PRE, Cmd.PRESB, Cmd.PREAB, Cmd.REFAB, Cmd.REFSB, Cmd.RFMAB, Cmd.RFMSB)


def seed(default):
    """The fixed seed of a case, or MDC_SEED when it is set."""
    return default if SEED is None else int(SEED)


def line_address(subch=0, rank=0, bg=0, bank=0, row=0, col=0):
    """Byte address of a line under the linear map with two ranks and no fold."""
    index = subch | (bg << 1) | (col << 4) | (bank << 11) | (rank << 13) | (row << 14)
    return index * LINE


def anywhere(rng, rows=64, first_row=0):
    return line_address(subch=rng.randrange(2), rank=rng.randrange(2), bg=rng.randrange(8),
                        bank=rng.randrange(4), row=first_row + rng.randrange(rows), col=rng.randrange(128))


async def bring_up(env, rcd, latency=LATENCY, limit=4, registers=None, map_cfg=None, reset=True, clear=None,
                   programmed_latency=None, programmed_limit=None):
    """Program the replay registers with the rest and tell the RCD model the values they act as."""
    field_latency = latency if programmed_latency is None else programmed_latency
    field_limit = limit if programmed_limit is None else programmed_limit
    programmed = {"REPLAY_CFG": env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=field_latency, ALERT_LIMIT=field_limit)}
    if clear is not None:
        programmed["REPLAY_CLEAR"] = env.regmap.pack("REPLAY_CLEAR", ADDR=clear[0], DATA=clear[1])
    programmed.update(registers or {})
    word = env.regmap.unpack("REPLAY_CLEAR", programmed.get("REPLAY_CLEAR", env.regmap["REPLAY_CLEAR"].reset))
    rcd.configure(latency=latency, limit=limit, clear_address=word["ADDR"], clear_data=word["DATA"])
    rcd.clear_faults()
    await env.bring_up(registers=programmed, map_cfg=map_cfg, reset=reset)


async def started(dut, name, latency=LATENCY, limit=4, registers=None, alert_width=1, clear=None):
    env = Env(dut, name)
    rcd = fit(env, latency, alert_width=alert_width, limit=limit)
    await bring_up(env, rcd, latency, limit, registers, clear=clear)
    return env, rcd


def tck(env):
    return PHASES * env.now()


async def wait_all(events):
    if events:
        await Combine(*[event.wait() for event in events])


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return True
        await env.cycles(1)
    env.scoreboard.error(f"{what} did not happen within {limit} cycles")
    return False


async def wait_replays(env, rcd, limit=2000):
    """Wait until no parity error is held and every owed command has reached the device."""
    return await wait_for(env, lambda: not rcd.replaying, limit, "the replay")


def log_events(env, rcd, events=None):
    for event in rcd.events if events is None else events:
        env.log.info(
            "ALERT: bad %s %s at tCK %d (cycle %d phase %d), falling edge cycle %d phase %d, %d discarded, "
            "clear at tCK %s, first copy at tCK %s (%s cycles after the ALERT), S %d cycles, %s%s%s",
            "AB"[event.bad_subch], event.bad_kind, event.bad, event.bad_cycle, event.bad % PHASES,
            event.alert_cycle, event.alert % PHASES, event.window, event.clear, event.first_copy,
            event.resume_cycles, event.cycle_shift, f"{event.consecutive} consecutive before",
            ", during a replay" if event.during_replay else "", ", fails the replay" if event.fails else "",
        )
    env.log.info("RCD: %s", rcd.summary())


def window_of(rcd, event):
    """Commands the RCD discarded for one ALERT, as (subch, tCK, command)."""
    following = [e.bad for e in rcd.events if e.bad > event.bad]
    end = min(following) if following else 1 << 60
    return [entry for entry in rcd.discarded if event.bad <= entry[1] < end]


async def check_registers(env, rcd):
    """Compare the replay status and counters with the RCD model's prediction."""
    regmap = env.regmap
    events = rcd.epoch()
    status = regmap.unpack("REPLAY_STATUS", await env.read_reg("REPLAY_STATUS"))
    alerts = await env.read_reg("REPLAY_ALERTS")
    commands = await env.read_reg("REPLAY_COMMANDS")
    interrupts = regmap.unpack("INT_STATUS", await env.read_reg("INT_STATUS"))
    env.log.info("REPLAY_STATUS %s, REPLAY_ALERTS %d, REPLAY_COMMANDS %d, INT_STATUS.REPLAY_FAIL %d",
                 status, alerts, commands, interrupts["REPLAY_FAIL"])
    if alerts != len(events):
        env.scoreboard.error(f"REPLAY_ALERTS reads {alerts}, the RCD raised {len(events)} ALERTs since reset")
    if status["FAILED"] != int(rcd.failed) or interrupts["REPLAY_FAIL"] != int(rcd.failed):
        env.scoreboard.error(f"REPLAY_STATUS.FAILED {status['FAILED']} and INT_STATUS.REPLAY_FAIL "
                             f"{interrupts['REPLAY_FAIL']}, expected {int(rcd.failed)}")
    if rcd.failed:
        return
    if status["ACTIVE"]:
        env.scoreboard.error("REPLAY_STATUS.ACTIVE reads 1 with every replay complete")
    consecutive = rcd.expected_consecutive(env.now())
    if status["CONSECUTIVE"] != consecutive:
        env.scoreboard.error(f"REPLAY_STATUS.CONSECUTIVE reads {status['CONSECUTIVE']}, expected {consecutive}")
    if any(event.interrupted for event in events):
        env.log.info("REPLAY_COMMANDS not compared: a replay was cut short by another ALERT")
        return
    replayed = sum(event.replayed for event in events)
    if commands != replayed:
        env.scoreboard.error(f"REPLAY_COMMANDS reads {commands}, {replayed} commands appeared in the replay cycles")


def trace_errors(env, rcd, before=160, after=40, count=3):
    """Log the DFI commands around the first device timing errors, with what the RCD did to each."""
    shown = 0
    for text in env.phy.dimm.errors:
        found = re.search(r"tCK (\d+)", text)
        if found is None or "violated" not in text:
            continue
        t = int(found.group(1))
        env.log.info("DFI around %s:\n%s", text, "\n".join(rcd.trace(t - before, t + after)))
        shown += 1
        if shown == count:
            return


async def check_active(env, rcd, event):
    """Read REPLAY_STATUS while the replay of an ALERT is still unacknowledged."""
    done = event.alert_cycle + event.cycle_shift + rcd.acknowledge_cycles
    while env.now() < event.alert_cycle + 2:
        await env.cycles(1)
    start = env.now()
    status = env.regmap.unpack("REPLAY_STATUS", await env.read_reg("REPLAY_STATUS"))
    end = env.now()
    env.log.info("REPLAY_STATUS %s read in cycles %d to %d, ALERT in cycle %d, replay acknowledged after cycle %d",
                 status, start, end, event.alert_cycle, done)
    if end >= done:
        env.scoreboard.error("REPLAY_STATUS was read too late to see an active replay")
    elif status["ACTIVE"] != 1 or status["CONSECUTIVE"] != event.consecutive + 1:
        env.scoreboard.error(f"REPLAY_STATUS {status} during a replay, expected ACTIVE 1 and CONSECUTIVE "
                             f"{event.consecutive + 1}")


async def complete_all(env, limit, what):
    """Wait for every accepted request to complete, and list the ones that do not."""
    for _ in range(limit // 16):
        if not env.scoreboard.outstanding():
            return True
        await env.cycles(16)
    for port in env.scoreboard.ports:
        for burst in list(port.writes) + list(port.reads):
            kind = "write" if hasattr(burst, "data_done") else "read"
            received = "" if kind == "write" else f", {burst.received} of {burst.length + 1} beats received"
            identifier = burst.awid if kind == "write" else burst.arid
            env.log.error("port %d %s id %#x at %#x len %d accepted at cycle %d is not complete%s", port.index,
                          kind, identifier, burst.address, burst.length, burst.accepted, received)
    env.scoreboard.error(f"{env.scoreboard.outstanding()} bursts did not complete within {limit} cycles {what}")
    return False


async def settle(env, rcd, contents=True):
    """Drain, check the device contents and the replay registers, and finish."""
    await env.drain()
    await wait_replays(env, rcd)
    await env.wait_idle()
    if contents:
        env.check_device_contents()
    rcd.check_done()
    log_events(env, rcd)
    trace_errors(env, rcd)
    await check_registers(env, rcd)
    env.finish()


def mixed_traffic(env, rng, count, base=0x10000000, span=1 << 22, ports=range(4), outstanding=8):
    """Random reads and writes, full and partial, on several ports."""
    mix = RandomMix(base=base, span=span, read_share=0.5, max_bytes=512, sizes=(2, 5), outstanding=outstanding)
    return [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), count, mix)) for port in ports]


async def write_lines(env, rng, addresses, port=0, awid=7):
    data = {address: random_bytes(rng, LINE) for address in addresses}
    await wait_all([env.masters[port].init_write(address, value, awid=awid) for address, value in data.items()])
    return data


async def read_lines(env, addresses, port=0, arid=6):
    await wait_all([env.masters[port].init_read(address, LINE, arid=arid) for address in addresses])


def column_turn(before, after, subch=0, nth=1, start=0):
    """Picker for the nth column command of kind after that follows one of kind before on a sub-channel."""
    state = {"last": None, "count": 0}

    def pick(seen):
        if seen.subch != subch or seen.command.kind not in COLUMN or seen.t < start:
            return False
        previous, state["last"] = state["last"], seen.command.kind
        if seen.command.kind != after:
            state["count"] = 0
            return False
        if previous == before or state["count"]:
            state["count"] += 1
        return state["count"] == nth

    return pick


def nth_column(kind, number, subch=0, start=0):
    """Picker for the nth column command of a kind on a sub-channel from tCK start on."""
    state = {"count": 0}

    def pick(seen):
        if seen.subch != subch or seen.command.kind != kind or seen.t < start:
            return False
        state["count"] += 1
        return state["count"] == number

    return pick


@cocotb.test()
async def alert_in_chained_burst_at_turnaround(dut):
    """ALERTs inside chained 4 KB read and write bursts, before, at and after both turnarounds."""
    # Raise the write watermark so that a batch turns when the other direction runs out
    env = Env(dut, "chain_turnaround")
    rcd = fit(env, 64)
    await bring_up(env, rcd, latency=64, registers={"BATCH": env.regmap.pack("BATCH", WR_HIGH=127)})
    rng = random.Random(1201)
    page = 4096
    rounds = (
        ("reads first", "sixteenth read", lambda start: nth_column(Cmd.RD, 16, start=start)),
        ("reads first", "thirtieth read", lambda start: nth_column(Cmd.RD, 30, start=start)),
        ("reads first", "first write after a read", lambda start: column_turn(Cmd.RD, Cmd.WR, start=start)),
        ("writes first", "first read after a write", lambda start: column_turn(Cmd.WR, Cmd.RD, start=start)),
        ("writes first", "eighth write", lambda start: nth_column(Cmd.WR, 8, start=start)),
    )
    spans = 0
    for number, (order, name, make_pick) in enumerate(rounds):
        read_base = 0x0800_0000 + 2 * page * number
        write_base = read_base + page
        await env.write(0, read_base, random_bytes(rng, page), awid=9)
        await env.drain()
        await env.wait_idle()

        # Send one 4 KB read and one 4 KB write burst in the chosen order
        env.log.info("round %d: %s, parity error on the %s of sub-channel A", number, order, name)
        seen = len(rcd.events)
        rcd.add_fault(make_pick(tck(env)))
        if order == "reads first":
            first = env.masters[1].init_read(read_base, page, arid=number)
            second = env.masters[2].init_write(write_base, random_bytes(rng, page), awid=number)
        else:
            first = env.masters[2].init_write(write_base, random_bytes(rng, page), awid=number)
            await env.cycles(40)
            second = env.masters[1].init_read(read_base, page, arid=number)
        await wait_all([first, second])
        await env.read(3, write_base, page, arid=number)
        await wait_replays(env, rcd)
        if len(rcd.events) == seen:
            env.scoreboard.error(f"round {number}: the fault found no {name}")
            rcd.clear_faults()
            continue

        # Show what the window held
        window = window_of(rcd, rcd.events[seen])
        kinds = [command.kind.name for _, _, command in window if command.kind in COLUMN]
        env.log.info("round %d: %d commands discarded, column commands in order: %s", number, len(window),
                     " ".join(kinds))
        if "RD" in kinds and "WR" in kinds:
            spans += 1
    if not spans:
        env.scoreboard.error("no ALERT window held both reads and writes, so no turnaround fell inside one")
    env.log.info("%d of %d windows held a read-write turnaround", spans, len(rounds))
    await settle(env, rcd)


@cocotb.test()
async def alert_on_refresh(dut):
    """Parity errors on all-bank refreshes, under load and on an idle rank."""
    env, rcd = await started(dut, "alert_refresh", registers={"T_REFI": 1600})
    rng = random.Random(1301)
    refreshes = (Cmd.REFAB, Cmd.REFSB)

    # Hit the first refresh under load, then the third
    for skip in (0, 2):
        rcd.add_fault(on_command(kind=refreshes, after=tck(env), skip=skip))
        before = len(rcd.events)
        tasks = mixed_traffic(env, rng, 20, base=0x20000000)
        await wait_for(env, lambda: len(rcd.events) > before, 3000, "an ALERT on a refresh")
        await Combine(*tasks)

    # Hit a refresh of rank 1 while only rank 0 is busy
    rcd.add_fault(on_command(kind=refreshes, after=tck(env), match=lambda seen: seen.command.rank == 1))
    before = len(rcd.events)
    stop = {"now": False}

    async def rank0_reads(port, local):
        while not stop["now"]:
            address = line_address(subch=local.randrange(2), bg=local.randrange(8), bank=local.randrange(4),
                                   row=local.randrange(32), col=local.randrange(128))
            await env.read(port, address, LINE, arid=port)

    tasks = [cocotb.start_soon(rank0_reads(port, random.Random(rng.random()))) for port in range(2)]
    await wait_for(env, lambda: len(rcd.events) > before, 3000, "an ALERT on a refresh of rank 1")
    stop["now"] = True
    await Combine(*tasks)
    hit = [event.bad_kind for event in rcd.events]
    env.log.info("ALERTs on %s", hit)
    if sum(kind in ("REFAB", "REFSB") for kind in hit) < 3:
        env.scoreboard.error(f"expected three ALERTs on refreshes, got {hit}")
    await settle(env, rcd)


@cocotb.test()
async def alert_on_refresh_management(dut):
    """Parity errors on refresh-management commands while rows are hammered."""
    env = Env(dut, "alert_rfm")
    rcd = fit(env, LATENCY)
    registers = {
        "RAA": env.regmap.pack("RAA", MANAGE=8, BLOCK=16),
        "RAA_DECREMENT": env.regmap.pack("RAA_DECREMENT", VALUE=8),
    }
    await bring_up(env, rcd, registers=registers)
    rng = random.Random(1401)
    managed = (Cmd.RFMAB, Cmd.RFMSB)

    # Refuse a change of the static replay setting while enabled
    await env.write_reg("REPLAY_CFG", env.regmap.pack("REPLAY_CFG", ALERT_LATENCY=5, ALERT_LIMIT=2),
                        expect_error=True)
    value = env.regmap.unpack("REPLAY_CFG", await env.read_reg("REPLAY_CFG"))
    if value["ALERT_LATENCY"] != LATENCY or value["ALERT_LIMIT"] != 4:
        env.scoreboard.error(f"REPLAY_CFG reads {value} after a refused write")
    rcd.add_fault(on_command(kind=managed))
    rcd.add_fault(on_command(kind=managed, skip=2))
    until = env.now() + 5000

    # Hammer four rows of one bank from three ports
    async def hammer(port, local):
        while env.now() < until and len(rcd.events) < 2:
            address = line_address(bg=0, bank=0, row=local.randrange(4), col=local.randrange(128))
            if local.random() < 0.3:
                await env.write(port, address, random_bytes(local, LINE), awid=port)
            else:
                await env.read(port, address, LINE, arid=port)

    tasks = [cocotb.start_soon(hammer(port, random.Random(rng.random()))) for port in range(3)]
    await wait_for(env, lambda: rcd.events, 5000, "an ALERT on refresh management")
    if rcd.events:
        await check_active(env, rcd, rcd.events[0])
    await Combine(*tasks)
    hit = [event.bad_kind for event in rcd.events]
    sub = env.phy.dimm.subch[0]
    env.log.info("ALERTs on %s; at most %d activates to one row between management events",
                 hit, sub.max_row_activates)
    if sum(kind in ("RFMAB", "RFMSB") for kind in hit) < 2:
        env.scoreboard.error(f"expected two ALERTs on refresh management, got {hit}")
    await settle(env, rcd)


def last_copy(rcd, seen):
    """Whether a copy is the last one owed; two copies of both sub-channels can share its phase."""
    return rcd.pointer == len(rcd.owed) and not any(other.copy and other.index > seen.index
                                                    for other in seen.partners)


@cocotb.test()
async def second_alert_during_replay(dut):
    """A parity error on a replayed command: the first, a middle and the last copy, and a third ALERT."""
    env, rcd = await started(dut, "alert_in_replay", latency=24)
    rng = random.Random(1501)
    rounds = (
        ("first copy", [on_command(copy=True)]),
        ("third copy", [on_command(copy=True, skip=2)]),
        ("last owed copy", [on_command(copy=True, match=lambda seen: last_copy(rcd, seen))]),
        ("second copy, then a copy of the second replay", [on_command(copy=True, skip=1),
                                                           on_command(copy=True, skip=1)]),
    )
    for number, (name, picks) in enumerate(rounds):
        env.log.info("round %d: ALERT, then a parity error on the %s", number, name)
        before = len(rcd.events)
        rcd.add_fault(on_command(after=tck(env) + 200, match=lambda seen: seen.command.kind in ROW))
        for pick in picks:
            rcd.add_fault(pick)
        tasks = mixed_traffic(env, rng, 20, base=0x30000000 + 0x1000000 * number, outstanding=12)
        await Combine(*tasks)
        await wait_replays(env, rcd)
        await env.drain()
        new = rcd.events[before:]
        if len(new) != 1 + len(picks) or not all(event.during_replay for event in new[1:]):
            env.scoreboard.error(f"round {number}: {len(new)} ALERTs, expected {1 + len(picks)} with all but the "
                                 f"first during a replay")
        rcd.clear_faults()
        await env.cycles(100)
    await settle(env, rcd)


@cocotb.test()
async def alert_on_last_phase_and_phase_0(dut):
    """ALERT falling edges on phase 3 and on phase 0, from bad commands in phase 0 and in phase 2."""
    env = Env(dut, "alert_phases")
    rcd = fit(env, LATENCY)
    rng = random.Random(1601)
    # Programmed 0 acts as 1 and values above 64 act as 64
    cases = ((0, 3, 3, 3), (0, 27, 27, 3), (2, 1, 1, 3), (2, 1, 0, 3), (2, 5, 5, 3), (0, 64, 64, 0),
             (0, 64, 100, 0), (0, 16, 16, 0), (2, 2, 2, 0), (2, 6, 6, 0))
    for bad_phase, latency, programmed, alert_phase in cases:
        await bring_up(env, rcd, latency=latency, programmed_latency=programmed)
        env.log.info("bad command in phase %d, L %d programmed as %d: ALERT in phase %d", bad_phase, latency,
                     programmed, alert_phase)
        rcd.add_fault(on_command(phase=bad_phase, after=tck(env) + 100))
        tasks = mixed_traffic(env, rng, 6, base=0x40000000, outstanding=12)
        await Combine(*tasks)
        await env.drain()
        await wait_replays(env, rcd)
        events = rcd.epoch()
        if len(events) != 1 or events[0].alert % PHASES != alert_phase:
            env.scoreboard.error(f"L {latency}: expected one ALERT in phase {alert_phase}, got "
                                 f"{[(e.alert_cycle, e.alert % PHASES) for e in events]}")
        log_events(env, rcd, events)
        await env.wait_idle()
        env.check_device_contents()
        await check_registers(env, rcd)
    rcd.check_done()
    trace_errors(env, rcd)
    env.finish()


@cocotb.test()
async def random_alerts_mixed_traffic(dut):
    """Random parity errors on any command under random traffic on all four ports."""
    env, rcd = await started(dut, "random_alerts", latency=11, limit=15, alert_width=3, clear=(0x5A, 0xC3))
    run_seed = seed(1701)
    env.log.info("seed %d", run_seed)
    rng = random.Random(run_seed)
    rcd.add_fault(at_random(run_seed + 1, 0.02, limit=40, after=tck(env), min_gap=48), repeat=True)
    tasks = mixed_traffic(env, rng, 100, base=0x50000000, span=1 << 24, outstanding=16)
    await Combine(*tasks)
    rcd.clear_faults()
    await wait_replays(env, rcd)
    during = sum(event.during_replay for event in rcd.events)
    env.log.info("%d ALERTs, %d of them during a replay", len(rcd.events), during)
    if len(rcd.events) < 10:
        env.scoreboard.error(f"only {len(rcd.events)} ALERTs were raised")
    if rcd.failed:
        env.scoreboard.error("the random parity errors reached the ALERT limit, which this test must avoid")
    await settle(env, rcd)


class Presented:
    """First cycle and payload of the beat on one VALID and READY channel."""

    def __init__(self, name, valid, ready, fields, error):
        self.name = name
        self.valid = valid
        self.ready = ready
        self.fields = fields
        self.error = error
        self.last = None
        self.waiting = None
        self.taken = None
        self.held = 0

    def clear(self):
        self.last = None
        self.waiting = None
        self.taken = None

    def sample(self, now):
        valid = resolve(self.valid)
        ready = resolve(self.ready)
        payload = tuple(resolve(handle) for handle in self.fields)
        self.last = now
        if not valid:
            if self.waiting is not None:
                self.error(f"{self.name}: VALID fell in cycle {now} before READY took the beat presented in cycle "
                           f"{self.waiting[0]}")
            self.waiting = None
            return

        # Keep the first cycle of a beat that waits for READY
        if self.waiting is None:
            first = now
        else:
            first, before = self.waiting
            if payload != before:
                self.error(f"{self.name}: beat presented in cycle {first} changed in cycle {now} before READY, "
                           f"{before} then {payload}")
        if ready:
            self.taken = (now, first)
            self.waiting = None
            if first < now:
                self.held += 1
        else:
            self.waiting = (first, payload)

    def first_cycle(self, now):
        """First cycle of the beat taken in cycle now, or None if the watch missed it."""
        if self.last == now:
            if self.taken is not None and self.taken[0] == now:
                return self.taken[1]
            return None
        if self.last == now - 1:
            return now if self.waiting is None else self.waiting[0]
        return None


class FailedResponses:
    """Response rules after a failed replay, judged in the cycle in which each beat or B is first presented.

    A is the cycle after the failing ALERT's falling edge on dfi_alert_n. A beat or B first presented in
    cycle A + 2 or later, when REPLAY_STATUS.FAILED reads 1, must carry SLVERR with R data 0. One presented
    earlier and still waiting for READY then must complete unchanged, so the scoreboard checks it as usual.
    """

    def __init__(self, env, rcd):
        self.env = env
        self.rcd = rcd
        self.beats = 0
        self.responses = 0
        self.crossed_beats = 0
        self.crossed_responses = 0
        self.edges = []
        self.irq_rise = None
        self.alert_before = 1
        self.unseen = False
        dut = env.dut
        self.r_watch = []
        self.b_watch = []
        for port in env.scoreboard.ports:
            prefix = f"s{port.index}_axi_"
            self.r_watch.append(Presented(
                f"port {port.index} R", getattr(dut, prefix + "rvalid"), getattr(dut, prefix + "rready"),
                [getattr(dut, prefix + name) for name in ("rid", "rresp", "rdata", "rlast")], port.error))
            self.b_watch.append(Presented(
                f"port {port.index} B", getattr(dut, prefix + "bvalid"), getattr(dut, prefix + "bready"),
                [getattr(dut, prefix + name) for name in ("bid", "bresp")], port.error))
            port.check_beat = self.wrap_beat(port, port.check_beat)
            for monitor in env.scoreboard.monitors:
                if monitor.queue.callback == port.on_b:
                    monitor.queue.callback = self.wrap_b(port, port.on_b)
        cocotb.start_soon(self.watch())

    @property
    def crossed(self):
        """Beats and B presented before the first judged cycle and taken from it on."""
        return self.crossed_beats + self.crossed_responses

    @property
    def alert_cycle(self):
        """Cycle A of the failing ALERT, when dfi_alert_n showed its falling edge in the cycle before."""
        if not self.rcd.failed or self.rcd.failed_at - 1 not in (cycle for cycle, _ in self.edges):
            return None
        return self.rcd.failed_at

    @property
    def first_checked(self):
        if not self.rcd.failed:
            return None

        # Judge from the RCD model's cycle when the pin shows no edge, and say so once
        # The model decides the failure when it sees the bad command, a few cycles before its ALERT.
        if self.alert_cycle is None:
            if not self.unseen and self.env.now() > self.rcd.failed_at:
                self.unseen = True
                self.env.scoreboard.error(f"the RCD model failed the replay at cycle {self.rcd.failed_at}, but "
                                          f"dfi_alert_n showed no falling edge in the cycle before")
            return self.rcd.failed_at + FAILED_AFTER
        return self.alert_cycle + FAILED_AFTER

    async def watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            now = self.env.now()
            if resolve(dut.rst_n) != 1:
                for channel in self.r_watch + self.b_watch:
                    channel.clear()
                self.edges = []
                self.irq_rise = None
                self.alert_before = 1
                continue

            # Record the ALERT falling edges and the first cycle of irq
            alert = resolve(dut.dfi_alert_n)
            for phase in range(PHASES):
                level = 1 if alert is None else (alert >> phase) & 1
                if not level and self.alert_before:
                    self.edges.append((now, phase))
                self.alert_before = level
            if self.irq_rise is None and resolve(dut.irq) == 1:
                self.irq_rise = now

            for channel in self.r_watch + self.b_watch:
                channel.sample(now)

    def judged(self, first):
        checked = self.first_checked
        return checked is not None and first >= checked

    def wrap_beat(self, port, original):
        watch = self.r_watch[port.index]

        def check_beat(burst, index, data, resp, now):
            first = watch.first_cycle(now)
            if first is None:
                port.error(f"R beat {index} of AR {burst.address:#x} id {burst.arid:#x} taken in cycle {now} "
                           f"with no cycle of presentation seen")
                return
            if self.judged(first):
                self.beats += 1
                if resp != RESP_SLVERR or data:
                    port.error(f"R beat {index} of AR {burst.address:#x} id {burst.arid:#x} presented in cycle "
                               f"{first} (A + {first - self.alert_cycle}) and taken in cycle {now}: "
                               f"{RESP_NAMES.get(resp, resp)} with data {data:#x}, expected SLVERR and 0")
                return
            if self.first_checked is not None and now >= self.first_checked:
                self.crossed_beats += 1
            original(burst, index, data, resp, now)

        return check_beat

    def wrap_b(self, port, original):
        watch = self.b_watch[port.index]

        def on_b(transfer):
            now = self.env.now()
            first = watch.first_cycle(now)
            if first is None:
                port.error(f"B taken in cycle {now} with no cycle of presentation seen")
            elif self.judged(first) and port.writes:
                burst = port.writes[0]
                burst.expected_resp = RESP_SLVERR
                self.responses += 1

                # Report a wrong BRESP here with its cycles, and let the scoreboard take the burst as it came
                resp = int(transfer.bresp) if transfer.bresp.is_resolvable else None
                if resp != RESP_SLVERR:
                    port.error(f"B id {burst.awid:#x} for AW {burst.address:#x} presented in cycle {first} "
                               f"(A + {first - self.alert_cycle}) and taken in cycle {now}: "
                               f"{RESP_NAMES.get(resp, resp)}, expected SLVERR")
                    if resp is not None:
                        burst.expected_resp = resp
            elif self.first_checked is not None and now >= self.first_checked:
                self.crossed_responses += 1
            original(transfer)

        return on_b

    def check_flag(self):
        """Check A against the RCD model and that irq, enabled for REPLAY_FAIL only, rises in cycle A + 2."""
        env = self.env
        held = sum(channel.held for channel in self.r_watch + self.b_watch)
        env.log.info("ALERT edges %s, A %s, irq from cycle %s, first judged cycle %s, %d beats and B held for "
                     "READY, %d presented before and taken after", self.edges, self.alert_cycle, self.irq_rise,
                     self.first_checked, held, self.crossed)
        if self.alert_cycle is None:
            env.scoreboard.error(f"the RCD model failed the replay at cycle {self.rcd.failed_at}, but dfi_alert_n "
                                 f"showed no falling edge in the cycle before, so nothing after the failure was "
                                 f"judged")
            return
        expected = self.alert_cycle + FAILED_AFTER
        if self.irq_rise != expected:
            env.scoreboard.error(f"irq with INT_ENABLE.REPLAY_FAIL rose in cycle {self.irq_rise}, expected "
                                 f"A + {FAILED_AFTER} = {expected}")


@cocotb.test()
async def failed_replay_persistent_fault(dut):
    """A persistent CA fault fails the replay; every request completes with SLVERR in order until reset."""
    env, rcd = await started(dut, "failed_replay", limit=3)
    failed = FailedResponses(env, rcd)
    rng = random.Random(1801)
    await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", REPLAY_FAIL=1))

    # Load every port, then break the command bus for good
    tasks = mixed_traffic(env, rng, 80, base=0x60000000, outstanding=16)
    await env.cycles(600)
    env.log.info("persistent parity fault from cycle %d with %d bursts outstanding", env.now(),
                 env.scoreboard.outstanding())
    rcd.add_fault(persistent(after=tck(env)), repeat=True)
    await wait_for(env, lambda: rcd.failed, 2000, "the failed replay")
    env.log.info("replay failed at cycle %s after %d ALERTs", rcd.failed_at, len(rcd.events))

    # Send new requests after the failure
    await complete_all(env, 3000, "after the failed replay")
    await env.cycles(20)
    late = []
    for port in range(4):
        late.append(env.masters[port].init_read(line_address(bank=port, row=9, col=port), 4 * LINE, arid=port))
        late.append(env.masters[port].init_write(line_address(bank=port, row=10, col=port),
                                                 random_bytes(rng, 2 * LINE), awid=port))
    await Combine(*tasks)
    await wait_all(late)
    for event in late:
        if event.data is None or event.data.resp != RESP_SLVERR:
            env.scoreboard.error(f"request after the failure answered {None if event.data is None else event.data.resp}")
    drained = await env.drain()
    await env.wait_idle()
    env.log.info("after the failure: %d R beats and %d B checked for SLVERR, drained %s",
                 failed.beats, failed.responses, drained)

    # Check the status, the interrupt and that no error was counted as uncorrectable
    log_events(env, rcd)
    if len(rcd.events) != 3 or not rcd.events[-1].fails:
        env.scoreboard.error(f"expected the third consecutive ALERT to fail the replay, got {len(rcd.events)}")
    await check_registers(env, rcd)
    interrupts = env.regmap.unpack("INT_STATUS", await env.read_reg("INT_STATUS"))
    if interrupts["UNCORR"] or interrupts["POISON"]:
        env.scoreboard.error(f"INT_STATUS {interrupts}: the failed replay counted as an uncorrectable error")
    if int(dut.irq.value) != 1:
        env.scoreboard.error("irq is low with INT_STATUS.REPLAY_FAIL enabled and set")

    # Fail at the first ALERT with ALERT_LIMIT 0, which acts as 1
    await bring_up(env, rcd, limit=1, programmed_limit=0)
    rcd.add_fault(on_command(after=tck(env) + 200))
    tasks = mixed_traffic(env, rng, 20, base=0x62000000)
    await Combine(*tasks)
    await env.drain()
    log_events(env, rcd, rcd.epoch())
    if len(rcd.epoch()) != 1 or not rcd.failed:
        env.scoreboard.error(f"ALERT_LIMIT 0: expected the first ALERT to fail the replay, got {len(rcd.epoch())} "
                             f"ALERTs, failed {rcd.failed}")
    await check_registers(env, rcd)

    # Reset and show the block works again
    rcd.clear_faults()
    await bring_up(env, rcd, limit=3)
    if int(dut.irq.value) != 0:
        env.scoreboard.error("irq is high after reset")
    tasks = mixed_traffic(env, rng, 30, base=0x61000000)
    await Combine(*tasks)
    await settle(env, rcd)


@cocotb.test()
async def reset_during_replay(dut):
    """Reset while a parity error is held and while copies go out; accesses in the first cycle after reset."""
    env, rcd = await started(dut, "reset_replay", latency=40)
    rng = random.Random(1901)
    for number, (name, ready) in enumerate((
        ("while the parity error is held",
         lambda: rcd.discarding and rcd.event is not None and env.now() >= rcd.event.alert_cycle),
        ("while copies are sent", lambda: rcd.event is not None and rcd.event.first_copy is not None and rcd.owed),
    )):
        tasks = mixed_traffic(env, rng, 80, base=0x70000000, outstanding=16)
        await env.cycles(300)
        rcd.add_fault(on_command(after=tck(env)))
        await wait_for(env, ready, 500, f"reset point {name}")
        env.log.info("round %d: reset %s, at cycle %d with %d bursts outstanding", number, name, env.now(),
                     env.scoreboard.outstanding())

        # Reset, and queue a read and a write to be accepted in the first cycle after it
        reset_task = cocotb.start_soon(env.apply_reset(hold_cycles=4))
        await env.cycles(2)
        address = line_address(subch=number, bank=3, row=77, col=number)
        data = random_bytes(rng, LINE)
        read_task = cocotb.start_soon(env.read(0, address, LINE, arid=1))
        write_task = cocotb.start_soon(env.write(3, address + LINE, data, awid=2))
        await reset_task
        for task in tasks:
            await task
        await bring_up(env, rcd, latency=40, reset=False)
        await read_task
        await write_task
        result = await env.read(1, address + LINE, LINE, arid=4)
        if result.data != data:
            env.scoreboard.error(f"round {number}: the write accepted right after reset did not land")
        await check_registers(env, rcd)

    # Replay once more after the resets
    rcd.add_fault(on_command(after=tck(env) + 100))
    tasks = mixed_traffic(env, rng, 30, base=0x71000000)
    await Combine(*tasks)
    if len(rcd.epoch()) != 1:
        env.scoreboard.error(f"expected one ALERT after the last reset, got {len(rcd.epoch())}")
    await settle(env, rcd)


def row_after_column(same_subch):
    """Picker for a row command in phase 2 whose cycle carried a column command in phase 0."""
    columns = {}

    def pick(seen):
        if seen.phase == 0 and seen.command.kind in COLUMN:
            columns[seen.subch] = seen.t
            return False
        if seen.phase != 2 or seen.command.kind not in ROW:
            return False
        other = seen.subch if same_subch else 1 - seen.subch
        return columns.get(other) == seen.t - 2

    return pick


async def phase_edge_rounds(env, rcd, rng, same_subch, rounds=3, base=0x80000000):
    """Hit row commands that follow a column command in the same cycle and check the column stays delivered."""
    kept = 0
    for number in range(rounds):
        before = len(rcd.events)
        rcd.add_fault(row_after_column(same_subch))
        tasks = mixed_traffic(env, rng, 20, base=base + 0x100000 * number, outstanding=12)
        await Combine(*tasks)
        await wait_replays(env, rcd)
        if len(rcd.events) == before:
            env.scoreboard.error(f"round {number}: no row command followed a column command in one cycle")
            rcd.clear_faults()
            continue
        event = rcd.events[before]
        column = [entry for entry in rcd.passed if entry[1] == event.bad - 2]
        if column:
            kept += 1
        env.log.info("round %d: bad %s in phase 2 of cycle %d, column command of phase 0 delivered: %s",
                     number, event.bad_kind, event.bad_cycle, [c.kind.name for _, _, c in column])
    return kept


@cocotb.test()
async def dr5_replay_window_edges(dut):
    """A good read in phase 0 before a bad row command in phase 2, and commands shown while ALERT travels."""
    env, rcd = await started(dut, "dr5_window")
    rng = random.Random(2001)

    # Bad row command after a good column command of the same sub-channel
    kept = await phase_edge_rounds(env, rcd, rng, same_subch=True)
    if not kept:
        env.scoreboard.error("no phase-0 column command was delivered ahead of a bad phase-2 command")

    # Longest and shortest L: count commands shown between the bad phase and the ALERT
    for latency in (64, 1):
        await bring_up(env, rcd, latency=latency)
        rcd.add_fault(on_command(after=tck(env) + 200, phase=0, kind=COLUMN))
        rcd.add_fault(on_command(after=tck(env) + 2000, phase=2))
        tasks = mixed_traffic(env, rng, 40, base=0x81000000, outstanding=16)
        await Combine(*tasks)
        await wait_replays(env, rcd)
        for event in rcd.epoch():
            travelling = [entry for entry in window_of(rcd, event) if entry[1] > event.bad]
            env.log.info("L %d: %d commands shown after the bad one and up to cycle A were discarded and replayed",
                         latency, len(travelling))
            if latency == 64 and not travelling:
                env.scoreboard.error("L 64: no command was shown while the ALERT travelled")
        log_events(env, rcd, rcd.epoch())
        await env.drain()
        await env.wait_idle()
        env.check_device_contents()
        await check_registers(env, rcd)
    await settle(env, rcd)


@cocotb.test()
async def dr3_shortest_latency_write_reuse(dut):
    """Single-line writes cycle the queue indices at L 1 and CWL 16 while ALERTs hit writes."""
    env, rcd = await started(dut, "dr3_replay", latency=1, limit=15, registers={"T_CWL": 16, "T_CL": 18})
    run_seed = seed(2101)
    env.log.info("seed %d", run_seed)
    rng = random.Random(run_seed)
    rcd.add_fault(at_random(run_seed + 1, 0.04, limit=40, min_gap=80, kind=Cmd.WR), repeat=True)
    expected = {}

    # Stream writes to distinct lines, then overwrite them
    async def writer(port, local, rounds):
        window = Outstanding(32)
        for index in range(rounds):
            await window.admit()
            line = index % (rounds // 2)
            address = line_address(subch=line & 1, bg=(line >> 1) & 7, bank=port, row=600 + (line >> 7),
                                   col=(line >> 4) & 0x7F)
            data = random_bytes(local, LINE)
            expected[address] = data
            window.add(env.masters[port].init_write(address, data, awid=index % 8))
        await window.finish()

    await Combine(*[cocotb.start_soon(writer(port, random.Random(rng.random()), 320)) for port in range(4)])
    rcd.clear_faults()
    await wait_replays(env, rcd)
    env.log.info("%d ALERTs on writes, %d lines written", len(rcd.events), len(expected))
    results = [env.masters[1].init_read(address, LINE, arid=3) for address in expected]
    await wait_all(results)
    wrong = sum(result.data.data != expected[address] for address, result in zip(expected, results))
    if wrong:
        env.scoreboard.error(f"{wrong} of {len(expected)} lines read back other data")
    if len(rcd.events) < 10:
        env.scoreboard.error(f"only {len(rcd.events)} ALERTs hit the write stream")
    await settle(env, rcd)


@cocotb.test()
async def model_same_phase_discard(dut):
    """Replay model, SAME_PHASE_DISCARD: a bad command with the other sub-channel's command in its phase."""
    env, rcd = await started(dut, "same_phase")
    rng = random.Random(2201)
    both = 0
    for subch in (1, 0, 1, 0):
        def pick(seen, subch=subch):
            return seen.subch == subch and bool(seen.partners)

        before = len(rcd.events)
        rcd.add_fault(pick)
        tasks = mixed_traffic(env, rng, 20, base=0x90000000, outstanding=16)
        await Combine(*tasks)
        await wait_replays(env, rcd)
        if len(rcd.events) == before:
            rcd.clear_faults()
            env.scoreboard.error(f"no command of sub-channel {'AB'[subch]} shared its phase with the other")
            continue
        event = rcd.events[before]
        pair = [entry for entry in rcd.discarded if entry[1] == event.bad]
        both += len(pair) == 2
        env.log.info("bad %s %s at tCK %d; discarded in that phase: %s", "AB"[event.bad_subch], event.bad_kind,
                     event.bad, [("AB"[s], c.kind.name) for s, _, c in pair])
    if not both:
        env.scoreboard.error("no bad phase carried commands of both sub-channels")
    await settle(env, rcd)


@cocotb.test()
async def model_window_by_phase(dut):
    """Replay model, WINDOW_BY_PHASE: a good command in phase 0 of the other sub-channel before a bad phase 2."""
    env, rcd = await started(dut, "window_by_phase", latency=9)
    rng = random.Random(2301)
    kept = await phase_edge_rounds(env, rcd, rng, same_subch=False, base=0x91000000)
    if not kept:
        env.scoreboard.error("no phase-0 command of the other sub-channel was delivered ahead of a bad phase 2")
    await settle(env, rcd)


@cocotb.test()
async def model_ack_after_stop(dut):
    """Replay model, ACK_AFTER_STOP: the command issued just before the bad one is kept, at L 1, 16 and 64."""
    env = Env(dut, "ack_after_stop")
    rcd = fit(env, LATENCY)
    rng = random.Random(2401)
    for latency in (1, 16, 64):
        await bring_up(env, rcd, latency=latency)
        last_write = {}

        def pick(seen, last_write=last_write):
            if seen.command.kind == Cmd.WR:
                last_write["t"] = seen.t
                return False
            return "t" in last_write and 0 < seen.t - last_write["t"] <= PHASES

        rcd.add_fault(pick)
        rcd.add_fault(on_command(after=tck(env) + 800, match=pick))
        addresses = [anywhere(rng, rows=8, first_row=300) for _ in range(96)]
        data = await write_lines(env, rng, addresses[:48], port=2)
        data.update(await write_lines(env, rng, addresses[48:], port=3))
        await read_lines(env, addresses, port=1)
        await wait_replays(env, rcd)
        for event in rcd.epoch():
            before = [entry for entry in rcd.passed if event.bad - 2 <= entry[1] < event.bad]
            env.log.info("L %d: bad %s at tCK %d, delivered just before it: %s", latency, event.bad_kind, event.bad,
                         [(c.kind.name, t) for _, t, c in before])
        if len(rcd.epoch()) != 2:
            env.scoreboard.error(f"L {latency}: expected two ALERTs right after a write, got {len(rcd.epoch())}")
        await env.drain()
        await env.wait_idle()
        env.check_device_contents()
        await check_registers(env, rcd)
    await settle(env, rcd)


@cocotb.test()
async def model_consecutive_count_clears_at_acknowledgement(dut):
    """Replay model choice: an ALERT before the replay is acknowledged is consecutive, a later one is not."""
    env = Env(dut, "consecutive")
    rcd = fit(env, LATENCY, limit=2)
    rng = random.Random(2501)
    for wait_cycles, fails in ((0, True), (40, False)):
        await bring_up(env, rcd, limit=2)
        env.log.info("ALERT limit 2, second parity error %d cycles after the replay", wait_cycles)
        first = {}

        def after_replay(seen, first=first, wait_cycles=wait_cycles):
            events = rcd.epoch()
            if not events or events[0].last_copy is None or seen.t <= events[0].last_copy:
                return False
            first.setdefault("t", seen.t)
            return seen.t >= first["t"] + PHASES * wait_cycles

        rcd.add_fault(on_command(after=tck(env) + 200, kind=COLUMN))
        rcd.add_fault(after_replay)
        if fails:
            FailedResponses(env, rcd)
        tasks = mixed_traffic(env, rng, 30, base=0xA0000000, outstanding=16)
        await Combine(*tasks)
        await env.drain()
        events = rcd.epoch()
        log_events(env, rcd, events)
        if len(events) != 2 or rcd.failed != fails:
            env.scoreboard.error(f"expected two ALERTs and a replay that {'fails' if fails else 'completes'}, "
                                 f"got {len(events)} ALERTs, failed {rcd.failed}")
        await check_registers(env, rcd)
        if not fails:
            await env.wait_idle()
            env.check_device_contents()
    rcd.check_done()
    trace_errors(env, rcd)
    env.finish()

"""Plain and urgent lines offered together at small age caps"""

import random

import cocotb
from cocotbext.axi.axi_channels import AxiARBus, AxiARMonitor, AxiAWBus, AxiAWMonitor

from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.scoreboard import Tap
from mdc_tb.traffic import random_bytes

LINE = 64
SETTLE_CYCLES = 120
URGENT_LEAD = 4
LARGE_CAP = 512
HELD_READS = 12
HELD_PORTS = (2, 3)

# The held reads must be admitted before the pair is offered, or the pair waits at the arbiter and
# becomes first class at a cap of 0. The specification gives no latency from a handshake to the
# offer, so the pair follows the last held read by this many cycles.
PAIR_GAP = 20

# The pair must be queued when the last held read issues. An idle line reaches its ACT about 11
# cycles after its handshake on this block, so the pair is taken as queued after twice that.
QUEUED_AFTER = 22

BANK = {"subch": 0, "rank": 0, "bg": 2, "bank": 1}
OTHER_GROUP = {"subch": 0, "rank": 0, "bg": 5, "bank": 2}
OTHER_SUBCH = {"subch": 1, "rank": 0, "bg": 5, "bank": 2}


class Handshakes:
    """Cycle of every AR and AW handshake, by port and address."""

    def __init__(self, env):
        self.env = env
        self.seen = {}
        self.monitors = []
        for port in range(4):
            prefix = f"s{port}_axi"
            for monitor_class, bus_class, field in ((AxiARMonitor, AxiARBus, "araddr"),
                                                    (AxiAWMonitor, AxiAWBus, "awaddr")):
                monitor = monitor_class(bus_class.from_prefix(env.dut, prefix), env.dut.clk, env.dut.rst_n,
                                        reset_active_level=False)
                monitor.queue = Tap(self.record(port, field))
                self.monitors.append(monitor)

    def record(self, port, field):
        def on_transfer(transfer):
            self.seen[(port, int(getattr(transfer, field)))] = self.env.now()
        return on_transfer


class Probe:
    """One idle block, its command log and the pairs sent to it."""

    def __init__(self, env, seed):
        self.env = env
        self.log = CommandLog(env)
        self.handshakes = Handshakes(env)
        self.rng = random.Random(seed)
        self.trial = 0

    def row(self):
        self.trial += 1
        return 1000 + 4 * self.trial

    async def set_cap(self, age_cap, urgent_port):
        env = self.env
        await env.write_reg("SCHED", env.regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=age_cap))
        env.dut.urgent.value = 0 if urgent_port is None else 1 << urgent_port
        await env.cycles(URGENT_LEAD)

    def send(self, port, kind, where, row, col, identifier):
        address = line_address(row=row, col=col, **where)
        master = self.env.masters[port]
        if kind == Cmd.RD:
            return address, master.init_read(address, LINE, arid=identifier)
        return address, master.init_write(address, random_bytes(self.rng, LINE), awid=identifier)

    async def finish_trial(self, events):
        env = self.env
        for event in events:
            await event.wait()
        await env.drain()
        env.dut.urgent.value = 0
        await env.cycles(SETTLE_CYCLES)

    def acts(self, where, since):
        """ACTs of one bank since a tCK, as (cycle, row)."""
        return [(t // PHASES, command.row) for _, t, command in
                self.log.select((Cmd.ACT,), subch=where["subch"], rank=where["rank"], since=since)
                if (command.bg, command.bank) == (where["bg"], where["bank"])]

    def check_same_edge(self, label, requests):
        cycles = [self.handshakes.seen.get(key) for key in requests]
        if None in cycles or len(set(cycles)) != 1:
            self.env.scoreboard.error(f"{label}: the pair was accepted at cycles {cycles}, not on one edge, so "
                                      "the check cannot run")
            return None
        return cycles[0]

    async def pair_on_closed_banks(self, age_cap, plain, urgent, parity=None):
        """Send a plain and an urgent line to two closed banks on one edge; return the first ACT of each."""
        await self.set_cap(age_cap, urgent[0])
        if parity is not None and self.env.now() % 2 != parity:
            await self.env.cycles(1)
        since = PHASES * self.env.now()
        row = self.row()
        sent = [self.send(port, kind, where, row + index, self.rng.randrange(128), index)
                for index, (port, kind, where) in enumerate((plain, urgent))]
        await self.finish_trial([event for _, event in sent])
        requests = [(plain[0], sent[0][0]), (urgent[0], sent[1][0])]
        if plain[0] == urgent[0]:
            accepted = [self.handshakes.seen.get(key) for key in requests]
        else:
            accepted = self.check_same_edge(f"cap {age_cap}", requests)
        firsts = []
        for index, (_, _, where) in enumerate((plain, urgent)):
            rows = [cycle for cycle, act_row in self.acts(where, since) if act_row == row + index]
            firsts.append(rows[0] if rows else None)
        return accepted, firsts

    async def pair_behind_open_row(self, age_cap, plain_port, urgent_port, kind):
        """Hold BANK open with older reads, then send a plain and an urgent line to two other rows of it.

        Returns the cycle of the last held RD, the pair's handshake and the first ACT after the held row.
        """
        env = self.env
        await self.set_cap(age_cap, urgent_port)
        since = PHASES * env.now()
        held_row = self.row()
        plain_row, urgent_row = held_row + 1, held_row + 2

        # Open the bank for a run of older reads
        held = [self.send(HELD_PORTS[index % 2], Cmd.RD, BANK, held_row, index, 8 + index // 2)
                for index in range(HELD_READS)]
        for _ in range(64):
            await env.cycles(1)
            if all((HELD_PORTS[index % 2], address) in self.handshakes.seen for index, (address, _) in enumerate(held)):
                break
        await env.cycles(PAIR_GAP)

        # Offer the pair on one edge
        plain_address, plain_event = self.send(plain_port, kind, BANK, plain_row, 64, 0)
        urgent_address, urgent_event = self.send(urgent_port, kind, BANK, urgent_row, 65, 1)
        await self.finish_trial([event for _, event in held] + [plain_event, urgent_event])
        accepted = self.check_same_edge(f"cap {age_cap}", [(plain_port, plain_address), (urgent_port, urgent_address)])

        # Find the last held RD and the ACT that follows it
        reads = [t // PHASES for _, t, command in self.log.select((Cmd.RD,), subch=BANK["subch"], rank=BANK["rank"],
                                                                    since=since)
                 if (command.bg, command.bank) == (BANK["bg"], BANK["bank"]) and command.col < 64 * 16
                 and command.col // 16 < HELD_READS]
        last_held = reads[HELD_READS - 1] if len(reads) >= HELD_READS else None
        following = [(cycle, row) for cycle, row in self.acts(BANK, since) if last_held is not None and cycle > last_held]
        return last_held, accepted, following[0] if following else None, (plain_row, urgent_row)


def describe(request):
    port, kind, where = request
    return f"{kind.name} of port {port} to sub-channel {'AB'[where['subch']]}"


async def start(dut, name, seed):
    env = Env(dut, name)
    await env.bring_up({"REFRESH": env.regmap.pack("REFRESH", ENABLE=0)})
    return Probe(env, seed)


@cocotb.test()
async def urgent_line_activated_first_at_a_large_cap(dut):
    """Below the cap the urgent line is admitted first and, being of the higher class, activated first."""
    probe = await start(dut, "age_cap_large", 7401)
    env = probe.env
    for kind in (Cmd.RD, Cmd.WR):
        for plain_port, urgent_port in ((0, 1), (1, 0), (2, 3), (3, 2)):
            plain = (plain_port, kind, BANK)
            urgent = (urgent_port, kind, OTHER_GROUP)
            accepted, (plain_act, urgent_act) = await probe.pair_on_closed_banks(LARGE_CAP, plain, urgent)
            env.log.info("cap %d: plain %s and urgent %s accepted at %s, ACTs at %s and %s", LARGE_CAP,
                         describe(plain), describe(urgent), accepted, plain_act, urgent_act)
            if plain_act is None or urgent_act is None:
                env.scoreboard.error(f"cap {LARGE_CAP}: a line of the pair was never activated")
            elif plain_act < urgent_act:
                env.scoreboard.error(f"cap {LARGE_CAP}: plain {describe(plain)} activated at cycle {plain_act}, "
                                     f"before urgent {describe(urgent)} at {urgent_act}")
    env.finish()


@cocotb.test()
async def urgent_line_keeps_the_bank_at_caps_zero_and_one(dut):
    """With AGE_CAP at 0 or 1 both lines are starved soon after admission, and the urgent one is the older.

    A line has waited 0 cycles in its first offered cycle, and a read is granted there, so the urgent read
    goes first at every cap. A write offered in a cycle that is closed to writes is granted in the next
    one, where it has waited 1 cycle. That is not past a cap of 1, but it is past a cap of 0, where the
    equal ages go to the lower port. So writes are checked at a cap of 0 only with the urgent line on the
    lower port. Once the older reads of the open row have issued, the line admitted first is the oldest
    starved request, and the bank is precharged and activated for its row.
    """
    probe = await start(dut, "age_cap_zero", 7501)
    env = probe.env
    trials = [(age_cap, Cmd.RD, ports) for age_cap in (0, 1, LARGE_CAP) for ports in ((0, 1), (1, 0))]
    trials += [(1, Cmd.WR, (0, 1)), (1, Cmd.WR, (1, 0)), (0, Cmd.WR, (1, 0)), (0, Cmd.WR, (3, 2)),
               (LARGE_CAP, Cmd.WR, (0, 1))]
    for age_cap, kind, (plain_port, urgent_port) in trials:
        last_held, accepted, following, (plain_row, urgent_row) = await probe.pair_behind_open_row(
            age_cap, plain_port, urgent_port, kind)
        label = f"cap {age_cap}, {kind.name} pair"
        env.log.info("%s: plain port %d (row %d) and urgent port %d (row %d) accepted at %s, last held RD at %s, "
                     "next ACT %s", label, plain_port, plain_row, urgent_port, urgent_row, accepted, last_held,
                     following)
        if accepted is None:
            continue

        # The pair must have been queued behind the held row
        if last_held is None or last_held - accepted < QUEUED_AFTER:
            env.scoreboard.error(f"{label}: the held reads ended at cycle {last_held}, too soon after the pair's "
                                 f"handshake at {accepted}, so the check cannot run")
            continue
        if following is None:
            env.scoreboard.error(f"{label}: no ACT of the bank after the held reads")
        elif following[0] < last_held + 4:
            env.scoreboard.error(f"{label}: ACT at cycle {following[0]}, within 4 cycles of the last held RD at "
                                 f"{last_held}, so the check cannot run")
        elif following[1] != urgent_row:
            env.scoreboard.error(f"{label}: after the held reads the bank was activated at cycle {following[0]} for "
                                 f"row {following[1]} of the plain line of port {plain_port}, before row "
                                 f"{urgent_row} of the urgent line of port {urgent_port}, offered in the same cycle")
    env.finish()


@cocotb.test()
async def pairs_whose_order_is_free(dut):
    """Pairs whose order the DFI does not fix: each must still complete, and their order is logged.

    At a cap of 0 or 1 both lines of a pair are starved within a cycle or two of admission, and two starved
    requests to different banks may go in any order. Writes are sent on both cycle parities, because the
    order of a plain and an urgent write at a cap of 0 depends on whether write admission is open in the
    cycle they are offered.
    """
    probe = await start(dut, "age_cap_free", 7601)
    env = probe.env
    arrangements = [
        ("plain and urgent reads to two closed banks", (0, Cmd.RD, BANK), (1, Cmd.RD, OTHER_GROUP), None),
        ("plain and urgent writes, even cycle", (0, Cmd.WR, BANK), (1, Cmd.WR, OTHER_GROUP), 0),
        ("plain and urgent writes, odd cycle", (0, Cmd.WR, BANK), (1, Cmd.WR, OTHER_GROUP), 1),
        ("a plain read and an urgent write", (0, Cmd.RD, BANK), (1, Cmd.WR, OTHER_GROUP), None),
        ("a plain write and an urgent read", (1, Cmd.WR, BANK), (0, Cmd.RD, OTHER_GROUP), None),
        ("plain and urgent reads of two sub-channels", (0, Cmd.RD, BANK), (1, Cmd.RD, OTHER_SUBCH), None),
        ("two reads of one urgent port", (1, Cmd.RD, BANK), (1, Cmd.RD, OTHER_GROUP), None),
    ]
    for age_cap in (0, 1):
        for label, plain, urgent, parity in arrangements:
            accepted, (plain_act, urgent_act) = await probe.pair_on_closed_banks(age_cap, plain, urgent, parity)
            env.log.info("cap %d, %s: %s accepted at %s, ACTs at %s and %s", age_cap, label,
                         " and ".join(describe(request) for request in (plain, urgent)), accepted, plain_act,
                         urgent_act)
            if plain_act is None or urgent_act is None:
                env.scoreboard.error(f"cap {age_cap}, {label}: a line of the pair was never activated")
    env.finish()

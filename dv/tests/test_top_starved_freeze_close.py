"""Auto-precharge held through a replay freeze."""

import random
from dataclasses import dataclass, field

import cocotb
from cocotbext.axi.axi_channels import AxiARBus, AxiARMonitor, AxiAWBus, AxiAWMonitor, AxiBBus, AxiBMonitor

from mdc_tb.commands import line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import describe, fit, on_command
from mdc_tb.scoreboard import Tap
from mdc_tb.traffic import random_bytes
from test_top_replay import bring_up, log_events, settle, wait_for, wait_replays

LINE = 64
COLUMN_STEP = 16
LATENCY = 64
PORT = 0
FAULTED_PORT = 2

# With T_RAS below ACT to RD the first read's RD right after its ACT may carry auto-precharge
T_RAS = 40

# A CL well above CWL lengthens G, and with it the freeze, so the late line has room in it. RD to
# WR grows by the same 16 tCK, to keep the read data clear of the write data.
T_CL = 56
T_RDWR = 30

# Cycles by which the faulted read of sub-channel B leads the first read
LEADS = range(5, 12)

# The late line must be admitted this many cycles before the held command appears
ADMIT_BEFORE_HELD = 5

BANK = {"subch": 0, "rank": 0, "bg": 3, "bank": 2}
FAULTED_BANK = {"subch": 1, "rank": 0, "bg": 5, "bank": 1}
FIRST_COL = 20
LATE_COL = 21
FIRST_ROW = 300


class Handshakes:
    """Cycle of every AR, AW and B handshake, by port and address."""

    def __init__(self, env):
        self.env = env
        self.seen = {}
        self.answered = {}
        self.writes = [[] for _ in range(4)]
        self.monitors = []
        for port in range(4):
            prefix = f"s{port}_axi"
            for monitor_class, bus_class, record in ((AxiARMonitor, AxiARBus, self.read_address),
                                                     (AxiAWMonitor, AxiAWBus, self.write_address),
                                                     (AxiBMonitor, AxiBBus, self.answer)):
                monitor = monitor_class(bus_class.from_prefix(env.dut, prefix), env.dut.clk, env.dut.rst_n,
                                        reset_active_level=False)
                monitor.queue = Tap(record(port))
                self.monitors.append(monitor)

    def read_address(self, port):
        def on_transfer(transfer):
            self.seen[(port, int(transfer.araddr))] = self.env.now()
        return on_transfer

    def write_address(self, port):
        def on_transfer(transfer):
            address = int(transfer.awaddr)
            self.seen[(port, address)] = self.env.now()
            self.writes[port].append(address)
        return on_transfer

    def answer(self, port):
        def on_transfer(transfer):
            if self.writes[port]:
                self.answered[(port, self.writes[port].pop(0))] = self.env.now()
        return on_transfer


@dataclass
class Trial:
    """What one lead drove and what the DFI showed."""

    lead: int
    late_kind: Cmd
    first: int
    late: int
    faulted: int
    start: int
    event: object = None
    sent: int = None
    first_act: int = None
    first_reads: list = field(default_factory=list)
    bank_trace: list = field(default_factory=list)

    @property
    def held_cycle(self):
        return self.event.alert_cycle + 2 + self.event.cycle_shift

    @property
    def freeze(self):
        return self.event.alert_cycle + 2, self.event.alert_cycle + 1 + self.event.cycle_shift

    def landed(self):
        """The first read's only RD is the held command and carries auto-precharge."""
        if self.event is None or len(self.first_reads) != 1:
            return False
        cycle, phase, command, fate = self.first_reads[0]
        return cycle == self.held_cycle and phase == 0 and command.ap and fate == "passed"


async def send_late(env, rcd, seen, record, rng):
    """Send the late line once the block has registered the ALERT, so that it reaches the queue in the freeze."""
    found = await wait_for(env, lambda: len(rcd.epoch()) > seen, 400, "an ALERT before the late line")
    if not found:
        return
    event = rcd.epoch()[seen]
    while env.now() < event.alert_cycle:
        await env.cycles(1)
    record.sent = env.now()
    env.log.info("late %s of %#x sent in cycle %d (A %d)", record.late_kind.name, record.late, record.sent,
                 event.alert_cycle)
    if record.late_kind == Cmd.RD:
        await env.read(PORT, record.late, LINE, arid=3)
    else:
        await env.write(PORT, record.late, random_bytes(rng, LINE), awid=3)


async def run_trial(env, rcd, rng, lead, late_kind, row):
    """Bring the block up, send the three lines and collect what the DFI showed."""
    await bring_up(env, rcd, latency=LATENCY, registers={
        "SCHED": env.regmap.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=0),
        "REFRESH": env.regmap.pack("REFRESH", ENABLE=0),
        "T_RAS": T_RAS,
        "T_CL": T_CL,
        "T_RDWR": T_RDWR,
    })
    await env.cycles(20)
    record = Trial(lead, late_kind, line_address(row=row, col=FIRST_COL, **BANK),
                   line_address(row=row, col=LATE_COL, **BANK),
                   line_address(row=row, col=FIRST_COL, **FAULTED_BANK), env.now())

    # Fault the ACT of the other sub-channel's read
    rcd.add_fault(on_command(kind=Cmd.ACT, subch=FAULTED_BANK["subch"], after=PHASES * env.now()))
    seen = len(rcd.epoch())
    late = cocotb.start_soon(send_late(env, rcd, seen, record, rng))

    # Lead with the faulted read
    faulted = env.masters[FAULTED_PORT].init_read(record.faulted, LINE, arid=2)
    await env.cycles(lead)
    first = env.masters[PORT].init_read(record.first, LINE, arid=0)
    await first.wait()
    await faulted.wait()
    await late
    await wait_replays(env, rcd)
    await env.drain()
    await env.wait_idle()

    # Collect the commands of the bank and the ALERT
    events = rcd.epoch()[seen:]
    record.event = events[0] if events else None
    log_events(env, rcd, events)
    key = (BANK["subch"], BANK["rank"], BANK["bg"], BANK["bank"])
    for t, subch, command, fate in rcd.history:
        if t < PHASES * record.start or (subch, command.rank, command.bg, command.bank) != key:
            continue
        if command.kind not in (Cmd.ACT, Cmd.RD, Cmd.WR, Cmd.PRE):
            continue
        record.bank_trace.append((t // PHASES, t % PHASES, command, fate))
        if command.kind == Cmd.ACT and record.first_act is None:
            record.first_act = t // PHASES
        if command.kind == Cmd.RD and command.col == FIRST_COL * COLUMN_STEP:
            record.first_reads.append((t // PHASES, t % PHASES, command, fate))
    return record


def report_trial(env, handshakes, record):
    """Log the trial, and return the late line's admission window when the held command landed."""
    event = record.event
    first_handshake = handshakes.seen.get((PORT, record.first))
    late_handshake = handshakes.seen.get((PORT, record.late))
    faulted_handshake = handshakes.seen.get((FAULTED_PORT, record.faulted))
    env.log.info("lead %d, late %s: handshakes of the faulted read %#x in cycle %s, the first read %#x in %s and "
                 "the late line %#x in %s", record.lead, record.late_kind.name, record.faulted, faulted_handshake,
                 record.first, first_handshake, record.late, late_handshake)
    if event is None:
        env.scoreboard.error(f"lead {record.lead}: the faulted ACT raised no ALERT")
        return None
    if event.bad_kind != Cmd.ACT.name or event.bad_subch != FAULTED_BANK["subch"]:
        env.scoreboard.error(f"lead {record.lead}: the ALERT came from a {event.bad_kind} of sub-channel "
                             f"{'AB'[event.bad_subch]}, not from the faulted read's ACT")
        return None
    first, last = record.freeze
    env.log.info("lead %d: ALERT in cycle A %d, S %d, freeze in cycles %d to %d, held command in cycle %d",
                 record.lead, event.alert_cycle, event.cycle_shift, first, last, record.held_cycle)
    for cycle, phase, command, fate in record.bank_trace:
        env.log.info("lead %d:   cycle %d (A%+d) phase %d: %s, %s", record.lead, cycle, cycle - event.alert_cycle,
                     phase, describe(BANK["subch"], PHASES * cycle + phase, command), fate)
    if not record.landed():
        env.log.info("lead %d: the first read's RD is not the held command with auto-precharge", record.lead)
        return None
    if late_handshake is None or first_handshake is None or record.first_act is None:
        env.scoreboard.error(f"lead {record.lead}: a handshake or the first read's ACT was not seen")
        return None

    # Bound the late line's admission, which the ports do not show. It is written into the queue no
    # earlier than two cycles after its handshake, one for the grant and one for the write. A write
    # is admitted no later than its B. A read is taken to be admitted no later than its handshake
    # plus the time from the first read's handshake to that read's ACT, which cannot precede its
    # admission. This assumes that a freeze does not slow the path from the port to the queue, which
    # the B of the write case shows for a write.
    earliest = late_handshake + 2
    if record.late_kind == Cmd.WR:
        latest = handshakes.answered.get((PORT, record.late))
        basis = "its B"
    else:
        latest = late_handshake + record.first_act - first_handshake
        basis = f"the first read's handshake to ACT time of {record.first_act - first_handshake} cycles"
    shown = "unknown" if latest is None else f"{latest} (A{latest - event.alert_cycle:+d})"
    env.log.info("lead %d: held RD with auto-precharge in cycle A + 2 + S; late %s admitted in cycles %d "
                 "(A%+d) to %s, from its handshake and %s", record.lead, record.late_kind.name, earliest,
                 earliest - event.alert_cycle, shown, basis)
    return earliest, latest


def check_admission(env, record, window):
    """The late line was admitted inside the freeze and ADMIT_BEFORE_HELD cycles before the held command."""
    earliest, latest = window
    first, _ = record.freeze
    if earliest < first:
        env.scoreboard.error(f"lead {record.lead}: the late line may have been admitted in cycle {earliest}, before "
                             f"the freeze begins in cycle {first}")
    if latest is None:
        env.scoreboard.error(f"lead {record.lead}: the late write got no B, so its admission is not bounded")
    elif latest > record.held_cycle - ADMIT_BEFORE_HELD:
        env.scoreboard.error(f"lead {record.lead}: the late line may have been admitted as late as cycle {latest}, "
                             f"fewer than {ADMIT_BEFORE_HELD} cycles before the held command in cycle "
                             f"{record.held_cycle}")


async def sweep(dut, name, late_kind, seed, row_base):
    """Move the faulted read against the first read until its RD is the command held through the freeze."""
    env = Env(dut, name)
    rcd = fit(env, LATENCY)
    handshakes = Handshakes(env)
    rng = random.Random(seed)
    landed = []
    for index, lead in enumerate(LEADS):
        record = await run_trial(env, rcd, rng, lead, late_kind, row_base + index)
        window = report_trial(env, handshakes, record)
        if window is not None:
            check_admission(env, record, window)
            landed.append(lead)

    # Fail when no lead produced the case
    env.log.info("leads with the held RD closing the late line's row: %s", landed or "none")
    if not landed:
        env.scoreboard.error(f"no lead from {LEADS.start} to {LEADS.stop - 1} cycles made the first read's RD with "
                             "auto-precharge the command held through the freeze")
    await settle(env, rcd)


@cocotb.test()
async def held_read_closes_row_of_late_read(dut):
    """A read admitted in the freeze is a hit of the row that the held RD with auto-precharge closes.

    The held RD counts as issued in A + 2, before the read was admitted, so the close keeps the
    starved-request rules although the frozen cycles would have made the read old enough to hold the row.
    """
    await sweep(dut, "freeze_close_read", Cmd.RD, 9701, FIRST_ROW)


@cocotb.test()
async def held_read_closes_row_of_late_write(dut):
    """A full write admitted in the freeze, shown by its B, is a hit of the row that the held RD closes."""
    await sweep(dut, "freeze_close_write", Cmd.WR, 9702, FIRST_ROW + 100)

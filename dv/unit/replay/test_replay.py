"""Unit tests of the ALERT replay unit against a model of the specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from mdc_tb.regs import RegisterMap
from replay_model import (ACT, CMD_FIELDS, MRW, PHASES, PRE, RD, REFAB, TAG_FIELDS, WR, Command,
                          ReplayModel, pack, unpack)

CLOCK_PS = 1666
SUBCH = 2
CMD_W = 57
TAG_W = 21
QDEPTH = 64

REGMAP = RegisterMap()
ADDR_REPLAY_CFG = REGMAP.offset("REPLAY_CFG")
ADDR_REPLAY_CLEAR = REGMAP.offset("REPLAY_CLEAR")
ADDR_REPLAY_STATUS = REGMAP.offset("REPLAY_STATUS")
ADDR_REPLAY_ALERTS = REGMAP.offset("REPLAY_ALERTS")
ADDR_REPLAY_COMMANDS = REGMAP.offset("REPLAY_COMMANDS")
# First word past the window's registers
ADDR_UNMAPPED = ADDR_REPLAY_COMMANDS + 4


class Scheduler:
    """Random command stream of both sub-channels that holds its next step while frozen."""

    def __init__(self, rng, col_rate, row_rate, write_share):
        self.rng = rng
        self.col_rate = col_rate
        self.row_rate = row_rate
        self.write_share = write_share
        self.seq = [0, 0]
        self.wrote = [False, False]
        self.free_qidx = [list(range(QDEPTH)) for _ in range(SUBCH)]
        self.issued = [[] for _ in range(SUBCH)]
        self.running = True
        self.step = self.draw()

    def draw(self):
        step = []
        if not self.running:
            return step
        for subch in range(SUBCH):
            # Space writes two cycles apart, as the burst on the data bus does in the block
            wrote, self.wrote[subch] = self.wrote[subch], False
            if self.rng.random() < self.col_rate:
                write = self.rng.random() < self.write_share and self.free_qidx[subch] and not wrote
                self.wrote[subch] = bool(write)
                seq = self.seq[subch]
                self.seq[subch] += 1
                if write:
                    qidx = self.free_qidx[subch].pop(self.rng.randrange(len(self.free_qidx[subch])))
                else:
                    qidx = self.rng.randrange(QDEPTH)
                cmd = pack(CMD_FIELDS, {"kind": WR if write else RD, "rank": seq & 1, "bg": (seq >> 1) & 7,
                                        "bank": (seq >> 4) & 3, "col": (seq & 0x7F) << 4,
                                        "ap": (seq >> 7) & 1})
                tag = pack(TAG_FIELDS, {"kind": 2 if write else 0, "qidx": qidx, "slot": (seq >> 8) & 0x3F,
                                        "port": (seq >> 14) & 3, "retry": (seq >> 3) & 1})
                step.append(Command(subch, "col", cmd, tag, seq))
            if self.rng.random() < self.row_rate:
                seq = self.seq[subch]
                self.seq[subch] += 1
                kind = self.rng.choice((ACT, ACT, ACT, PRE, REFAB, MRW))
                values = {"kind": kind, "rank": seq & 1}
                if kind == ACT:
                    values.update(bg=(seq >> 1) & 7, bank=(seq >> 4) & 3, row=seq & 0x3FFFF)
                elif kind == PRE:
                    values.update(bg=(seq >> 1) & 7, bank=(seq >> 4) & 3)
                elif kind == MRW:
                    values.update(mr_addr=seq & 0xFF, mr_data=(seq >> 8) & 0xFF)
                step.append(Command(subch, "row", pack(CMD_FIELDS, values), 0, seq))
        return step

    def take(self):
        step = self.step
        for command in step:
            self.issued[command.subch].append(command)
        self.step = self.draw()
        return step


class Rcd:
    """Drops commands from a bad phase until the clear word and passes the rest to the devices."""

    def __init__(self, latency, clear_addr, clear_data, width, log):
        self.latency = latency
        self.clear_addr = clear_addr
        self.clear_data = clear_data
        self.width = width
        self.log = log
        self.discarding = False
        self.low_phases = set()
        self.delivered = [[] for _ in range(SUBCH)]
        self.picker = None
        self.alerts = 0
        self.errors = []

    def is_clear(self, command):
        fields = unpack(CMD_FIELDS, command.cmd)
        return (command.slot == "row" and fields["kind"] == MRW and fields["mr_rcd"] == 1
                and fields["mr_addr"] == self.clear_addr and fields["mr_data"] == self.clear_data)

    def alert_n(self, cycle):
        value = 0
        for phase in range(PHASES):
            if PHASES * cycle + phase not in self.low_phases:
                value |= 1 << phase
        return value

    def see(self, cycle, shown):
        for phase in (0, 2):
            here = [c for c in shown if c.phase == phase]
            t = PHASES * cycle + phase
            clear = [c for c in here if self.is_clear(c)]
            others = [c for c in here if not self.is_clear(c)]
            if clear:
                if not self.discarding:
                    self.errors.append(f"tCK {t}: clear word without a parity error")
                self.discarding = False
                continue
            if self.discarding:
                continue
            if others and self.picker is not None and self.picker(cycle, phase, others):
                self.discarding = True
                self.alerts += 1
                for offset in range(self.width):
                    self.low_phases.add(t + self.latency + offset)
                self.log.debug("parity error at tCK %d, ALERT at tCK %d", t, t + self.latency)
                continue
            for command in others:
                self.delivered[command.subch].append(command)


class Bench:
    def __init__(self, dut, seed, latency=16, limit=15, cl=40, cwl=38, col_rate=0.5, row_rate=0.5,
                 write_share=0.5, alert_width=1, clear_addr=0x5A, clear_data=0xC3):
        self.dut = dut
        self.rng = random.Random(seed)
        self.latency = latency
        self.limit = limit
        self.cl = cl
        self.cwl = cwl
        self.clear_addr = clear_addr
        self.clear_data = clear_data
        self.model = ReplayModel(latency, limit, cl, cwl, clear_addr, clear_data)
        self.sched = Scheduler(self.rng, col_rate, row_rate, write_share)
        self.rcd = Rcd(self.model.latency, clear_addr, clear_data, alert_width, dut._log)
        self.cycle = 0
        self.errors = []
        self.last_shown = {}
        self.awaiting = [{} for _ in range(SUBCH)]
        self.acks = 0
        self.rollbacks = 0
        self.first_copy_delays = []
        self.alert_cycles = []
        self.reads_shown = []

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    async def csr_write(self, addr, value):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.csr_addr.value = addr
        dut.csr_write.value = 1
        dut.csr_wdata.value = value
        dut.csr_access.value = 1
        await Timer(1, unit="ps")
        refused = int(dut.csr_refuse.value)
        dut.csr_commit.value = 0 if refused else 1
        await FallingEdge(dut.clk)
        dut.csr_access.value = 0
        dut.csr_commit.value = 0
        dut.csr_write.value = 0
        return refused

    async def csr_read(self, addr):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.csr_addr.value = addr
        dut.csr_write.value = 0
        await FallingEdge(dut.clk)
        return int(dut.csr_hit.value), int(dut.csr_rdata.value)

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.rl_tck.value = self.cl
        dut.wl_tck.value = self.cwl
        dut.dfi_alert_n.value = 0xF
        dut.sched_col_valid.value = 0
        dut.sched_row_valid.value = 0
        dut.sched_col_cmd.value = 0
        dut.sched_col_tag.value = 0
        dut.sched_row_cmd.value = 0
        dut.csr_addr.value = 0
        dut.csr_access.value = 0
        dut.csr_write.value = 0
        dut.csr_wdata.value = 0
        dut.csr_commit.value = 0
        dut.csr_enabled.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await self.csr_write(ADDR_REPLAY_CFG, REGMAP.pack("REPLAY_CFG", ALERT_LATENCY=self.latency, ALERT_LIMIT=self.limit))
        await self.csr_write(ADDR_REPLAY_CLEAR, REGMAP.pack("REPLAY_CLEAR", ADDR=self.clear_addr, DATA=self.clear_data))
        dut.csr_enabled.value = 1
        # Let the derived constants settle before the first command
        for _ in range(4):
            await FallingEdge(dut.clk)
        self.model.alert_prev = 1
        self.alert_registered = 0xF

    def drive(self, step, frozen):
        dut = self.dut
        col_valid = row_valid = 0
        col_cmd = col_tag = row_cmd = 0
        if not frozen:
            for command in step:
                if command.slot == "col":
                    col_valid |= 1 << command.subch
                    col_cmd |= command.cmd << (CMD_W * command.subch)
                    col_tag |= command.tag << (TAG_W * command.subch)
                else:
                    row_valid |= 1 << command.subch
                    row_cmd |= command.cmd << (CMD_W * command.subch)
        dut.sched_col_valid.value = col_valid
        dut.sched_col_cmd.value = col_cmd
        dut.sched_col_tag.value = col_tag
        dut.sched_row_valid.value = row_valid
        dut.sched_row_cmd.value = row_cmd

    def read_shown(self):
        dut = self.dut
        gate = int(dut.cmd_gate.value) & 1
        col_valid = int(dut.out_col_valid.value)
        row_valid = int(dut.out_row_valid.value)
        col_cmd = int(dut.out_col_cmd.value)
        col_tag = int(dut.out_col_tag.value)
        row_cmd = int(dut.out_row_cmd.value)
        shown = []
        if gate:
            return shown
        for subch in range(SUBCH):
            if (col_valid >> subch) & 1:
                shown.append(Command(subch, "col", (col_cmd >> (CMD_W * subch)) & ((1 << CMD_W) - 1),
                                     (col_tag >> (TAG_W * subch)) & ((1 << TAG_W) - 1)))
            if (row_valid >> subch) & 1:
                shown.append(Command(subch, "row", (row_cmd >> (CMD_W * subch)) & ((1 << CMD_W) - 1)))
        return sorted(shown, key=lambda c: (c.phase, c.subch))

    def check_cycle(self, expected, shown):
        dut = self.dut
        freeze = int(dut.freeze.value) & 1
        if freeze != int(expected.freeze):
            self.error(f"freeze {freeze}, expected {int(expected.freeze)}")
        failed = int(dut.failed.value) & 1
        seen_keys = [c.key() for c in shown]
        want_keys = [c.key() for c in expected.shown]
        if seen_keys != want_keys:
            self.error(f"DFI shows {[(c.subch, c.slot, hex(c.cmd)) for c in shown]}, expected "
                       f"{[(c.subch, c.slot, hex(c.cmd)) for c in expected.shown]}")
        if expected.failed and failed == 0 and self.cycle > self.model_fail_cycle:
            self.error("failed output low after the failure")
        if not expected.failed and failed:
            self.error("failed output high without a failure")
        for command in expected.shown:
            if command.slot == "col" and command.kind == WR:
                self.last_shown[command.key()] = self.cycle
            if command.slot == "col" and command.kind == RD:
                self.reads_shown.append(self.cycle)

    def check_rollback(self, expected_rollback):
        if expected_rollback is None:
            return
        rollback_cycle, discarded = expected_rollback
        self.pending_rollback = (rollback_cycle, discarded)

    def check_pending_rollback(self):
        dut = self.dut
        valid = int(dut.rollback_valid.value) & 1
        pending = getattr(self, "pending_rollback", None)
        if pending is None:
            if valid:
                self.error("rollback without an ALERT")
            return
        rollback_cycle, discarded = pending
        if self.cycle != rollback_cycle:
            if valid:
                self.error("rollback in the wrong cycle")
            return
        self.pending_rollback = None
        if not valid:
            self.error("no rollback in the clear word's cycle")
            return
        depth = int(dut.rollback_depth.value) & 0x1F
        since = rollback_cycle - depth
        dropped = sorted(c for c in self.reads_shown if c >= since)
        if dropped != discarded:
            self.error(f"rollback depth {depth} drops reads of cycles {dropped}, discarded {discarded}")
        self.reads_shown = [c for c in self.reads_shown if c < since]
        self.rollbacks += 1

    def check_acks(self, failed):
        dut = self.dut
        valid = int(dut.wr_ack_valid.value)
        qidx_word = int(dut.wr_ack_qidx.value)
        for subch in range(SUBCH):
            if not (valid >> subch) & 1:
                continue
            qidx = (qidx_word >> (6 * subch)) & 0x3F
            command = self.awaiting[subch].pop(qidx, None)
            if command is None:
                self.error(f"acknowledgement of idle index {qidx} on sub-channel {subch}")
                continue
            self.acks += 1
            self.sched.free_qidx[subch].append(qidx)
            if failed:
                continue
            for commands in self.model.pending.values():
                if any(c.key() == command.key() for c in commands):
                    self.error(f"write {qidx} acknowledged while it still waits for its replay")
            last = self.last_shown.get(command.key())
            if last is None:
                self.error(f"write {qidx} acknowledged before it appeared on the DFI")
            elif self.cycle < last + self.model.ack_age:
                self.error(f"write {qidx} acknowledged {self.cycle - last} cycles after it last appeared, "
                           f"at least {self.model.ack_age} expected")

    async def run(self, cycles, drain=200):
        dut = self.dut
        self.model_fail_cycle = None
        waiting_copy = None
        for index in range(cycles + drain):
            if index == cycles:
                self.sched.running = False
                self.sched.step = []
            await FallingEdge(dut.clk)
            self.cycle += 1

            # Issue the scheduler's step unless the replay unit holds it
            frozen = bool(int(dut.freeze.value) & 1)
            step = self.sched.step
            self.drive(step, frozen)
            if not frozen:
                self.sched.take()
                for command in step:
                    if command.slot == "col" and command.kind == WR:
                        self.awaiting[command.subch][unpack(TAG_FIELDS, command.tag)["qidx"]] = command
            edge = self.model.edge
            was_failed = self.model.failed
            replays = self.model.replays
            expected = self.model.step(self.cycle, [] if frozen else step, edge)
            if expected.failed and not was_failed:
                self.model_fail_cycle = self.cycle
            if self.model.replays != replays:
                waiting_copy = edge[0]

            # Compare the outputs of this cycle with the model
            await Timer(1, unit="ps")
            shown = self.read_shown()
            self.check_cycle(expected, shown)
            self.check_rollback(expected.rollback)
            self.check_pending_rollback()
            self.check_acks(expected.failed)
            if waiting_copy is not None and any(not self.rcd.is_clear(c) for c in shown):
                self.first_copy_delays.append(self.cycle - waiting_copy)
                waiting_copy = None

            # Pass the cycle through the RCD and drive this cycle's ALERT phases
            self.rcd.see(self.cycle, shown)
            alert = self.rcd.alert_n(self.cycle)
            dut.dfi_alert_n.value = alert
            self.model.sample_alert(self.cycle, self.alert_registered)
            self.alert_registered = alert

    def finish(self, expect_failed=False):
        for subch in range(SUBCH):
            issued = [c.key() for c in self.sched.issued[subch]]
            delivered = [c.key() for c in self.rcd.delivered[subch]]
            if expect_failed:
                if delivered != issued[:len(delivered)]:
                    self.error(f"sub-channel {subch}: delivered commands are not a prefix of the issued ones")
            elif delivered != issued:
                first = next((i for i, (a, b) in enumerate(zip(issued, delivered)) if a != b),
                             min(len(issued), len(delivered)))
                self.error(f"sub-channel {subch}: {len(delivered)} commands delivered of {len(issued)}, "
                           f"first difference at {first}")
            if self.awaiting[subch]:
                self.error(f"sub-channel {subch}: {len(self.awaiting[subch])} writes never acknowledged")
        self.errors.extend(self.rcd.errors)
        self.dut._log.info("cycles %d, ALERTs %d, replays %d, acknowledgements %d, rollbacks %d, "
                           "first replayed command %s cycles after the ALERT",
                           self.cycle, self.rcd.alerts, self.model.replays, self.acks, self.rollbacks,
                           sorted(set(self.first_copy_delays)))
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


def start_clock(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())


def pick_at(targets):
    """Bad parity on the commands shown at the given (cycle, phase) pairs."""
    wanted = set(targets)

    def pick(cycle, phase, commands):
        return (cycle, phase) in wanted

    return pick


def pick_first(after, phase):
    """Bad parity on the first command in the given phase from the given cycle on."""
    state = {"done": False}

    def pick(cycle, seen_phase, commands):
        if state["done"] or cycle < after or seen_phase != phase:
            return False
        state["done"] = True
        return True

    return pick


def pick_random(rng, rate, after=0):
    def pick(cycle, phase, commands):
        return cycle > after and rng.random() < rate

    return pick


@cocotb.test()
async def test_no_alert(dut):
    """Random issue on both sub-channels passes through unchanged and every write is acknowledged."""
    start_clock(dut)
    bench = Bench(dut, seed=1)
    await bench.start()
    await bench.run(1500)
    bench.finish()


@cocotb.test()
async def test_alert_each_phase(dut):
    """A parity error in phase 0 and in phase 2 with latencies that put ALERT on every phase."""
    start_clock(dut)
    for latency in (1, 2, 3, 4, 5, 6, 7, 8, 17, 30, 61, 62, 63, 64):
        for bad_phase in (0, 2):
            bench = Bench(dut, seed=latency * 10 + bad_phase, latency=latency, col_rate=0.9, row_rate=0.9)
            await bench.start()
            bench.rcd.picker = pick_first(bench.cycle + 60, bad_phase)
            await bench.run(200)
            bench.finish()
            dut._log.info("latency %d, bad phase %d: ALERT on phase %d", latency, bad_phase,
                          (bad_phase + bench.model.latency) % PHASES)


@cocotb.test()
async def test_alert_during_replay(dut):
    """A second parity error on a replayed command, and a third on the first command after the replay."""
    start_clock(dut)
    for latency, cl, cwl in ((8, 40, 38), (16, 16, 83), (40, 60, 20)):
        bench = Bench(dut, seed=latency, latency=latency, cl=cl, cwl=cwl, col_rate=0.8, row_rate=0.8)
        await bench.start()
        start = bench.cycle
        state = {"count": 0}

        def pick(cycle, phase, commands):
            # The first error at a fixed cycle, then the first command seen after each clear word
            if state["count"] == 0 and cycle >= start + 50:
                state["count"] = 1
                return True
            if state["count"] in (1, 2) and bench.model.replays == state["count"]:
                state["count"] += 1
                return True
            return False

        bench.rcd.picker = pick
        await bench.run(300)
        bench.finish()


@cocotb.test()
async def test_random_alerts(dut):
    """Random parity errors under random traffic, on every latency class and ALERT width."""
    start_clock(dut)
    rng = random.Random(7)
    for trial in range(6):
        latency = rng.choice((1, 3, 8, 16, 23, 40, 64))
        cl = rng.randrange(16, 124)
        cwl = rng.randrange(16, 84)
        bench = Bench(dut, seed=100 + trial, latency=latency, cl=cl, cwl=cwl,
                      col_rate=rng.choice((0.3, 0.6, 0.9)), row_rate=rng.choice((0.3, 0.6, 0.9)),
                      alert_width=rng.randrange(1, 5))
        await bench.start()
        bench.rcd.picker = pick_random(rng, 0.01, after=bench.cycle + 20)
        await bench.run(1200)
        bench.finish()
        dut._log.info("trial %d: latency %d, CL %d, CWL %d, %d ALERTs", trial, latency, cl, cwl,
                      bench.rcd.alerts)


@cocotb.test()
async def test_failed_replay(dut):
    """A persistent fault reaches the limit; nothing is shown after it and every write is acknowledged."""
    start_clock(dut)
    for limit in (1, 2, 4):
        bench = Bench(dut, seed=limit, latency=12, limit=limit, col_rate=0.7, row_rate=0.7)
        await bench.start()
        bench.rcd.picker = pick_random(bench.rng, 1.0, after=bench.cycle + 30)
        await bench.run(400)
        if not bench.model.failed:
            bench.error("the replay did not fail")
        if not int(dut.replay_failed.value):
            bench.error("replay_failed is low")
        bench.finish(expect_failed=True)
        hit, status = await bench.csr_read(ADDR_REPLAY_STATUS)
        assert hit and REGMAP.get_field("REPLAY_STATUS", "FAILED", status), f"REPLAY_STATUS {status:#x} does not show the failure"


async def static_flag(bench, addr):
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.csr_addr.value = addr
    await Timer(1, unit="ps")
    return int(dut.csr_hit_static.value)


@cocotb.test()
async def test_registers(dut):
    """The window flags its static registers and never refuses; status and counters follow the ALERTs."""
    start_clock(dut)
    bench = Bench(dut, seed=3, latency=9, limit=7)
    await bench.start()
    hit, value = await bench.csr_read(ADDR_REPLAY_CFG)
    assert hit and value == REGMAP.pack("REPLAY_CFG", ALERT_LATENCY=9, ALERT_LIMIT=7), f"REPLAY_CFG reads {value:#x}"

    # The register block refuses static writes, so the window only flags them
    for addr in (ADDR_REPLAY_CFG, ADDR_REPLAY_CLEAR, ADDR_REPLAY_STATUS, ADDR_REPLAY_ALERTS,
                 ADDR_REPLAY_COMMANDS):
        flag = await static_flag(bench, addr)
        wanted = int(addr in (ADDR_REPLAY_CFG, ADDR_REPLAY_CLEAR))
        assert flag == wanted, f"hit_static {flag} at {addr:#06x}, expected {wanted}"
    dut._log.info("hit_static set for REPLAY_CFG and REPLAY_CLEAR only")
    written = REGMAP.pack("REPLAY_CFG", ALERT_LATENCY=0x20, ALERT_LIMIT=3)
    refused = await bench.csr_write(ADDR_REPLAY_CFG, written)
    assert not refused, "the window refused a REPLAY_CFG write itself"
    hit, value = await bench.csr_read(ADDR_REPLAY_CFG)
    assert value == written, f"REPLAY_CFG reads {value:#x} after a committed write of {written:#x}"
    await bench.csr_write(ADDR_REPLAY_CFG, REGMAP.pack("REPLAY_CFG", ALERT_LATENCY=9, ALERT_LIMIT=7))
    for _ in range(4):
        await FallingEdge(dut.clk)
    hit, value = await bench.csr_read(ADDR_UNMAPPED)
    assert not hit, "unmapped address of the window answered"
    first = pick_first(bench.cycle + 40, 0)
    second = pick_first(bench.cycle + 140, 2)
    bench.rcd.picker = lambda cycle, phase, commands: first(cycle, phase, commands) or \
        second(cycle, phase, commands)
    await bench.run(300)
    bench.finish()
    hit, alerts = await bench.csr_read(ADDR_REPLAY_ALERTS)
    assert alerts == bench.rcd.alerts, f"REPLAY_ALERTS {alerts}, {bench.rcd.alerts} ALERTs"
    hit, commands = await bench.csr_read(ADDR_REPLAY_COMMANDS)
    assert commands > 0, "no replayed command counted"
    hit, status = await bench.csr_read(ADDR_REPLAY_STATUS)
    assert status == 0, f"REPLAY_STATUS {status:#x} after complete replays"
    dut._log.info("REPLAY_ALERTS %d, REPLAY_COMMANDS %d", alerts, commands)


@cocotb.test()
async def test_reset_during_replay(dut):
    """Reset in the middle of a replay clears it; a command in the first cycle after reset passes through."""
    start_clock(dut)
    bench = Bench(dut, seed=9, latency=20, col_rate=0.8, row_rate=0.8)
    await bench.start()
    bench.rcd.picker = pick_first(bench.cycle + 30, 0)
    await bench.run(40, drain=0)
    assert int(dut.freeze.value) & 1, "no replay in progress when reset starts"
    assert not bench.errors, bench.errors[0]

    # Reset for three cycles in the middle of the replay
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.dfi_alert_n.value = 0xF
    dut.sched_col_valid.value = 0
    dut.sched_row_valid.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    # Drive one command of each slot in the first cycle after reset
    await FallingEdge(dut.clk)
    col = Command(0, "col", pack(CMD_FIELDS, {"kind": RD, "bg": 3, "col": 0x40}), pack(TAG_FIELDS, {"slot": 5}))
    row = Command(1, "row", pack(CMD_FIELDS, {"kind": ACT, "bank": 2, "row": 0x123}))
    bench.drive([col, row], False)
    await Timer(1, unit="ps")
    shown = bench.read_shown()
    assert [c.key() for c in shown] == [col.key(), row.key()], f"first cycle after reset shows {shown}"
    for name in ("freeze", "failed", "rollback_valid", "wr_ack_valid"):
        assert int(getattr(dut, name).value) == 0, f"{name} set after reset"
    await FallingEdge(dut.clk)
    bench.drive([], False)
    dut._log.info("reset during the replay cleared it; the first cycle after reset passed its commands")

    # Run a full session with ALERTs after the reset
    after = Bench(dut, seed=10, latency=20, col_rate=0.6, row_rate=0.6)
    await after.start()
    after.rcd.picker = pick_random(after.rng, 0.01, after=after.cycle + 20)
    await after.run(500)
    after.finish()

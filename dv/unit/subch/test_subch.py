"""Sub-channel engine unit tests."""

import logging
import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from mdc_tb import ecc
from mdc_tb.ddr5 import PHASES, Cmd, DimmModel
from mdc_tb.phy import PhyModel, resolve
from mdc_tb.regs import RegisterMap

ROOT = Path(__file__).resolve().parents[3]
PERIOD_PS = 1666
NUM_PORTS = 4
NUM_RANKS = 2
NUM_BG = 8
NUM_BANK = 4
ROW_BITS = 16
COLUMNS = 128
SLOTS = 64
LINE_BITS = 512
FULL_MASK = (1 << 64) - 1
COMPLETION_LIMIT = 20000
CYCLE_FIELD_MAX = 1023
AGE_CAP_MAX = 65535

LINE_READ = 0
LINE_WRITE = 1
LINE_RMW = 2
KIND_NAMES = {LINE_READ: "RD", LINE_WRITE: "WR", LINE_RMW: "RMW"}

QUIET_OUTPUTS = (
    "admit_grant",
    "rdret_valid",
    "dfi_cmd_kind",
    "dfi_cmd_rank",
    "dfi_cmd_bg",
    "dfi_cmd_bank",
    "dfi_cmd_row",
    "dfi_cmd_col",
    "dfi_cmd_ap",
    "dfi_wrdata_en",
    "dfi_rddata_en",
)


def sim_cycle():
    """Cycle number of the rising edge just passed."""
    return int(get_sim_time("ps")) // PERIOD_PS


def cdiv(tck):
    return max(0, -(-tck // PHASES))


def timing_cycles(t):
    """Controller-cycle values of timing_cyc_t from the tCK registers."""
    cycles = {
        "act_to_col": cdiv(t["RCD"] + 2),
        "act_to_pre": cdiv(t["RAS"]),
        "act_to_act_bank": cdiv(t["RC"]),
        "pre_to_act": cdiv(t["RP"]),
        "act_to_act_s": cdiv(t["RRD_S"]),
        "act_to_act_l": cdiv(t["RRD_L"]),
        "faw": cdiv(t["FAW"]),
        "rd_to_rd_s": max(2, cdiv(t["CCD_S"])),
        "rd_to_rd_l": max(2, cdiv(t["CCD_L"])),
        "wr_to_wr_s": max(2, cdiv(t["CCD_S"])),
        "wr_to_wr_l": max(2, cdiv(t["CCD_L_WR"])),
        "rd_to_wr": max(2, cdiv(t["RDWR"])),
        "wr_to_rd_s": cdiv(t["CWL"] + 8 + t["WTR_S"]),
        "wr_to_rd_l": cdiv(t["CWL"] + 8 + t["WTR_L"]),
        "rd_to_rd_rank": max(2, cdiv(8 + t["RTRS"])),
        "wr_to_wr_rank": max(2, cdiv(8 + t["RTRS"])),
        "wr_to_rd_rank": max(2, cdiv(t["CWL"] + 8 + t["RTRS"] - t["CL"])),
        "rd_to_pre": cdiv(t["RTP"] - 2),
        "wr_to_pre": cdiv(t["CWL"] + 8 + t["WR"] - 2),
        "rda_to_act": cdiv(t["RTP"] + t["RP"] - 2),
        "wra_to_act": cdiv(t["CWL"] + 8 + t["WR"] + t["RP"] - 2),
        "refab_to_any": cdiv(t["RFC"]),
        "refsb_to_any": cdiv(t["RFCSB"]),
        "rfmab_to_any": cdiv(t["RFM"]),
        "rfmsb_to_any": cdiv(t["RFMSB"]),
        "refsb_to_other": cdiv(t["REFSBRD"]),
        "mrw_to_any": cdiv(t["MRD"]),
        "pd_exit": cdiv(t["XP"]),
        "sr_exit": cdiv(t["XS"]),
        "pd_min": cdiv(t["PD"]),
        "sr_min": cdiv(t["CKSRE"]),
    }
    cycles = {name: min(value, CYCLE_FIELD_MAX) for name, value in cycles.items()}
    cycles["refi"] = t["REFI"] // PHASES
    cycles["rl_tck"] = t["CL"]
    cycles["wl_tck"] = t["CWL"]
    return cycles


def pack_timing(values):
    """Pack timing_cyc_t in the field order of the package, most significant first."""
    text = (ROOT / "rtl" / "mdc_pkg.sv").read_text()
    widths = {name: int(value) for name, value in re.findall(r"localparam int (\w+_W) = (\d+);", text)}
    body = re.search(r"typedef struct packed \{([^{}]*)\}\s*timing_cyc_t;", text, re.S).group(1)
    bits = 0
    for width_name, name in re.findall(r"logic \[(\w+)-1:0\] (\w+);", body):
        width = widths[width_name]
        bits = (bits << width) | (values[name] & ((1 << width) - 1))
    return bits


def line_addr(key):
    """Linear line index of a location in sub-channel A, as the field cut places it."""
    rank, bg, bank, row, col = key
    return (bg << 1) | (col << 4) | (bank << 11) | (rank << 13) | (row << 14)


def byte_mask_bits(mask):
    bits = 0
    for byte in range(64):
        if (mask >> byte) & 1:
            bits |= 0xFF << (8 * byte)
    return bits


class SubchDimm(DimmModel):
    """Device model whose refresh debt is checked on sub-channel A only."""

    def check_refresh(self, cycle):
        other = self.subch[1:]
        self.subch = self.subch[:1]
        try:
            super().check_refresh(cycle)
        finally:
            self.subch = self.subch + other


class Request:
    def __init__(self, kind, key, wdata=0, wmask=FULL_MASK):
        self.kind = kind
        self.key = key
        self.wdata = wdata
        self.wmask = wmask
        self.slot = 0
        self.offered_at = None
        self.admitted_at = None

    def __repr__(self):
        rank, bg, bank, row, col = self.key
        return f"{KIND_NAMES[self.kind]} r{rank} bg{bg} b{bank} row {row:#x} col {col}"


class Bench:
    def __init__(self, dut, name, seed, refi_tck=None, gap_percent=30, timing=None, settings=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.log.setLevel(logging.INFO)
        self.regmap = RegisterMap()
        self.timing = self.regmap.timing_tck()
        if refi_tck is not None:
            self.timing["REFI"] = refi_tck
        self.timing.update(timing or {})
        self.settings = dict(settings or {})
        self.gap_percent = gap_percent
        self.errors = []
        self.cycle = 0
        self.in_reset = True
        self.enabled = False

        # Expected state
        self.memory = {}
        self.pending = [[] for _ in range(NUM_PORTS)]
        self.offer = [None] * NUM_PORTS
        self.gap = [0] * NUM_PORTS
        self.free_slots = [list(range(SLOTS)) for _ in range(NUM_PORTS)]
        self.outstanding = {}
        self.admitted = {LINE_READ: 0, LINE_WRITE: 0, LINE_RMW: 0}
        self.returned = 0
        self.writes_since_reset = 0
        self.idle_errors = 0
        self.completion_limit = COMPLETION_LIMIT

        # Returned lines, and the lines completed after a failed replay
        self.last_return = None
        self.failed = False
        self.aborted = 0
        self.closest_after_failure = None

        # Device and PHY models on the harness's top-level-shaped DFI
        self.phy = PhyModel(dut, self.timing, self.log, PERIOD_PS)
        self.phy.dimm = SubchDimm(self.timing, NUM_RANKS, self.log)
        self.recent = deque(maxlen=24)
        self.trace_shown = False
        self.phy.command_listeners.append(lambda subch, t, command: self.recent.append((t, command)))
        refresh = self.regmap["REFRESH"].reset
        self.phy.dimm.refresh_enable = bool(self.settings.get(
            "refresh_enable", self.regmap.get_field("REFRESH", "ENABLE", refresh)))
        self.phy.dimm.postpone_max = self.settings.get(
            "ref_postpone_max", self.regmap.get_field("REFRESH", "POSTPONE_MAX", refresh))
        self.admissions = []

    # Errors
    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.log.error("cycle %d: %s", self.cycle, text)

    # Configuration at register reset values
    def configure(self):
        dut = self.dut
        field = self.regmap.get_field
        reset = {name: self.regmap[name].reset for name in
                 ("GEOMETRY", "SCHED", "BATCH", "BATCH_LIMIT", "ADMIT", "PORT_WEIGHT", "REFRESH",
                  "RAA", "RAA_DECREMENT", "HAMMER_WINDOW", "HAMMER_LIMIT")}
        dut.enable.value = 0
        dut.two_ranks.value = field("GEOMETRY", "TWO_RANKS", reset["GEOMETRY"])
        dut.auto_precharge.value = field("SCHED", "AUTO_PRECHARGE", reset["SCHED"])
        dut.age_cap.value = field("SCHED", "AGE_CAP", reset["SCHED"])
        dut.wr_high.value = field("BATCH", "WR_HIGH", reset["BATCH"])
        dut.wr_low.value = field("BATCH", "WR_LOW", reset["BATCH"])
        dut.batch_min.value = field("BATCH", "BATCH_MIN", reset["BATCH"])
        dut.rd_batch_max.value = field("BATCH_LIMIT", "RD_MAX", reset["BATCH_LIMIT"])
        dut.wr_batch_max.value = field("BATCH_LIMIT", "WR_MAX", reset["BATCH_LIMIT"])
        dut.batch_cycles_max.value = field("BATCH_LIMIT", "CYCLES_MAX", reset["BATCH_LIMIT"])
        dut.occ_cap.value = field("ADMIT", "OCC_CAP", reset["ADMIT"])
        dut.port_weight.value = reset["PORT_WEIGHT"]
        dut.refresh_enable.value = field("REFRESH", "ENABLE", reset["REFRESH"])
        dut.refresh_same_bank.value = field("REFRESH", "SAME_BANK", reset["REFRESH"])
        dut.ref_postpone_max.value = field("REFRESH", "POSTPONE_MAX", reset["REFRESH"])
        dut.ref_pullin_max.value = field("REFRESH", "PULLIN_MAX", reset["REFRESH"])
        dut.raa_manage.value = field("RAA", "MANAGE", reset["RAA"])
        dut.raa_block.value = field("RAA", "BLOCK", reset["RAA"])
        dut.raa_decrement.value = field("RAA_DECREMENT", "VALUE", reset["RAA_DECREMENT"])
        dut.hammer_sub_cycles.value = field("HAMMER_WINDOW", "SUB_CYCLES", reset["HAMMER_WINDOW"])
        dut.hammer_limit.value = field("HAMMER_LIMIT", "ACTS", reset["HAMMER_LIMIT"])
        dut.pd_idle.value = self.regmap.get_field("PD_IDLE", "CYCLES", self.regmap["PD_IDLE"].reset)
        dut.tcyc_bits.value = pack_timing(timing_cycles(self.timing))
        for name, value in self.settings.items():
            getattr(dut, name).value = value
        self.clear_replay()
        self.drive()

    def clear_replay(self):
        self.dut.replay_freeze_next.value = 0
        self.dut.replay_cmd_gate.value = 0
        self.dut.replay_failed.value = 0
        self.dut.replay_rollback_valid.value = 0
        self.failed = False

    # Start up
    async def start(self, enable=True):
        self.dut.rst_n.value = 0
        self.configure()
        cocotb.start_soon(Clock(self.dut.clk, PERIOD_PS, unit="ps").start())
        await self.reset(6)
        if enable:
            await self.enable()

    async def reset(self, hold_cycles):
        """Hold rst_n low and check that the engine is quiet on every edge in reset."""
        edge = RisingEdge(self.dut.clk)
        await edge
        self.dut.rst_n.value = 0
        self.dut.enable.value = 0
        self.clear_replay()
        self.enabled = False
        self.in_reset = True
        self.phy.enter_reset()
        await edge
        self.drop_state()

        # Offer a line on every source while in reset, none may be taken
        self.offer = [Request(LINE_WRITE, self.random_key(), self.rng.getrandbits(LINE_BITS))
                      for _ in range(NUM_PORTS)]
        self.drive()
        for index in range(hold_cycles):
            await edge
            self.check_quiet(f"edge {index + 1} in reset")
        self.offer = [None] * NUM_PORTS
        self.drive()
        self.dut.rst_n.value = 1
        await edge
        self.check_quiet("edge that samples rst_n high")
        self.in_reset = False
        self.phy.leave_reset()
        self.log.info("reset released at cycle %d", self.now())

    async def enable(self):
        """Raise the enable once the PHY reports init complete, as STATUS.RUNNING does."""
        edge = RisingEdge(self.dut.clk)
        for _ in range(200):
            await edge
            if resolve(self.dut.dfi_init_complete) == 1:
                break
        self.dut.enable.value = 1
        self.phy.dimm.set_enabled(self.now())
        self.enabled = True
        self.log.info("engine enabled at cycle %d", self.now())

    def now(self):
        return self.phy.cycle

    def check_quiet(self, label):
        loud = [name for name in QUIET_OUTPUTS if resolve(getattr(self.dut, name)) != 0]
        if loud:
            self.error(f"{label}: not quiet in reset: {', '.join(loud)}")

    def drop_state(self):
        """Forget everything held, as the engine and the DRAM reset do."""
        self.memory.clear()
        self.outstanding.clear()
        self.writes_since_reset = 0
        self.last_return = None
        self.offer = [None] * NUM_PORTS
        self.pending = [[] for _ in range(NUM_PORTS)]
        self.free_slots = [list(range(SLOTS)) for _ in range(NUM_PORTS)]
        self.drive()

    # Stimulus
    def random_key(self, rows=64, ranks=NUM_RANKS):
        return (
            self.rng.randrange(ranks),
            self.rng.randrange(NUM_BG),
            self.rng.randrange(NUM_BANK),
            self.rng.randrange(rows),
            self.rng.randrange(COLUMNS),
        )

    def make_request(self, key, read_percent=50, partial_percent=30):
        roll = self.rng.randrange(100)
        if roll < read_percent:
            return Request(LINE_READ, key)
        data = self.rng.getrandbits(LINE_BITS)
        if self.rng.randrange(100) < partial_percent:
            mask = self.rng.getrandbits(64) or 1
            if mask == FULL_MASK:
                mask ^= 1
            return Request(LINE_RMW, key, data, mask)
        return Request(LINE_WRITE, key, data)

    def queue(self, port, request):
        self.pending[port].append(request)

    # Per-cycle work
    def drive(self):
        dut = self.dut
        fields = {name: 0 for name in ("valid", "kind", "rank", "bg", "bank", "row", "col", "slot",
                                        "line_addr", "wdata", "wmask")}
        widths = {"kind": 2, "rank": 1, "bg": 3, "bank": 2, "row": 18, "col": 7, "slot": 6, "line_addr": 34,
                  "wdata": LINE_BITS, "wmask": 64}
        for port, request in enumerate(self.offer):
            if request is None:
                continue
            rank, bg, bank, row, col = request.key
            values = {"kind": request.kind, "rank": rank, "bg": bg, "bank": bank, "row": row, "col": col,
                      "slot": request.slot, "line_addr": line_addr(request.key),
                      "wdata": request.wdata, "wmask": request.wmask}
            fields["valid"] |= 1 << port
            for name, value in values.items():
                fields[name] |= value << (port * widths[name])
        for name, value in fields.items():
            getattr(dut, "admit_" + name).value = value
        dut.admit_urgent.value = 0

    def admit(self, port, request):
        """Apply a granted line to the memory model in admission order."""
        key = request.key
        self.admitted[request.kind] += 1
        if request.kind != LINE_READ:
            self.writes_since_reset += 1
        if request.kind == LINE_READ:
            self.outstanding[(port, request.slot)] = (self.memory.get(key, 0), request, self.now())
        elif request.kind == LINE_WRITE:
            self.memory[key] = request.wdata
        else:
            bits = byte_mask_bits(request.wmask)
            self.memory[key] = (self.memory.get(key, 0) & ~bits) | (request.wdata & bits)

    def check_return(self):
        dut = self.dut
        valid = resolve(dut.rdret_valid)
        if valid is None:
            self.error("rdret_valid holds X")
            return
        if not valid:
            return
        port = resolve(dut.rdret_port)
        slot = resolve(dut.rdret_slot)

        # Space returned lines by two cycles, because a port's reorder buffer holds one line in its skid
        cycle = sim_cycle()
        if self.last_return is not None:
            gap = cycle - self.last_return
            if gap < 2:
                self.error(f"port {port} slot {slot} returned {gap} cycle after the line before")
            if self.failed and (self.closest_after_failure is None or gap < self.closest_after_failure):
                self.closest_after_failure = gap
        self.last_return = cycle

        entry = self.outstanding.pop((port, slot), None)
        if entry is None:
            self.error(f"read return for port {port} slot {slot}, which has no outstanding read")
            return
        expected, request, admitted_at = entry
        self.free_slots[port].append(slot)
        self.returned += 1

        # Take any line after a failed replay as completed, because its port answers SLVERR with zero data
        if self.failed:
            self.aborted += 1
            return
        data = resolve(dut.rdret_data)
        error = resolve(dut.rdret_error)
        if error != 0:
            self.error(f"{request} port {port} slot {slot}: error flag {error} on a clean line")
        if data != expected:
            shown = "X" if data is None else f"{data:#0130x}"[:34]
            self.error(f"{request} port {port} slot {slot} admitted at cycle {admitted_at}: data {shown}..., "
                       f"expected {expected:#0130x}"[:200])

    def step_ports(self, grants):
        taken = [port for port in range(NUM_PORTS) if (grants >> port) & 1 and self.offer[port] is not None]
        if len(taken) > 1:
            self.error(f"{len(taken)} lines admitted in one cycle (ports {taken})")
        for port in taken:
            self.offer[port].admitted_at = sim_cycle() + 1
            self.admissions.append(self.offer[port])
            self.admit(port, self.offer[port])
            self.offer[port] = None
        for port in range(NUM_PORTS):
            request = self.offer[port]
            if request is not None:
                if self.now() - request.offered_at > self.completion_limit:
                    self.error(f"port {port} {request} offered for {self.completion_limit} cycles without grant")
                    self.offer[port] = None
                continue
            if not self.pending[port]:
                continue
            if self.gap[port]:
                self.gap[port] -= 1
                continue
            if self.rng.randrange(100) < self.gap_percent:
                self.gap[port] = self.rng.randrange(1, 8)
                continue
            request = self.pending[port][0]
            if request.kind == LINE_READ:
                if not self.free_slots[port]:
                    continue
                request.slot = self.free_slots[port].pop(0)
            else:
                request.slot = self.rng.randrange(SLOTS)
            request.offered_at = self.now()
            self.offer[port] = self.pending[port].pop(0)

    async def monitor(self):
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            self.cycle = self.now()
            if self.in_reset:
                continue
            grants = resolve(self.dut.admit_grant)
            if grants is None:
                self.error("admit_grant holds X")
                grants = 0
            self.check_return()
            self.check_idle()
            self.show_trace()
            self.step_ports(grants)
            self.drive()
            for (port, slot), (_, request, admitted_at) in list(self.outstanding.items()):
                if self.now() - admitted_at > self.completion_limit:
                    self.error(f"port {port} slot {slot} {request} not returned {self.completion_limit} cycles "
                               f"after admission")
                    del self.outstanding[(port, slot)]

    def show_trace(self):
        """Log the commands that led to the first device-model error."""
        if self.trace_shown or not self.phy.errors:
            return
        self.trace_shown = True
        for t, command in self.recent:
            self.log.info("  tCK %d (cycle %d phase %d) %s rank %d bg %d bank %d row %#x col %#x ap %d",
                          t, t // PHASES, t % PHASES, command.kind.name, command.rank, command.bg, command.bank,
                          command.row, command.col, int(command.ap))

    def check_idle(self):
        """Flag idle while a read admitted at least two cycles ago is still held."""
        if resolve(self.dut.idle) != 1:
            return
        held = [request for _, request, admitted_at in self.outstanding.values() if self.now() - admitted_at >= 2]
        if held:
            self.idle_errors += 1
            if self.idle_errors <= 3:
                self.error(f"idle asserted with {len(held)} admitted reads not returned, first {held[0]}")

    def busy(self):
        return bool(self.outstanding or any(self.pending) or any(r is not None for r in self.offer))

    async def drain(self, limit=4 * COMPLETION_LIMIT, quiet_cycles=16):
        """Wait until every line is admitted, every read returned and the engine is idle."""
        edge = RisingEdge(self.dut.clk)
        start = self.now()
        last_log = start
        quiet = 0
        while self.now() - start < limit:
            await edge
            writes_pending = any(sub.write_bursts for sub in self.phy.dimm.subch)
            if not self.busy() and resolve(self.dut.idle) == 1 and not writes_pending:
                quiet += 1
                if quiet == quiet_cycles:
                    self.check_writes_done()
                    return
                continue
            quiet = 0
            if self.now() - last_log >= 2000:
                last_log = self.now()
                queued = sum(len(p) for p in self.pending)
                self.log.info("cycle %d: %d queued, %d reads outstanding, %d returned, admitted %s",
                              self.now(), queued, len(self.outstanding), self.returned, self.admitted)
        self.error(f"not drained within {limit} cycles: {len(self.outstanding)} reads outstanding, "
                   f"{sum(len(p) for p in self.pending)} lines not offered, idle {resolve(self.dut.idle)}")

    def check_writes_done(self):
        written = self.phy.dimm.subch[0].stats["bursts_written"]
        if written < self.writes_since_reset:
            self.error(f"idle with {self.writes_since_reset - written} of {self.writes_since_reset} "
                       f"admitted writes not yet written to the device")

    def check_device(self):
        """Decode every line the device model holds against the memory model."""
        sub = self.phy.dimm.subch[0]
        checked = 0
        for key, expected in sorted(self.memory.items()):
            burst = sub.memory.get(key)
            if burst is None:
                self.error(f"line {key} was written but the device holds nothing")
                continue
            data, status, _, _ = ecc.decode_burst(burst)
            if status != ecc.CLEAN or ecc.line_to_int(data) != expected:
                self.error(f"device line {key} decodes {status}, data "
                           f"{'matches' if ecc.line_to_int(data) == expected else 'differs'}")
            checked += 1
        self.log.info("device contents: %d lines compared", checked)

    async def fail_replay(self):
        """Fail a replay whose window holds no command, as the replay unit does from its first failed cycle."""
        edge = RisingEdge(self.dut.clk)
        await edge
        self.dut.replay_cmd_gate.value = 1
        self.dut.replay_failed.value = 1
        self.dut.replay_rollback_valid.value = 1
        self.failed = True

        # The DFI shows no command from here, so the device is refreshed no more
        self.phy.dimm.refresh_enable = False
        self.log.info("replay failed at cycle %d with %d reads outstanding", self.now(), len(self.outstanding))
        await edge
        self.dut.replay_rollback_valid.value = 0

    def finish(self):
        stats = self.phy.dimm.subch[0].stats
        shown = {k: stats[k] for k in ("ACT", "RD", "WR", "PRE", "PREAB", "REFAB", "auto_precharges") if k in stats}
        self.log.info("device commands: %s", shown)
        self.log.info("admitted %s, %d reads returned", self.admitted, self.returned)
        found = self.errors + self.phy.errors
        if found:
            shown = "\n  ".join(found[:12])
            raise AssertionError(f"{len(found)} errors:\n  {shown}")
        self.log.info("no errors")


async def setup(dut, name, seed, enable=True, **options):
    bench = Bench(dut, name, seed, **options)
    await bench.start(enable)
    cocotb.start_soon(bench.monitor())
    return bench


def fill_random(bench, count, rows=64, read_percent=50):
    for _ in range(count):
        port = bench.rng.randrange(NUM_PORTS)
        bench.queue(port, bench.make_request(bench.random_key(rows), read_percent))


@cocotb.test()
async def test_random_mix(dut):
    """Random reads, full and partial writes over both ranks from four sources."""
    bench = await setup(dut, "random_mix", seed=11)

    # Keep the line set small so that lines are hit again
    for _ in range(2400):
        port = bench.rng.randrange(NUM_PORTS)
        key = bench.random_key(rows=16)
        key = key[:4] + (key[4] % 16,)
        bench.queue(port, bench.make_request(key))
    bench.log.info("queued 2400 lines on four sources")
    await bench.drain()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_row_hits(dut):
    """Streams of lines to one open row per source."""
    bench = await setup(dut, "row_hits", seed=12, gap_percent=5)

    # Give each source its own row and walk its columns twice
    for port in range(NUM_PORTS):
        base = (port % NUM_RANKS, 2 * port, port % NUM_BANK, 0x100 + port)
        for sweep in range(2):
            for col in range(COLUMNS):
                kind = LINE_WRITE if sweep == 0 and col % 2 == 0 else LINE_READ
                data = bench.rng.getrandbits(LINE_BITS)
                bench.queue(port, Request(kind, base + (col,), data))
    bench.log.info("queued %d row-hit lines", 2 * COLUMNS * NUM_PORTS)
    await bench.drain()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_bank_conflicts(dut):
    """Many rows of one bank from every source."""
    bench = await setup(dut, "bank_conflicts", seed=13)

    # Aim every source at rank 1 bg 5 bank 2
    for _ in range(600):
        port = bench.rng.randrange(NUM_PORTS)
        key = (1, 5, 2, bench.rng.randrange(32), bench.rng.randrange(8))
        bench.queue(port, bench.make_request(key))
    bench.log.info("queued 600 lines to one bank")
    await bench.drain()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_refresh_under_load(dut):
    """Refresh with a short interval under steady random traffic."""
    refi_tck = 2000
    bench = await setup(dut, "refresh", seed=14, refi_tck=refi_tck, gap_percent=10)
    bench.log.info("T_REFI %d tCK, one refresh owed every %d cycles", refi_tck, refi_tck // PHASES)

    # Feed traffic for about 16 refresh intervals
    for round_index in range(8):
        fill_random(bench, 400, rows=256)
        for _ in range(1000):
            await RisingEdge(dut.clk)
        refreshes = [rank.refreshes for rank in bench.phy.dimm.subch[0].ranks]
        bench.log.info("round %d: cycle %d, refreshes per rank %s", round_index, bench.now(), refreshes)
    await bench.drain()
    refreshes = [rank.refreshes for rank in bench.phy.dimm.subch[0].ranks]
    if min(refreshes) == 0:
        bench.error(f"no refresh seen on some rank: {refreshes}")
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_read_after_write(dut):
    """A read admitted after a write or partial write to its line returns the new data."""
    bench = await setup(dut, "read_after_write", seed=15, gap_percent=0)

    # Write, merge and read back one line at a time from different sources
    for index in range(48):
        key = bench.random_key(rows=1024)
        first = bench.rng.getrandbits(LINE_BITS)
        second = bench.rng.getrandbits(LINE_BITS)
        mask = bench.rng.getrandbits(64) | 1
        writer, merger, reader = bench.rng.sample(range(NUM_PORTS), 3)
        bench.queue(writer, Request(LINE_WRITE, key, first))
        await bench.drain()
        bench.queue(merger, Request(LINE_RMW, key, second, mask & (FULL_MASK ^ 2)))
        await bench.drain()
        bench.queue(reader, Request(LINE_READ, key))
        if index % 16 == 15:
            bench.log.info("%d write, merge and read sequences done", index + 1)

    # Issue the same pattern back to back from one source
    for _ in range(64):
        key = bench.random_key(rows=8)
        port = bench.rng.randrange(NUM_PORTS)
        bench.queue(port, Request(LINE_WRITE, key, bench.rng.getrandbits(LINE_BITS)))
        bench.queue(port, Request(LINE_READ, key))
        bench.queue(port, Request(LINE_RMW, key, bench.rng.getrandbits(LINE_BITS), bench.rng.getrandbits(63) | 1))
        bench.queue(port, Request(LINE_READ, key))
    bench.log.info("queued 64 back-to-back write, read, merge and read groups")
    await bench.drain()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with lines queued and in flight, then an access in the first cycle after reset."""
    bench = await setup(dut, "reset", seed=16, gap_percent=5)

    for round_index in range(3):
        # Load the engine and reset it part way
        fill_random(bench, 300, rows=32)
        for _ in range(600 + 200 * round_index):
            await RisingEdge(dut.clk)
        bench.log.info("round %d: reset at cycle %d with %d reads outstanding", round_index, bench.now(),
                       len(bench.outstanding))
        await bench.reset(4 + round_index)

        # Offer a write and a read of one line in the first cycle after reset
        key = bench.random_key(rows=32)
        bench.queue(0, Request(LINE_WRITE, key, bench.rng.getrandbits(LINE_BITS)))
        bench.queue(1, Request(LINE_READ, key))
        saved = bench.gap_percent
        bench.gap_percent = 0
        bench.step_ports(0)
        bench.drive()
        bench.gap_percent = saved
        await bench.enable()
        await bench.drain()
        bench.check_device()

    # Run clean traffic after the last reset
    fill_random(bench, 400, rows=32)
    await bench.drain()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_failed_replay_completes_reads(dut):
    """A failed replay with reads of one port in flight completes every read, two cycles apart."""
    bench = await setup(dut, "failed_replay", seed=17, gap_percent=0)
    tags = dut.u_subch.u_dfi.read_tag_count_q

    # Stream reads of one row in every bank group from port 0
    for index in range(64):
        bench.queue(0, Request(LINE_READ, (0, index % NUM_BG, 1, 0x40, index // NUM_BG)))
    bench.log.info("queued 64 reads on port 0")

    # Fail the replay once several reads wait for their data
    in_flight = 0
    for _ in range(2000):
        await RisingEdge(dut.clk)
        in_flight = resolve(tags) or 0
        if in_flight >= 6:
            break
    else:
        bench.error(f"never six reads in flight, last count {in_flight}")
    await bench.fail_replay()

    # Offer more reads after the failure on other ports
    for index in range(16):
        bench.queue(1 + index % 3, Request(LINE_READ, bench.random_key()))
    bench.log.info("queued 16 reads on ports 1 to 3 after the failure")
    await bench.drain()

    # Complete every read held at the failure
    bench.log.info("%d lines completed after the failure, %d reads in flight at it, closest two %s cycles apart",
                   bench.aborted, in_flight, bench.closest_after_failure)
    if bench.aborted < in_flight:
        bench.error(f"only {bench.aborted} lines completed after the failure, {in_flight} were in flight")
    bench.finish()


class AgeWatch:
    """Follows the starved flag of the first entry admitted, against its age and the cap of the cycle before."""

    def __init__(self, bench):
        self.bench = bench
        self.entry = None
        self.admitted_at = None
        self.cap_before = None
        self.flag = None
        self.changes = []
        self.checked = 0
        self.running = True

    def age(self):
        return sim_cycle() - self.admitted_at

    async def run(self):
        dut = self.bench.dut
        txq = dut.u_subch.u_txq
        while self.running:
            await RisingEdge(dut.clk)
            cycle = sim_cycle()
            cap = resolve(dut.age_cap)
            if self.entry is None:
                if resolve(txq.admit_valid) == 1:
                    self.entry = resolve(txq.admit_idx)
                    self.admitted_at = cycle
                    self.bench.log.info("entry %d admitted at cycle %d with the cap at %d", self.entry, cycle, cap)
                self.cap_before = cap
                continue

            # Starve the entry once its time in the queue exceeds the cap that the register showed a cycle ago
            word = resolve(txq.starved_q)
            flag = None if word is None else (word >> self.entry) & 1
            expected = int(cycle - self.admitted_at > self.cap_before)
            if flag != self.flag:
                self.changes.append((cycle - self.admitted_at, flag))
                self.bench.log.info("starved flag %s at age %d, cap %d a cycle before", flag,
                                    cycle - self.admitted_at, self.cap_before)
            self.flag = flag
            if flag != expected:
                self.bench.error(f"entry {self.entry} at age {cycle - self.admitted_at}: starved flag {flag}, "
                                 f"expected {expected} with the cap at {self.cap_before} a cycle before")
            self.checked += 1
            self.cap_before = cap


async def hold_read(dut, name, seed):
    """Admit one read with the engine disabled, so that it waits for its column command."""
    bench = await setup(dut, name, seed, enable=False, gap_percent=0)
    dut.age_cap.value = AGE_CAP_MAX
    watch = AgeWatch(bench)
    cocotb.start_soon(watch.run())
    bench.queue(0, Request(LINE_READ, (1, 6, 3, 0x1234, 77)))
    for _ in range(50):
        await RisingEdge(dut.clk)
        if watch.entry is not None:
            break
    else:
        bench.error("the read was not admitted within 50 cycles")
    return bench, watch


async def set_cap(bench, cap):
    """Write the cap input and return the first cycle that shows it."""
    await RisingEdge(bench.dut.clk)
    bench.dut.age_cap.value = cap
    return sim_cycle() + 1


async def finish_held_read(bench, watch, expected_changes):
    watch.running = False
    if watch.changes != expected_changes:
        bench.error(f"starved flag changed at (age, flag) {watch.changes}, expected {expected_changes}")
    bench.log.info("starved flag checked in %d cycles", watch.checked)

    # Let the read issue and return its line
    bench.dut.age_cap.value = bench.regmap.get_field("SCHED", "AGE_CAP", bench.regmap["SCHED"].reset)
    await bench.enable()
    await bench.drain()
    bench.finish()


async def wait_cycles(dut, count):
    for _ in range(count):
        await RisingEdge(dut.clk)


@cocotb.test()
async def test_age_cap_change_reaches_queued_read(dut):
    """A read admitted at AGE_CAP 65,535 follows a lowered, a raised and a just-larger cap."""
    bench, watch = await hold_read(dut, "age_cap_change", seed=18)
    start = watch.admitted_at
    await wait_cycles(dut, 300)

    # Lower the cap far below the age
    lowered = await set_cap(bench, 100)
    bench.log.info("cap 100 shown at age %d", lowered - start)
    await wait_cycles(dut, 20)

    # Raise it back above the age
    raised = await set_cap(bench, AGE_CAP_MAX)
    bench.log.info("cap %d shown at age %d", AGE_CAP_MAX, raised - start)
    await wait_cycles(dut, 20)

    # Set it six cycles above the age of the cycle that shows it
    shown = sim_cycle() + 2
    crossing = await set_cap(bench, shown - start + 6)
    bench.log.info("cap %d shown at age %d", shown - start + 6, crossing - start)
    await wait_cycles(dut, 20)

    # The flag follows each cap from the cycle after it shows, and the last cap once the age exceeds it
    await finish_held_read(bench, watch, [(1, 0), (lowered + 1 - start, 1), (raised + 1 - start, 0),
                                          (crossing - start + 7, 1)])


@cocotb.test()
async def test_age_cap_largest_counts_whole_age(dut):
    """A read held at AGE_CAP 65,535 is not starved at age 65,535 and is from 65,536 on."""
    bench, watch = await hold_read(dut, "age_cap_largest", seed=19)
    bench.completion_limit = 4 * AGE_CAP_MAX
    while watch.age() < AGE_CAP_MAX + 8:
        await wait_cycles(dut, min(4096, AGE_CAP_MAX + 8 - watch.age()))
        bench.log.info("held read at age %d", watch.age())
    await finish_held_read(bench, watch, [(1, 0), (AGE_CAP_MAX + 1, 1)])


# Idle row closing
# tRAS of 100 cycles outlasts a lone read's stay in the queue, so the timing rules set the close.
CLOSE_TIMING = {"RAS": 400, "RTP": 240}
CLOSE_QUIET = {"refresh_enable": 0}
CLOSE_WAIT = 300


async def wait_until(dut, cycle):
    while sim_cycle() < cycle:
        await RisingEdge(dut.clk)


class CloseWatch:
    """Commands of sub-channel A and the power unit's rank holds, for the idle-close cases."""

    def __init__(self, bench):
        self.bench = bench
        self.cycles = timing_cycles(bench.timing)
        self.commands = []
        self.holds = {}
        bench.phy.command_listeners.append(self.record)
        cocotb.start_soon(self.sample())

    def record(self, subch, t, command):
        if subch == 0:
            self.commands.append((t // PHASES, command))

    async def sample(self):
        power = self.bench.dut.u_subch.u_power
        while True:
            await RisingEdge(self.bench.dut.clk)
            self.holds[sim_cycle()] = resolve(power.hold_q) or 0

    def on_bank(self, bank, kinds, since=0):
        return [(cycle, command) for cycle, command in self.commands
                if cycle >= since and command.kind in kinds and (command.rank, command.bg, command.bank) == bank]

    def on_rank(self, rank, kinds, since=0):
        return [(cycle, command) for cycle, command in self.commands
                if cycle >= since and command.kind in kinds and command.rank == rank]

    def earliest_close(self, bank, act):
        """First cycle in which an idle PRE may show after the ACT of cycle act, and the rule that sets it."""
        limits = [(act + self.cycles["act_to_pre"], "tRAS")]
        for cycle, command in self.on_bank(bank, (Cmd.RD, Cmd.WR), act):
            if command.kind == Cmd.RD:
                limits.append((cycle + self.cycles["rd_to_pre"], "tRTP"))
            else:
                limits.append((cycle + self.cycles["wr_to_pre"], "write recovery"))
        allowed, rule = max(limits)
        return allowed + 1, rule

    async def closed(self, bank, act, limit=CLOSE_WAIT):
        """Wait until the bank opened in cycle act is closed, then a few cycles more."""
        dut = self.bench.dut
        model = self.bench.phy.dimm.subch[0].banks[bank]
        while model.open_row is not None and sim_cycle() < act + limit:
            await RisingEdge(dut.clk)
        if model.open_row is not None:
            self.bench.error(f"bank {bank} opened in cycle {act} still open {limit} cycles later")
        await wait_cycles(dut, 8)

    async def expect_close(self, bank, act, rule=None):
        """Require the idle PRE of a bank exactly one cycle after the rules allow it."""
        await self.closed(bank, act)
        columns = self.on_bank(bank, (Cmd.RD, Cmd.WR), act)
        closes = [cycle for cycle, _ in self.on_bank(bank, (Cmd.PRE,), act)]
        if columns and columns[-1][1].ap:
            if closes:
                self.bench.error(f"bank {bank}: PRE in cycles {closes} after a column command with ap")
            self.bench.log.info("bank %s closed by ap on the column command of cycle %d", bank, columns[-1][0])
            return None
        expected, binding = self.earliest_close(bank, act)
        if rule is not None and binding != rule:
            self.bench.error(f"bank {bank}: close set by {binding}, the case needs {rule}")
        if closes != [expected]:
            self.bench.error(f"bank {bank} opened in cycle {act}: PRE in cycles {closes}, expected only in "
                             f"cycle {expected}, one cycle after {binding} allows it")
        else:
            self.bench.log.info("bank %s closed in cycle %d, one cycle after %s allows it", bank, expected, binding)
        return expected

    def check_waiting_lines(self):
        """No PRE to a bank while a hit to its open row, admitted in an earlier cycle, waits for its column command."""
        for cycle, command in self.commands:
            if command.kind != Cmd.PRE:
                continue
            bank = (command.rank, command.bg, command.bank)
            acts = [(when, act.row) for when, act in self.on_bank(bank, (Cmd.ACT,)) if when < cycle]
            if not acts:
                continue
            for request in self.bench.admissions:
                rank, bg, index, row, col = request.key
                if (rank, bg, index) != bank or row != acts[-1][1] or request.admitted_at >= cycle:
                    continue
                served = [when for when, column in self.on_bank(bank, (Cmd.RD, Cmd.WR), request.admitted_at)
                          if column.col >> 4 == col]
                if not served or served[0] > cycle:
                    self.bench.error(f"PRE to bank {bank} in cycle {cycle} while {request}, admitted in cycle "
                                     f"{request.admitted_at}, waits for its column command")

    def check_holds(self):
        """No PRE to a rank that the power unit held in the cycle the PRE was loaded."""
        for cycle, command in self.commands:
            if command.kind == Cmd.PRE and (self.holds.get(cycle - 1, 0) >> command.rank) & 1:
                self.bench.error(f"PRE to rank {command.rank} bg {command.bg} bank {command.bank} in cycle {cycle}, "
                                 f"loaded while the power unit held the rank")

    def check_all_closed(self):
        banks = self.bench.phy.dimm.subch[0].banks
        left = sorted(key for key, bank in banks.items() if bank.open_row is not None)
        if left:
            self.bench.error(f"{len(left)} banks left open with nothing queued, first {left[0]}")

    async def finish(self, all_closed=True):
        """Give the last bank time to close, then check the whole run."""
        await wait_cycles(self.bench.dut, self.cycles["act_to_pre"] + 8)
        self.check_waiting_lines()
        self.check_holds()
        if all_closed:
            self.check_all_closed()


async def close_setup(dut, name, seed, timing=CLOSE_TIMING, settings=CLOSE_QUIET):
    bench = await setup(dut, name, seed, gap_percent=0, timing=timing, settings=settings)
    return bench, CloseWatch(bench)


async def admit_at(bench, port, request, cycle):
    """Offer a line so that the queue takes it in the given cycle, the one after its grant."""
    await wait_until(bench.dut, cycle - 2)
    if sim_cycle() != cycle - 2 or bench.offer[port] is not None:
        bench.error(f"{request} cannot be offered for admission in cycle {cycle}")
    if request.kind == LINE_READ:
        request.slot = bench.free_slots[port].pop(0)
    else:
        request.slot = bench.rng.randrange(SLOTS)
    request.offered_at = bench.now()
    bench.offer[port] = request
    bench.drive()


async def open_row(bench, watch, port, key):
    """Admit a lone read and return the cycle of its ACT."""
    request = Request(LINE_READ, key)
    start = sim_cycle() + 2
    await admit_at(bench, port, request, start)
    for _ in range(100):
        await RisingEdge(bench.dut.clk)
        acts = watch.on_bank(key[:3], (Cmd.ACT,), start)
        if acts:
            return acts[0][0]
    bench.error(f"no ACT for {request} admitted in cycle {start}")
    return start


async def lone_write(bench, port, key, cycle):
    request = Request(LINE_WRITE, key, bench.rng.getrandbits(LINE_BITS))
    await admit_at(bench, port, request, cycle)
    return request


@cocotb.test()
async def test_idle_close_after_timing(dut):
    """An open bank with nothing queued is closed one cycle after tRAS, tRTP or write recovery allows."""
    bench, watch = await close_setup(dut, "idle_close_timing", seed=20)

    # Close a lone read's bank once its tRAS has passed
    bank = (0, 1, 2)
    act = await open_row(bench, watch, 0, bank + (0x321, 5))
    await watch.expect_close(bank, act, "tRAS")

    # Close after a second read's tRTP
    bank = (1, 3, 0)
    act = await open_row(bench, watch, 1, bank + (0x77, 9))
    await admit_at(bench, 1, Request(LINE_READ, bank + (0x77, 10)), act + 50)
    await watch.expect_close(bank, act, "tRTP")

    # Close after a write's recovery
    bank = (0, 6, 3)
    act = await open_row(bench, watch, 2, bank + (0x1FF, 17))
    await lone_write(bench, 2, bank + (0x1FF, 18), act + 80)
    await watch.expect_close(bank, act, "write recovery")

    await bench.drain()
    await watch.finish()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_idle_close_one_bank_per_slot(dut):
    """Banks left open together, the lowest bank of rank 0 among them, close one per slot."""
    bench, watch = await close_setup(dut, "idle_close_per_slot", seed=28)

    # Open five banks from four ports in consecutive cycles, with a second read on the lowest
    banks = [(0, 0, 0), (1, 0, 0), (0, 3, 1), (1, 5, 3), (0, 7, 2)]
    start = sim_cycle() + 2
    for port, bank in enumerate(banks[:NUM_PORTS]):
        await admit_at(bench, port, Request(LINE_READ, bank + (0x90 + port, port)), start + port)
    await admit_at(bench, 0, Request(LINE_READ, banks[4] + (0x94, 4)), start + NUM_PORTS + 1)
    await admit_at(bench, 1, Request(LINE_READ, banks[0] + (0x90, 9)), start + 40)
    await wait_until(dut, start + CLOSE_WAIT)

    # Every bank closes once, no earlier than the rules allow
    windows = {}
    for bank in banks:
        acts = watch.on_bank(bank, (Cmd.ACT,), start)
        closes = [cycle for cycle, _ in watch.on_bank(bank, (Cmd.PRE,), start)]
        if len(acts) != 1 or len(closes) != 1:
            bench.error(f"bank {bank}: ACT in cycles {[cycle for cycle, _ in acts]}, PRE in {closes}, "
                        f"expected one of each")
            continue
        earliest, rule = watch.earliest_close(bank, acts[0][0])
        windows[bank] = (earliest, closes[0])
        if closes[0] < earliest:
            bench.error(f"bank {bank}: PRE in cycle {closes[0]}, before cycle {earliest} that {rule} allows")
        else:
            bench.log.info("bank %s closed in cycle %d, earliest %d by %s", bank, closes[0], earliest, rule)

    # Leave no row slot empty while a bank waits past its earliest close
    if windows:
        shown = {close for _, close in windows.values()}
        for cycle in range(min(earliest for earliest, _ in windows.values()), max(shown)):
            waiting = [bank for bank, (earliest, close) in windows.items() if earliest <= cycle < close]
            if waiting and cycle not in shown:
                bench.error(f"cycle {cycle}: no PRE while banks {waiting} wait past their earliest close")

    await bench.drain()
    await watch.finish()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_idle_close_yields_to_admission(dut):
    """A read admitted to the bank in any of the four cycles before its idle PRE would show keeps the row open."""
    bench, watch = await close_setup(dut, "idle_close_admission", seed=21)

    # Close once with nothing admitted, then admit a row hit 4, 3, 2 and 1 cycles ahead of the PRE
    for step, lead in enumerate((None, 4, 3, 2, 1)):
        bank = (step % 2, step + 1, step % NUM_BANK)
        row = 0x40 + step
        act = await open_row(bench, watch, 0, bank + (row, 1))
        close = act + watch.cycles["act_to_pre"] + 1
        if lead is None:
            await watch.expect_close(bank, act, "tRAS")
            continue
        request = Request(LINE_READ, bank + (row, 2))
        await admit_at(bench, 1, request, close - lead)
        await wait_until(dut, close + 30)
        if request.admitted_at != close - lead:
            bench.error(f"{request} admitted in cycle {request.admitted_at}, wanted {close - lead}")

        # The row stays open for the new read, which issues with no ACT before it
        reads = [cycle for cycle, _ in watch.on_bank(bank, (Cmd.RD,), act)]
        early = [cycle for cycle, _ in watch.on_bank(bank, (Cmd.PRE, Cmd.ACT), act + 1)
                 if len(reads) < 2 or cycle < reads[1]]
        if len(reads) != 2 or early:
            bench.error(f"bank {bank}: read admitted in cycle {request.admitted_at}, {lead} before the PRE of cycle "
                        f"{close}, met PRE or ACT in cycles {early} and reads in {reads}")
        else:
            bench.log.info("bank %s: read admitted %d cycles before the PRE of cycle %d issued in cycle %d on the "
                           "open row", bank, lead, close, reads[1])
        await watch.expect_close(bank, act)

    await bench.drain()
    await watch.finish()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_idle_rows_stay_open_without_auto_precharge(dut):
    """With AUTO_PRECHARGE 0 an idle row stays open until a miss to its bank."""
    settings = dict(CLOSE_QUIET, auto_precharge=0)
    bench, watch = await close_setup(dut, "idle_rows_open", seed=22, timing={}, settings=settings)

    # Leave rows open after a lone read, two reads and a read then a write
    banks = [(0, 2, 1), (1, 4, 2), (0, 7, 0)]
    start = sim_cycle()
    act = await open_row(bench, watch, 0, banks[0] + (0x10, 3))
    act = await open_row(bench, watch, 1, banks[1] + (0x11, 4))
    await admit_at(bench, 1, Request(LINE_READ, banks[1] + (0x11, 5)), act + 30)
    act = await open_row(bench, watch, 2, banks[2] + (0x12, 6))
    await lone_write(bench, 2, banks[2] + (0x12, 7), act + 30)
    await bench.drain()
    await wait_cycles(dut, CLOSE_WAIT)
    model = bench.phy.dimm.subch[0].banks
    closes = [(cycle, command.kind.name) for cycle, command in watch.commands
              if cycle >= start and (command.kind in (Cmd.PRE, Cmd.PRESB, Cmd.PREAB) or command.ap)]
    if closes:
        bench.error(f"rows closed with AUTO_PRECHARGE 0: {closes[:4]}")
    for bank in banks:
        if model[bank].open_row is None:
            bench.error(f"bank {bank} closed with AUTO_PRECHARGE 0")
    bench.log.info("%d rows open %d cycles after the last command", len(banks), CLOSE_WAIT)

    # A miss to the first bank closes its row
    since = sim_cycle()
    bench.queue(3, Request(LINE_READ, banks[0] + (0x20, 3)))
    await bench.drain()
    kinds = [command.kind.name for _, command in watch.on_bank(banks[0], (Cmd.PRE, Cmd.ACT, Cmd.RD), since)]
    if kinds != ["PRE", "ACT", "RD"]:
        bench.error(f"miss to bank {banks[0]} gave {kinds}, expected PRE, ACT and RD")
    await watch.finish(all_closed=False)
    bench.check_device()
    bench.finish()


async def refresh_close(dut, name, seed, same_bank, forced):
    """Close one bank before the first refresh interval ends, then leave another open across a refresh."""
    interval = 500
    settings = {"refresh_enable": 1, "refresh_same_bank": int(same_bank), "ref_pullin_max": 0,
                "ref_postpone_max": 1 if forced else 4}
    bench, watch = await close_setup(dut, name, seed, timing=dict(CLOSE_TIMING, REFI=4 * interval),
                                     settings=settings)
    start = sim_cycle()

    # Close with no refresh owed
    bank = (0, 2, 1)
    act = await open_row(bench, watch, 0, bank + (0x500, 3))
    await watch.expect_close(bank, act, "tRAS")

    # Keep rank 0 busy on another bank across the refresh when it is forced
    busy = (0, 5, 1)
    if forced:
        await wait_until(dut, start + interval - 80)
        for col in range(48):
            bench.queue(2, Request(LINE_READ, busy + (0x77, col)))

    # Leave a bank of index 2 open, with nothing queued, when the refresh becomes due
    await wait_until(dut, start + interval - 45)
    bank = (0, 3, 2)
    act = await open_row(bench, watch, 1, bank + (0x600, 8))
    await wait_until(dut, act + watch.cycles["act_to_pre"] + 250)
    closes = [cycle for cycle, _ in watch.on_bank(bank, (Cmd.PRE,), act)]
    kind = Cmd.PRESB if same_bank else Cmd.PREAB
    refresh = Cmd.REFSB if same_bank else Cmd.REFAB
    shut = [cycle for cycle, command in watch.on_rank(0, (kind,), act) if not same_bank or command.bank == bank[2]]
    refreshed = [cycle for cycle, command in watch.on_rank(0, (refresh,), act)
                 if not same_bank or command.bank == bank[2]]
    if closes or not shut or not refreshed or refreshed[0] < shut[0]:
        bench.error(f"bank {bank} opened in cycle {act}: PRE in cycles {closes}, {kind.name} in {shut}, "
                    f"{refresh.name} in {refreshed}, expected only {kind.name} and then {refresh.name}")
    else:
        bench.log.info("bank %s opened in cycle %d closed by %s in cycle %d and refreshed in cycle %d, tRAS "
                       "allows a PRE from cycle %d", bank, act, kind.name, shut[0], refreshed[0],
                       act + watch.cycles["act_to_pre"])

    # The busy bank's reads must reach across the refresh, or the refresh was not forced
    if forced:
        later = [cycle for cycle, _ in watch.on_bank(busy, (Cmd.RD,), refreshed[0] if refreshed else act)]
        if not later:
            bench.error(f"no read of bank {busy} waited across the refresh")
    await bench.drain()
    await watch.finish()
    bench.check_device()
    bench.finish()


@cocotb.test()
async def test_idle_close_yields_to_owed_refresh(dut):
    """An idle rank's owed refresh closes its open bank with PREAB, and no idle PRE goes to the bank."""
    await refresh_close(dut, "idle_close_owed_refresh", 23, same_bank=False, forced=False)


@cocotb.test()
async def test_idle_close_yields_to_forced_refresh(dut):
    """A forced refresh of a busy rank closes its idle bank with PREAB, and no idle PRE goes to the bank."""
    await refresh_close(dut, "idle_close_forced_refresh", 24, same_bank=False, forced=True)


@cocotb.test()
async def test_idle_close_yields_to_forced_same_bank_refresh(dut):
    """A forced same-bank refresh closes the idle bank of its index with PRESB, and no idle PRE goes to it."""
    await refresh_close(dut, "idle_close_forced_refsb", 25, same_bank=True, forced=True)


@cocotb.test()
async def test_idle_close_yields_to_power_down(dut):
    """The power unit's entry closes an idle bank that it takes before the idle PRE, and never meets that PRE."""
    bench, watch = await close_setup(dut, "idle_close_power_down", seed=26)

    # Close with power-down off
    bank = (0, 4, 0)
    act = await open_row(bench, watch, 0, bank + (0x700, 1))
    await watch.expect_close(bank, act, "tRAS")

    # Sweep the power-down timer so that the rank is taken well before, around and after the close
    seen = set()
    for step, timer in enumerate([8] + list(range(62, 84, 2))):
        dut.pd_idle.value = timer
        bank = (0, step % NUM_BG, (step + 1) % NUM_BANK)
        act = await open_row(bench, watch, 0, bank + (0x710 + step, 2))
        close = act + watch.cycles["act_to_pre"] + 1
        await wait_until(dut, close + 60)
        closes = [cycle for cycle, _ in watch.on_bank(bank, (Cmd.PRE,), act)]
        shut = [cycle for cycle, _ in watch.on_rank(0, (Cmd.PREAB,), act)]
        entered = [cycle for cycle, _ in watch.on_rank(0, (Cmd.PDE,), act)]
        taken = min([cycle for cycle, hold in watch.holds.items() if cycle > act + 12 and hold & 1], default=None)
        if not entered:
            bench.error(f"timer {timer}: rank 0 did not enter power-down after its read")
        elif closes == [close] and not shut:
            seen.add("PRE")
        elif not closes and shut:
            seen.add("PREAB")
        else:
            bench.error(f"timer {timer}, bank {bank}: PRE in cycles {closes}, PREAB in {shut}, expected either the "
                        f"PRE in cycle {close} or PREAB alone")
        bench.log.info("timer %d: rank taken in cycle %s, PRE in %s, PREAB in %s, PDE in %s, idle PRE due in %d",
                       timer, taken, closes, shut, entered[:1], close)
    if seen != {"PRE", "PREAB"}:
        bench.error(f"the sweep closed the banks only by {sorted(seen)}")

    dut.pd_idle.value = 0
    await bench.drain()
    await watch.finish()
    bench.check_device()
    bench.finish()


async def freeze(bench, first, length):
    """Hold the scheduler and timing engine frozen from cycle first for length cycles."""
    await wait_until(bench.dut, first - 2)
    bench.dut.replay_freeze_next.value = 1
    await wait_until(bench.dut, first + length - 2)
    bench.dut.replay_freeze_next.value = 0


@cocotb.test()
async def test_idle_close_across_freeze(dut):
    """A replay freeze that starts around the idle PRE holds or delays it, and the PRE still shows once."""
    bench, watch = await close_setup(dut, "idle_close_freeze", seed=27)
    length = 6

    # Close without a freeze, then start a freeze 2 cycles after down to 5 cycles before the PRE
    bank = (1, 0, 3)
    act = await open_row(bench, watch, 0, bank + (0x800, 4))
    await watch.expect_close(bank, act, "tRAS")
    for step, lead in enumerate(range(-2, 6)):
        bank = (step % 2, (step + 1) % NUM_BG, step % NUM_BANK)
        act = await open_row(bench, watch, 1, bank + (0x810 + step, 5))
        close = act + watch.cycles["act_to_pre"] + 1
        first = close - lead
        last = first + length - 1
        await freeze(bench, first, length)
        await watch.closed(bank, act)
        closes = [cycle for cycle, _ in watch.on_bank(bank, (Cmd.PRE,), act)]

        # A PRE already loaded shows after the freeze. One not yet loaded waits for tRAS, whose count
        # stops in the freeze, and for the row picks, which resume in the third or fourth cycle after it.
        if first > close:
            low = high = close
        elif first == close:
            low = high = last + 1
        else:
            low = max(close + length, last + 3)
            high = max(close + length, last + 4)
        if len(closes) != 1 or not low <= closes[0] <= high:
            bench.error(f"freeze in cycles {first} to {last}, idle PRE due in cycle {close}: PRE in cycles {closes}, "
                        f"expected once in cycles {low} to {high}")
        else:
            bench.log.info("freeze in cycles %d to %d, idle PRE due in cycle %d shown in cycle %d", first, last,
                           close, closes[0])
    await bench.drain()
    await watch.finish()
    bench.check_device()
    bench.finish()

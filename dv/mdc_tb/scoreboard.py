"""AXI port monitors and the response scoreboard."""

from collections import deque
from dataclasses import dataclass, field

from cocotb.utils import get_sim_time
from cocotbext.axi.axi_channels import (
    AxiARBus,
    AxiARMonitor,
    AxiAWBus,
    AxiAWMonitor,
    AxiBBus,
    AxiBMonitor,
    AxiRBus,
    AxiRMonitor,
    AxiWBus,
    AxiWMonitor,
)

from .refmodel import (
    LINE_BYTES,
    RESP_NAMES,
    RESP_OKAY,
    RESP_SLVERR,
    burst_beats,
)

COMPLETION_LIMIT = 20000


def known(value, what, report):
    """Integer value of a sampled field; X or Z is reported and read as 0."""
    if value.is_resolvable:
        return int(value)
    report(f"{what} holds X or Z in a handshake")
    return 0


class Tap:
    """Stands in for a monitor's queue and hands each transfer to a callback."""

    def __init__(self, callback):
        self.callback = callback

    def put_nowait(self, item):
        self.callback(item)

    def empty(self):
        return True

    def qsize(self):
        return 0


@dataclass
class WriteBurst:
    awid: int
    address: int
    length: int
    size: int
    burst: int
    accepted: int
    expected_resp: object
    beats: list = field(default_factory=list)
    records: list = field(default_factory=list)
    data_done: bool = False


@dataclass
class ReadBurst:
    arid: int
    address: int
    length: int
    size: int
    burst: int
    accepted: int
    expected_resp: object
    beats: list
    received: int = 0
    first_beat: object = None


class PortScoreboard:
    def __init__(self, index, parent):
        self.index = index
        self.parent = parent
        self.writes = deque()
        self.write_data_waiting = deque()
        self.reads = []
        self.current_read = None
        self.completed_reads = 0
        self.completed_writes = 0
        self.read_beats = 0
        self.write_beats = 0

    def error(self, text):
        self.parent.error(f"port {self.index}: {text}")

    # Write address and data
    def on_aw(self, transfer):
        now = self.parent.now()
        awid = known(transfer.awid, "awid", self.error)
        address = known(transfer.awaddr, "awaddr", self.error)
        length = known(transfer.awlen, "awlen", self.error)
        size = known(transfer.awsize, "awsize", self.error)
        kind = known(transfer.awburst, "awburst", self.error)
        expected = self.parent.model.burst_response(address, length, size, kind)
        burst = WriteBurst(awid, address, length, size, kind, now, expected)
        self.writes.append(burst)
        self.attach_write_data()

    def on_w(self, transfer):
        data = known(transfer.wdata, "wdata", self.error)
        strobe = known(transfer.wstrb, "wstrb", self.error)
        last = known(transfer.wlast, "wlast", self.error)
        self.write_data_waiting.append((data, strobe, last))
        self.write_beats += 1
        self.attach_write_data()

    def attach_write_data(self):
        for burst in self.writes:
            if not self.write_data_waiting:
                return
            if burst.data_done:
                continue
            while self.write_data_waiting and not burst.data_done:
                data, strobe, last = self.write_data_waiting.popleft()
                burst.beats.append((data, strobe))
                expected_last = len(burst.beats) == burst.length + 1
                if bool(last) != expected_last:
                    beat = len(burst.beats) - 1
                    self.error(f"WLAST {last} on beat {beat} of AW {burst.address:#x} len {burst.length}")
                if expected_last:
                    burst.data_done = True
                    self.start_write(burst)

    def start_write(self, burst):
        if burst.expected_resp is not None:
            return
        model = self.parent.model
        per_line = model.write_lines(burst.address, burst.length, burst.size, burst.beats)
        burst.records = model.start_write(self.index, burst.accepted, per_line)

    def on_b(self, transfer):
        now = self.parent.now()
        bid = known(transfer.bid, "bid", self.error)
        resp = known(transfer.bresp, "bresp", self.error)
        if not self.writes:
            self.error(f"B id {bid:#x} {RESP_NAMES[resp]} with no write outstanding")
            return
        burst = self.writes[0]
        if not burst.data_done:
            self.error(f"B id {bid:#x} before the last W beat of AW {burst.address:#x}")
            return
        self.writes.popleft()
        if bid != burst.awid:
            self.error(f"B id {bid:#x}, expected {burst.awid:#x} (AW order) for AW {burst.address:#x}")
        expected = RESP_OKAY if burst.expected_resp is None else burst.expected_resp
        if resp != expected:
            self.error(
                f"BRESP {RESP_NAMES[resp]} for AW {burst.address:#x} len {burst.length} size {burst.size} "
                f"burst {burst.burst}, expected {RESP_NAMES[expected]}"
            )
        self.parent.model.end_write(burst.records, now)
        self.completed_writes += 1
        self.parent.write_latencies.append(now - burst.accepted)

    # Read address and data
    def on_ar(self, transfer):
        now = self.parent.now()
        address = known(transfer.araddr, "araddr", self.error)
        length = known(transfer.arlen, "arlen", self.error)
        size = known(transfer.arsize, "arsize", self.error)
        kind = known(transfer.arburst, "arburst", self.error)
        model = self.parent.model
        expected = model.burst_response(address, length, size, kind)
        beats = burst_beats(address, length, min(size, 5)) if expected is None else [None] * (length + 1)
        self.reads.append(
            ReadBurst(known(transfer.arid, "arid", self.error), address, length, size, kind, now, expected, beats)
        )

    def on_r(self, transfer):
        now = self.parent.now()
        rid = known(transfer.rid, "rid", self.error)
        resp = known(transfer.rresp, "rresp", self.error)
        last = known(transfer.rlast, "rlast", self.error)
        self.read_beats += 1
        burst = self.current_read
        if burst is not None and burst.arid != rid:
            self.error(f"R id {rid:#x} inside burst id {burst.arid:#x} at {burst.address:#x}, bursts must return whole")
            burst = None
        if burst is None:
            burst = next((b for b in self.reads if b.arid == rid), None)
            if burst is None:
                self.error(f"R id {rid:#x} with no read outstanding for that ID")
                return
            self.current_read = burst
        if burst.first_beat is None:
            burst.first_beat = now
            self.parent.read_latencies.append(now - burst.accepted)
        index = burst.received
        burst.received += 1
        expected_last = burst.received == burst.length + 1
        if bool(last) != expected_last:
            self.error(f"RLAST {last} on beat {index} of AR {burst.address:#x} len {burst.length}")
        data = known(transfer.rdata, "rdata", self.error)
        self.check_beat(burst, index, data, resp, now)
        if expected_last or burst.received > burst.length:
            self.reads.remove(burst)
            self.current_read = None
            self.completed_reads += 1

    def check_beat(self, burst, index, data, resp, now):
        model = self.parent.model
        if burst.expected_resp is not None:
            if resp != burst.expected_resp:
                self.error(
                    f"RRESP {RESP_NAMES[resp]} on beat {index} of AR {burst.address:#x} len {burst.length} "
                    f"size {burst.size} burst {burst.burst}, expected {RESP_NAMES[burst.expected_resp]}"
                )
            if data:
                self.error(f"RDATA {data:#x} on beat {index} of error burst AR {burst.address:#x}, expected 0")
            return
        beat = burst.beats[index]
        line = beat.line
        if model.is_uncorrectable(line):
            if resp != RESP_SLVERR:
                self.error(f"RRESP {RESP_NAMES[resp]} on beat {index} of line {line * LINE_BYTES:#x}, expected SLVERR")
            return
        if resp != RESP_OKAY:
            self.error(
                f"RRESP {RESP_NAMES[resp]} on beat {index} of AR {burst.address:#x} "
                f"(line {line * LINE_BYTES:#x}), expected OKAY"
            )
            return
        for byte_address, lane in beat.byte_addresses():
            seen = (data >> (8 * lane)) & 0xFF
            candidates = model.byte_candidates(
                line, byte_address % LINE_BYTES, burst.accepted, now, self.index
            )
            if seen not in candidates:
                shown = ", ".join(f"{c:#04x}" for c in sorted(candidates))
                self.error(
                    f"read data byte {byte_address:#x} (beat {index} of AR {burst.address:#x} id {burst.arid:#x}) "
                    f"is {seen:#04x}, expected one of {shown}"
                )
                self.parent.data_errors += 1
                return

    def outstanding(self):
        return len(self.writes) + len(self.reads)

    def oldest(self):
        times = [b.accepted for b in self.writes] + [b.accepted for b in self.reads]
        return min(times) if times else None

    def flush(self):
        self.writes.clear()
        self.write_data_waiting.clear()
        self.reads.clear()
        self.current_read = None


class Scoreboard:
    def __init__(self, dut, model, period_ps, log, reset=None):
        self.dut = dut
        self.model = model
        self.period_ps = period_ps
        self.log = log
        self.errors = []
        self.data_errors = 0
        self.read_latencies = []
        self.write_latencies = []
        self.ports = [PortScoreboard(index, self) for index in range(4)]
        self.monitors = []
        for index, port in enumerate(self.ports):
            prefix = f"s{index}_axi"
            channels = (
                (AxiAWMonitor, AxiAWBus, port.on_aw),
                (AxiWMonitor, AxiWBus, port.on_w),
                (AxiBMonitor, AxiBBus, port.on_b),
                (AxiARMonitor, AxiARBus, port.on_ar),
                (AxiRMonitor, AxiRBus, port.on_r),
            )
            for monitor_class, bus_class, callback in channels:
                monitor = monitor_class(
                    bus_class.from_prefix(dut, prefix), dut.clk, reset, reset_active_level=False
                )
                monitor.queue = Tap(callback)
                self.monitors.append(monitor)

    def now(self):
        return int(get_sim_time("ps")) // self.period_ps

    def error(self, text):
        self.errors.append(f"cycle {self.now()}: {text}")
        if len(self.errors) <= 30:
            self.log.error(self.errors[-1])

    def outstanding(self):
        return sum(port.outstanding() for port in self.ports)

    def check_completion(self, limit=COMPLETION_LIMIT):
        now = self.now()
        for port in self.ports:
            oldest = port.oldest()
            if oldest is not None and now - oldest > limit:
                self.error(
                    f"port {port.index}: a request accepted at cycle {oldest} is not complete after {limit} cycles"
                )
                return False
        return True

    def flush(self):
        for port in self.ports:
            port.flush()

    def summary(self):
        reads = sum(p.completed_reads for p in self.ports)
        writes = sum(p.completed_writes for p in self.ports)
        return f"{reads} read bursts, {writes} write bursts checked, {len(self.errors)} errors"

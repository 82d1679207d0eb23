"""AXI port monitors and the response scoreboard."""

from collections import defaultdict, deque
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
    flight: object = None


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
    flight: object = None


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
        self.write_latencies = []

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
        prot = known(transfer.awprot, "awprot", self.error)
        model = self.parent.model
        expected = model.burst_response(address, length, size, kind)
        flight, expected = model.firewall.accept(self.index, True, awid, address, prot, now, expected)
        burst = WriteBurst(awid, address, length, size, kind, now, expected, flight=flight)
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
        self.parent.model.firewall.respond(burst.flight, now)
        self.completed_writes += 1
        self.write_latencies.append(now - burst.accepted)
        self.parent.write_latencies.append(now - burst.accepted)

    # Read address and data
    def on_ar(self, transfer):
        now = self.parent.now()
        address = known(transfer.araddr, "araddr", self.error)
        length = known(transfer.arlen, "arlen", self.error)
        size = known(transfer.arsize, "arsize", self.error)
        kind = known(transfer.arburst, "arburst", self.error)
        arid = known(transfer.arid, "arid", self.error)
        prot = known(transfer.arprot, "arprot", self.error)
        model = self.parent.model
        expected = model.burst_response(address, length, size, kind)
        flight, expected = model.firewall.accept(self.index, False, arid, address, prot, now, expected)
        beats = burst_beats(address, length, min(size, 5)) if expected is None else [None] * (length + 1)
        self.reads.append(ReadBurst(arid, address, length, size, kind, now, expected, beats, flight=flight))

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
            self.parent.model.firewall.respond(burst.flight, now)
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
            elif data:
                self.error(f"RDATA {data:#x} on SLVERR beat {index} of line {line * LINE_BYTES:#x}, expected 0")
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


# Error handling seen at the DRAM
ERROR_INTERRUPTS = ("CORR", "UNCORR", "POISON", "DEV_MARKED", "DEV_RETIRED", "LOG_OVF", "DEV_CANDIDATE")
STATUS_SETTLE_CYCLES = 4
LOG_REGISTERS = ("LOG_INFO", "LOG_LOC", "LOG_SYNDROME", "LOG_ADDR_LO", "LOG_ADDR_HI")


def poison_free(burst):
    """The burst with the poison pattern taken out of every codeword's check symbols."""
    from . import ecc

    for k in range(ecc.CODEWORDS):
        for device in (8, 9):
            burst = ecc.corrupt_symbol(burst, k, device, ecc.POISON_PATTERN[k])
    return burst


class ErrorObserver:
    """Decodes every DRAM read with the error model, in the mode its data arrival gives it.

    A read that follows an uncorrectable first read of the same location is its re-read.
    The observer checks that nothing else reaches the location between the two, that a
    corrected line is written back with its corrected data as the next access, and that a
    failed read-modify-write writes the poison pattern.
    """

    def __init__(self, env, model):
        self.env = env
        self.model = model
        self.pending = []
        self.sources = {}
        self.default_source = None
        self.waiting = {}
        self.history = defaultdict(list)
        self.expectations = []
        self.outcomes = []
        for sub in env.phy.dimm.subch:
            sub.read_listeners.append(self.on_read)
            sub.write_listeners.append(self.on_write)

    def error(self, text):
        self.env.scoreboard.error(text)

    # DRAM traffic
    def data_edge(self, t):
        """Cycle edge that samples the last read-data phase of an RD at tCK t."""
        timing = self.env.phy.dimm.timing
        return (t + timing.CL + 7) // 4 + self.env.phy.read_delay_cycles

    def on_read(self, subch, t, key, burst):
        self.pending.append((self.data_edge(t), subch, t, key, burst))
        self.history[(subch, key)].append((t, "RD", burst))

    def on_write(self, subch, t, key, burst):
        self.history[(subch, key)].append((t, "WR", burst))

    def tag(self, line, source):
        """Name the source of the reads of an AXI line until tagged again."""
        subch, key = self.env.device_key(line)
        self.sources[(subch, key)] = (source, line * 64)
        return subch, key

    # Verdicts in arrival order
    def settle(self, upto=None):
        upto = self.env.now() if upto is None else upto
        ready = sorted(entry for entry in self.pending if entry[0] <= upto)
        self.pending = [entry for entry in self.pending if entry[0] > upto]
        for edge, subch, t, key, burst in ready:
            self.process(edge, subch, t, key, burst)

    def process(self, edge, subch, t, key, burst):
        from .refmodel import SOURCE_READ, SOURCE_RMW
        from . import ecc

        decoded = self.model.decode(subch, key[0], burst, edge)
        place = (subch, key)
        first = self.waiting.pop(place, None)
        if first is not None:
            between = [e for e in self.history[place] if first[0] < e[0] < t]
            if between:
                self.error(f"subch {subch} {key}: {between[0][1]} at tCK {between[0][0]} between a failed read "
                           f"at tCK {first[0]} and its re-read at tCK {t}")
            reads = [first[1], decoded]
        elif decoded.verdict == "uncorrectable":
            self.waiting[place] = (t, decoded)
            return
        else:
            reads = [decoded]
        source, address = self.sources.get(place, (self.default_source, 0))
        if source is None:
            self.error(f"subch {subch} {key}: read at tCK {t} of a location that no test access reads")
            source = SOURCE_READ
        outcome = self.model.finish(source, subch, key, address, reads)
        self.outcomes.append((edge, subch, key, source, outcome))
        if source == SOURCE_READ and place in self.sources:
            expected = self.env.model.is_uncorrectable(address // LINE_BYTES)
            if expected != (outcome.response == RESP_SLVERR):
                self.error(f"line {address:#x}: the error model gives {RESP_NAMES[outcome.response]} at tCK {t}, "
                           f"the test expects {'SLVERR' if expected else 'OKAY'}")
        if outcome.write_back:
            self.expectations.append((place, t, "write-back", ecc.encode_line(outcome.final.data)))
        elif outcome.poisoned:
            self.expectations.append((place, t, "poisoned write", None))
        elif source == SOURCE_RMW:
            self.expectations.append((place, t, "merged write", None))

    def retire(self, subch, rank, device, edge):
        """Apply a software retirement whose APB access phase is sampled at edge."""
        self.settle(edge - 1)
        return self.model.software_retire(subch, rank, device, edge)

    def writes_after(self, place, t):
        return [e for e in self.history[place] if e[1] == "WR" and e[0] > t]

    def check(self):
        """Check every open re-read and expected write once the block is idle."""
        from . import ecc

        self.settle()
        for place, (t, _) in self.waiting.items():
            self.error(f"subch {place[0]} {place[1]}: uncorrectable read at tCK {t} was never re-read")
        for place, t, what, burst in self.expectations:
            later = sorted(e for e in self.history[place] if e[0] > t)
            if not later:
                self.error(f"subch {place[0]} {place[1]}: no {what} after the read at tCK {t}")
                continue
            when, kind, seen = later[0]
            if kind != "WR":
                self.error(f"subch {place[0]} {place[1]}: RD at tCK {when} before the {what} of the read at tCK {t}")
            elif what == "write-back" and seen != burst:
                self.error(f"subch {place[0]} {place[1]}: write-back at tCK {when} does not carry the corrected line")
            elif what == "poisoned write" and ecc.decode_burst(poison_free(seen))[1] != ecc.CLEAN:
                self.error(f"subch {place[0]} {place[1]}: write at tCK {when} after a failed RMW is not poisoned")
        self.expectations = []

    # Registers
    async def read_log(self, pop=True):
        """Read every entry of the error log, oldest first, popping each one."""
        env = self.env
        regmap = env.regmap
        status = await env.read_reg("LOG_STATUS")
        count = regmap.get_field("LOG_STATUS", "COUNT", status)
        entries = []
        for _ in range(count if pop else min(count, 1)):
            entry = {}
            for name in LOG_REGISTERS:
                entry[name] = regmap.unpack(name, await env.read_reg(name))
            entries.append(entry)
            if pop:
                await env.write_reg("LOG_STATUS", regmap.pack("LOG_STATUS", POP=1))
        return status, entries

    async def check_log(self, expect_overflow=False):
        """Compare the whole log, field by field, with the model's, and empty both."""
        env = self.env
        self.settle()
        status, entries = await self.read_log()
        expected = [entry.fields() for entry in self.model.log]
        count = env.regmap.get_field("LOG_STATUS", "COUNT", status)
        overflow = env.regmap.get_field("LOG_STATUS", "OVERFLOW", status)
        if count != len(expected):
            self.error(f"LOG_STATUS.COUNT {count}, the model holds {len(expected)} entries")
        if overflow != int(self.model.overflow) or (expect_overflow is not None and overflow != int(expect_overflow)):
            self.error(f"LOG_STATUS.OVERFLOW {overflow}, model {int(self.model.overflow)}")
        for index, (seen, wanted) in enumerate(zip(entries, expected)):
            for register, fields in wanted.items():
                for field, value in fields.items():
                    if seen[register][field] != value:
                        self.error(f"log entry {index}: {register}.{field} is {seen[register][field]:#x}, "
                                   f"expected {value:#x}")
        self.model.log.clear()
        after = await env.read_reg("LOG_INFO")
        if after:
            self.error(f"LOG_INFO {after:#x} on an empty log, expected 0")
        return entries

    async def check_counters(self):
        env = self.env
        self.settle()
        for subch in range(2):
            for name, value in self.model.counters[subch].items():
                seen = await env.read_reg(f"ERRCNT{subch}_{name}")
                if seen != value:
                    self.error(f"ERRCNT{subch}_{name} is {seen}, expected {value}")

    async def check_devices(self):
        env = self.env
        regmap = env.regmap
        self.settle()
        for (subch, rank), slot in self.model.slots.items():
            name = f"DEVSTATE{2 * subch + rank}"
            seen = regmap.unpack(name, await env.read_reg(name))
            wanted = {
                "MARKED": int(slot.marked), "RETIRED": int(slot.retired),
                "DEVICE": slot.device if slot.marked else seen["DEVICE"],
                "CANDIDATE": int(slot.candidate),
                "CANDIDATE_DEVICE": slot.candidate_device if slot.candidate else seen["CANDIDATE_DEVICE"],
            }
            for field, value in wanted.items():
                if seen[field] != value:
                    self.error(f"{name}.{field} is {seen[field]}, expected {value}")
            for first in (0, 4, 8):
                counts_name = f"DEVCOUNT{2 * subch + rank}_D{first}"
                counts = regmap.unpack(counts_name, await env.read_reg(counts_name))
                for field, value in counts.items():
                    device = int(field[3:])
                    if value != self.model.device_count(subch, rank, device):
                        self.error(f"{counts_name}.{field} is {value}, expected "
                                   f"{self.model.device_count(subch, rank, device)}")

    async def check_interrupts(self, clear=True):
        """Compare the error bits of INT_STATUS with the model, and clear them."""
        env = self.env
        regmap = env.regmap
        self.settle()

        # Leave the status a few cycles to follow its event, because the specification gives it no latency
        await env.cycles(STATUS_SETTLE_CYCLES)
        seen = regmap.unpack("INT_STATUS", await env.read_reg("INT_STATUS"))
        for name in ERROR_INTERRUPTS:
            if seen[name] != int(name in self.model.interrupts):
                self.error(f"INT_STATUS.{name} is {seen[name]}, expected {int(name in self.model.interrupts)}")
        if clear:
            await env.write_reg("INT_STATUS", regmap.pack("INT_STATUS", **{n: 1 for n in ERROR_INTERRUPTS}))
            self.model.clear_interrupts(ERROR_INTERRUPTS)
        return seen

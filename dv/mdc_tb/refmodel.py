"""Transaction-level reference model of the controller."""

from dataclasses import dataclass, field

LINE_BYTES = 64
BUS_BYTES = 32
PAGE_BYTES = 4096
MAX_SIZE = 5
RESP_OKAY = 0
RESP_EXOKAY = 1
RESP_SLVERR = 2
RESP_DECERR = 3
BURST_FIXED = 0
BURST_INCR = 1
BURST_WRAP = 2
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}
LINE_MASK_ALL = (1 << LINE_BYTES) - 1


def capacity_bytes(two_ranks, row_bits):
    return 1 << (6 + 1 + 3 + 7 + 2 + int(two_ranks) + row_bits)


@dataclass
class Beat:
    index: int
    address: int
    first_lane: int
    last_lane: int

    @property
    def line(self):
        return self.address // LINE_BYTES

    def byte_addresses(self):
        base = self.address - (self.address % BUS_BYTES)
        return [(base + lane, lane) for lane in range(self.first_lane, self.last_lane + 1)]


def burst_beats(address, length, size):
    """Beats of an INCR burst of length + 1 transfers of 2**size bytes."""
    nbytes = 1 << size
    aligned = address - (address % nbytes)
    beats = []
    for index in range(length + 1):
        beat_address = address if index == 0 else aligned + index * nbytes
        beat_aligned = beat_address - (beat_address % nbytes)
        first_lane = beat_address % BUS_BYTES
        last_lane = (beat_aligned % BUS_BYTES) + nbytes - 1
        beats.append(Beat(index, beat_address, first_lane, last_lane))
    return beats


def burst_last_byte(address, length, size):
    nbytes = 1 << size
    aligned = address - (address % nbytes)
    return aligned + (length + 1) * nbytes - 1


@dataclass
class WriteRecord:
    port: int
    sequence: int
    start: int
    mask: int
    data: int
    end: object = None


@dataclass
class LineState:
    records: list = field(default_factory=list)
    uncorrectable: bool = False


class RefModel:
    """Predicts responses and the data every read line may return."""

    def __init__(self, two_ranks=True, row_bits=16):
        from .firewall import FirewallModel

        self.capacity = capacity_bytes(two_ranks, row_bits)
        self.lines = {}
        self.sequence = 0
        self.firewall = FirewallModel()

    # Response rules
    def burst_response(self, address, length, size, burst):
        """Response of a whole burst that makes no memory access, or None for a normal one."""
        if burst in (BURST_FIXED, BURST_WRAP) or burst > BURST_WRAP or size > MAX_SIZE:
            return RESP_SLVERR
        last = burst_last_byte(address, length, size)
        if address // PAGE_BYTES != last // PAGE_BYTES:
            return RESP_SLVERR
        if last >= self.capacity:
            return RESP_DECERR
        return None

    def lines_of(self, address, length, size):
        first = address // LINE_BYTES
        last = burst_last_byte(address, length, size) // LINE_BYTES
        return list(range(first, last + 1))

    # Writes
    def write_lines(self, address, length, size, beats_data):
        """Split a write burst into per-line byte masks and data; beats_data is [(data, strb)]."""
        per_line = {}
        for beat, (data, strobe) in zip(burst_beats(address, length, size), beats_data):
            for byte_address, lane in beat.byte_addresses():
                if not (strobe >> lane) & 1:
                    continue
                line = byte_address // LINE_BYTES
                offset = byte_address % LINE_BYTES
                mask, value = per_line.get(line, (0, 0))
                byte = (data >> (8 * lane)) & 0xFF
                per_line[line] = (mask | (1 << offset), value | (byte << (8 * offset)))
        for line in self.lines_of(address, length, size):
            per_line.setdefault(line, (0, 0))
        return per_line

    def start_write(self, port, cycle, per_line):
        self.sequence += 1
        records = []
        for line, (mask, data) in per_line.items():
            record = WriteRecord(port, self.sequence, cycle, mask, data)
            self.line(line).records.append(record)
            records.append(record)
        return records

    def end_write(self, records, cycle):
        for record in records:
            record.end = cycle

    def line(self, line):
        state = self.lines.get(line)
        if state is None:
            state = LineState()
            self.lines[line] = state
        return state

    # Reads
    def byte_candidates(self, line, offset, read_start, read_end, reader=None):
        """Values byte offset of a line may hold for a read accepted at read_start and done at read_end.

        A port admits its own read ahead of a write whose AW it accepted later, so such writes are
        not candidates for that port's read.
        """
        state = self.lines.get(line)
        if state is None:
            return {0}
        bit = 1 << offset
        writers = [
            r
            for r in state.records
            if r.mask & bit and r.start <= read_end and not (r.port == reader and r.start > read_start)
        ]
        definite = [r for r in writers if r.end is not None and r.end < read_start]
        pending = [r for r in writers if r.end is None or r.end >= read_start]
        candidates = set()
        latest = []
        for record in definite:
            superseded = any(
                other is not record and self.ordered(record, other) for other in definite
            )
            if not superseded:
                latest.append(record)
        if not definite:
            candidates.add(0)
        for record in latest + pending:
            candidates.add((record.data >> (8 * offset)) & 0xFF)
        return candidates

    @staticmethod
    def ordered(first, second):
        """True when first is surely admitted before second."""
        if first.port == second.port:
            return first.sequence < second.sequence
        return first.end is not None and first.end < second.start

    def is_uncorrectable(self, line):
        state = self.lines.get(line)
        return state is not None and state.uncorrectable

    def mark_uncorrectable(self, line, value=True):
        self.line(line).uncorrectable = value

    def final_line(self, line):
        """Line content once every write has finished, or None when the order is open."""
        state = self.lines.get(line)
        if state is None:
            return 0
        if any(r.end is None for r in state.records):
            return None
        value = 0
        for offset in range(LINE_BYTES):
            candidates = self.byte_candidates(line, offset, 1 << 60, 1 << 60)
            if len(candidates) != 1:
                return None
            value |= candidates.pop() << (8 * offset)
        return value

    def clear(self):
        self.lines.clear()
        self.firewall.reset()


# Error manager
SOURCE_READ = 0
SOURCE_RMW = 1
SOURCE_SCRUB = 2
VERDICT_CODE = {"clean": 0, "corrected": 1, "uncorrectable": 2}
LOG_DEPTH = 16
COUNT_LIMIT = 255
COUNTER_WRAP = 1 << 32
AUTO_RETIRE_DELAY = 5
COUNTER_NAMES = ("CORRECTED", "UNCORR", "RETRY_GOOD", "SCRUB_CORRECTED")


@dataclass
class LineDecode:
    """Verdict of one read of a line under the error-handling rules."""

    verdict: str
    data: bytes
    localized: object
    codeword: int
    s1: int
    s2: int
    located: int
    erasure: object


def decode_line(burst, retired=None):
    """Decode a burst in normal decoding, or in erasure decoding with a retired device.

    A line whose only corrections are at the retired device counts as clean, and
    localization always uses the single-error rule of normal decoding.
    """
    from . import ecc

    data, status, localized, results = ecc.decode_burst(burst)
    if retired is not None:
        data, status, _, _ = ecc.decode_burst(burst, erase_device=retired)
        if status == ecc.CORRECTED:
            status = ecc.CLEAN
    reported = next((k for k, r in enumerate(results) if r.syndrome != (0, 0)), None)
    if reported is None:
        return LineDecode(status, data, None, 0, 0, 0, 0, retired)
    s1, s2 = results[reported].syndrome
    located = localized if localized is not None else (results[reported].device or 0)
    return LineDecode(status, data, localized, reported, s1, s2, located, retired)


@dataclass
class MarkSlot:
    marked: bool = False
    retired: bool = False
    device: int = 0
    candidate: bool = False
    candidate_device: int = 0
    retire_from: object = None


@dataclass
class LogEntry:
    source: int
    verdict: int
    retried: bool
    localized: bool
    device: int
    codeword: int
    s1: int
    s2: int
    subch: int
    rank: int
    bg: int
    bank: int
    row: int
    col: int
    addr_valid: bool
    address: int

    def fields(self):
        """Register fields of the entry, named as in the register description."""
        return {
            "LOG_INFO": {
                "VALID": 1, "SOURCE": self.source, "VERDICT": self.verdict, "RETRIED": int(self.retried),
                "LOCALIZED": int(self.localized), "ADDR_VALID": int(self.addr_valid), "SUBCH": self.subch,
                "RANK": self.rank, "DEVICE": self.device, "CODEWORD": self.codeword,
            },
            "LOG_LOC": {"COL": self.col, "BANK": self.bank, "BG": self.bg, "ROW": self.row},
            "LOG_SYNDROME": {"S1": self.s1, "S2": self.s2},
            "LOG_ADDR_LO": {"ADDR": (self.address >> 6) & ((1 << 26) - 1) if self.addr_valid else 0},
            "LOG_ADDR_HI": {"ADDR": (self.address >> 32) & 0xFF if self.addr_valid else 0},
        }


@dataclass
class LineOutcome:
    """What the ports and the DRAM see for one line after its final read."""

    response: int
    data: bytes
    write_back: bool
    poisoned: bool
    retried: bool
    final: LineDecode
    entry: object


class ErrorModel:
    """Verdicts, device counts, mark slots, retirement, log, counters and interrupts."""

    def __init__(self, mark_count=16, auto_retire=False):
        self.mark_count = mark_count
        self.auto_retire = auto_retire
        self.counts = {}
        self.slots = {(subch, rank): MarkSlot() for subch in range(2) for rank in range(2)}
        self.log = []
        self.overflow = False
        self.counters = [dict.fromkeys(COUNTER_NAMES, 0) for _ in range(2)]
        self.interrupts = set()

    # Decoding mode
    def erased_device(self, subch, rank, edge):
        """Retired device whose erasure decoding applies to a line whose last data arrives at edge."""
        slot = self.slots[(subch, rank)]
        if slot.retired and slot.retire_from is not None and edge >= slot.retire_from:
            return slot.device
        return None

    def decode(self, subch, rank, burst, edge):
        """Decode one read of a line, count a localized device and mark or retire it."""
        result = decode_line(burst, self.erased_device(subch, rank, edge))
        device = result.localized
        slot = self.slots[(subch, rank)]
        if device is not None and not (slot.retired and slot.device == device):
            key = (subch, rank, device)
            before = self.counts.get(key, 0)
            self.counts[key] = min(before + 1, COUNT_LIMIT)
            if self.mark_count and before + 1 == self.mark_count:
                self.reach_mark(slot, device, edge)
        return result

    def reach_mark(self, slot, device, edge):
        if not slot.marked:
            slot.marked = True
            slot.device = device
            self.interrupts.add("DEV_MARKED")
            if self.auto_retire:
                slot.retired = True
                slot.retire_from = edge + AUTO_RETIRE_DELAY
                self.interrupts.add("DEV_RETIRED")
        elif slot.device != device:
            slot.candidate = True
            slot.candidate_device = device
            self.interrupts.add("DEV_CANDIDATE")

    def software_retire(self, subch, rank, device, edge):
        """Apply a write of RETIRE in the access phase at edge; False when it must be refused."""
        slot = self.slots[(subch, rank)]
        if device > 9 or slot.retired:
            return False
        slot.marked = True
        slot.retired = True
        slot.device = device
        slot.retire_from = edge
        self.interrupts.add("DEV_RETIRED")
        return True

    # Final verdict of a line
    def finish(self, source, subch, location, address, reads):
        """Apply the action table to the reads of one line (one, or two with a re-read)."""
        first = reads[0]
        retried = first.verdict == "uncorrectable"
        if retried and len(reads) != 2:
            raise ValueError("an uncorrectable first read needs its re-read")
        final = reads[-1]
        counters = self.counters[subch]
        response = RESP_OKAY
        write_back = False
        poisoned = False
        if final.verdict == "corrected":
            counters["CORRECTED"] = (counters["CORRECTED"] + 1) % COUNTER_WRAP
            self.interrupts.add("CORR")
            if source == SOURCE_SCRUB:
                counters["SCRUB_CORRECTED"] = (counters["SCRUB_CORRECTED"] + 1) % COUNTER_WRAP
            write_back = source != SOURCE_RMW
        elif final.verdict == "uncorrectable":
            counters["UNCORR"] = (counters["UNCORR"] + 1) % COUNTER_WRAP
            self.interrupts.add("UNCORR")
            if source == SOURCE_READ:
                response = RESP_SLVERR
                self.interrupts.add("POISON")
            poisoned = source == SOURCE_RMW
        if retried and final.verdict != "uncorrectable":
            counters["RETRY_GOOD"] = (counters["RETRY_GOOD"] + 1) % COUNTER_WRAP
        entry = None
        if retried or final.verdict != "clean":
            rank, bg, bank, row, col = location
            entry = LogEntry(
                source, VERDICT_CODE[final.verdict], retried, final.localized is not None, final.located,
                final.codeword, final.s1, final.s2, subch, rank, bg, bank, row, col,
                source == SOURCE_READ, address if source == SOURCE_READ else 0,
            )
            self.push_log(entry)
        data = bytes(LINE_BYTES) if response == RESP_SLVERR else final.data
        return LineOutcome(response, data, write_back, poisoned, retried, final, entry)

    # Log
    def push_log(self, entry):
        if len(self.log) >= LOG_DEPTH:
            self.overflow = True
            self.interrupts.add("LOG_OVF")
            return
        self.log.append(entry)

    def pop_log(self):
        if self.log:
            self.log.pop(0)

    def clear_interrupts(self, names):
        self.interrupts.difference_update(names)

    def device_count(self, subch, rank, device):
        return self.counts.get((subch, rank, device), 0)

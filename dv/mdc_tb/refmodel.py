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
        self.capacity = capacity_bytes(two_ranks, row_bits)
        self.lines = {}
        self.sequence = 0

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

"""Firewall reference model."""

import re
from dataclasses import dataclass

from .refmodel import RESP_DECERR, RESP_SLVERR

NUM_PORTS = 4
NUM_WINDOWS = 8
PAGE_SHIFT = 12
PAGE_MASK = (1 << 28) - 1
COUNT_LIMIT = 65535
ALL_ACCESS = 0xF
S_RD, S_WR, NS_RD, NS_WR = 1, 2, 4, 8
FW_BASE = 0x1100
FW_END = 0x13FF
WINDOW_ENABLE = 1 << 8
PROT_NONSECURE = 0b010
MAPPING_NAME = re.compile(r"^(GEOMETRY|REGION\d+_(BASE_LO|BASE_HI|SIZE|CFG)|FOLD_\w+)$")
WINDOW_NAME = re.compile(r"^WINDOW(\d+)_(BASE|LIMIT|CFG)$")
DEFAULT_NAME = re.compile(r"^FWPORT(\d+)_DEFAULT$")
REFUSED_NAME = re.compile(r"^FWPORT(\d+)_REFUSED$")
OPEN_AFTER_LOCK = ("FW_CTRL", "FW_LOCK", "FW_INT_STATUS", "FW_INT_ENABLE", "FW_CLEAR")


def access_bit(write, nonsecure):
    return 1 << (2 * int(nonsecure) + int(write))


def lane_mask(strobe):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strobe >> lane) & 1)


@dataclass
class Window:
    base: int = 0
    limit: int = 0
    access: int = 0
    enable: bool = False

    def contains(self, page):
        return self.enable and self.base <= page <= self.limit


@dataclass
class Setting:
    """Windows and default bits of every port, as applied by one commit."""

    defaults: list
    windows: list

    def copy(self):
        return Setting(list(self.defaults), [[Window(**vars(w)) for w in port] for port in self.windows])

    def access(self, port, page):
        for window in reversed(self.windows[port]):
            if window.contains(page):
                return window.access
        return self.defaults[port]


@dataclass
class Flight:
    """One burst from its address handshake to its response handshake."""

    port: int
    write: bool
    ident: int
    address: int
    nonsecure: bool
    accepted: int
    refused: bool
    response: object = None


class FirewallModel:
    """Verdicts, settled bits, refusal record, counts and registers of the four firewalls."""

    def __init__(self, regmap=None, default_input=0xFFFF):
        self._regmap = regmap
        self.default_input = default_input
        self.reset()

    @property
    def regmap(self):
        if self._regmap is None:
            from .regs import RegisterMap

            self._regmap = RegisterMap()
        return self._regmap

    @regmap.setter
    def regmap(self, value):
        self._regmap = value

    # Reset
    def reset(self, default_input=None):
        if default_input is not None:
            self.default_input = default_input
        defaults = [(self.default_input >> (4 * p)) & ALL_ACCESS for p in range(NUM_PORTS)]
        empty = [[Window() for _ in range(NUM_WINDOWS)] for _ in range(NUM_PORTS)]
        self.shadow = Setting(defaults, empty)
        self.history = [(-1, self.shadow.copy())]
        self.commits = []
        self.window_locks = 0
        self.global_lock = False
        self.int_enable = False
        self.enable_changes = [(-1, False)]
        self.flights = []
        self.refusals = []
        self.record_clears = [-1]
        self.count_clears = [-1]
        self.status_clears = [-1]

    # Verdicts
    def setting_at(self, edge):
        """Setting that checks a burst whose address handshake is at edge."""
        for commit_edge, setting in reversed(self.history):
            if commit_edge < edge:
                return setting
        return self.history[0][1]

    def allowed(self, port, write, address, nonsecure, edge):
        page = (address >> PAGE_SHIFT) & PAGE_MASK
        return bool(self.setting_at(edge).access(port, page) & access_bit(write, nonsecure))

    def accept(self, port, write, ident, address, prot, edge, expected):
        """Decide a burst at its address handshake and return its flight and expected response.

        expected is the response of the other rules (None for a normal burst). An illegal
        burst keeps SLVERR, and a refusal replaces the capacity check.
        """
        nonsecure = bool(prot & PROT_NONSECURE)
        refused = expected != RESP_SLVERR and not self.allowed(port, write, address, nonsecure, edge)
        flight = Flight(port, write, ident, address, nonsecure, edge, refused)
        self.flights.append(flight)
        if refused:
            self.refusals.append(flight)
            expected = RESP_DECERR
        return flight, expected

    def respond(self, flight, edge):
        if flight is not None and flight.response is None:
            flight.response = edge

    # Settled bits
    def settled(self, sample):
        """FW_STATUS.SETTLED of a read sampled at edge sample."""
        earlier = [edge for edge in self.commits if edge < sample]
        if not earlier:
            return (1 << NUM_PORTS) - 1
        commit = earlier[-1]
        bits = (1 << NUM_PORTS) - 1
        for flight in self.flights:
            if flight.accepted <= commit and (flight.response is None or flight.response >= sample):
                bits &= ~(1 << flight.port)
        return bits

    def in_flight(self, port=None):
        return [f for f in self.flights if f.response is None and (port is None or f.port == port)]

    # Refusal record and counts
    @staticmethod
    def reach_window(flight):
        """Edges between which a refusal reaches the record, the counts and REFUSED."""
        high = flight.response if flight.response is not None else 1 << 62
        return flight.accepted, high

    def refusals_between(self, clear, sample):
        """Refusals that surely and that possibly reached state between a clear and a sample."""
        sure, maybe = [], []
        for flight in self.refusals:
            low, high = self.reach_window(flight)
            if high < clear or low >= sample:
                continue
            maybe.append(flight)
            if low >= clear and high < sample:
                sure.append(flight)
        return sure, maybe

    @staticmethod
    def last_before(edges, sample):
        return max(edge for edge in edges if edge < sample)

    def count_range(self, port, sample):
        clear = self.last_before(self.count_clears, sample)
        sure, maybe = self.refusals_between(clear, sample)
        low = sum(1 for f in sure if f.port == port)
        high = sum(1 for f in maybe if f.port == port)
        return min(low, COUNT_LIMIT), min(high, COUNT_LIMIT)

    def status_range(self, sample):
        clear = self.last_before(self.status_clears, sample)
        sure, maybe = self.refusals_between(clear, sample)
        return int(bool(sure)), int(bool(maybe))

    def record_words(self, sample):
        """Allowed (FW_RECORD, ADDR_LO, ADDR_HI) words of a read sampled at edge sample.

        A clear drops only VALID and OVERFLOW, so an empty record still shows the fields of
        the refusal it held at the clear.
        """
        clear = self.last_before(self.record_clears, sample)
        sure, maybe = self.refusals_between(clear, sample)
        valid = {1} if sure else ({0, 1} if maybe else {0})
        overflow = {1} if len(sure) >= 2 else ({0} if len(maybe) <= 1 else {0, 1})
        words = set()
        if 0 in valid:
            if clear < 0:
                words.add((0, 0, 0))
            else:
                words |= {(info & ~3, low, high) for info, low, high in self.record_words(clear)}
        if 1 not in valid:
            return words
        for flight in self.possible_firsts(maybe, sure):
            for flag in overflow:
                info = 1 | flag << 1 | int(flight.write) << 2 | int(flight.nonsecure) << 3
                info |= flight.port << 4 | (flight.ident & 0xFF) << 8
                words.add((info, flight.address & 0xFFFFFFFF, (flight.address >> 32) & 0xFF))
        return words

    @staticmethod
    def possible_firsts(maybe, sure):
        """Refusals of maybe that no other refusal of sure must have reached the record before.

        A sure refusal comes first when its response is before the other's handshake, or when it
        is of the same port and direction with an earlier handshake. Only the two earliest
        responses and the earliest handshake of each port and direction are kept, so a saturating
        run of refusals stays linear.
        """
        responses = sorted((f.response, index) for index, f in enumerate(sure) if f.response is not None)[:2]
        own = {id(f): index for index, f in enumerate(sure)}
        earliest = {}
        for f in sure:
            key = (f.port, f.write)
            earliest[key] = min(earliest.get(key, f.accepted), f.accepted)
        firsts = []
        for f in maybe:
            others = [edge for edge, index in responses if index != own.get(id(f))]
            if others and others[0] < f.accepted:
                continue
            if earliest.get((f.port, f.write), f.accepted) < f.accepted:
                continue
            firsts.append(f)
        return firsts

    def irq_range(self, sample):
        """Allowed fw_irq at edge sample, open for two cycles after a change of its inputs."""
        edges = (sample - 2, sample - 1, sample)
        statuses = [self.status_range(edge) for edge in edges]
        enables = {self.enable_at(edge) for edge in edges}
        low = min(status[0] for status in statuses) if enables == {True} else 0
        high = max(status[1] for status in statuses) if True in enables else 0
        return low, high

    def enable_at(self, sample):
        return [enabled for edge, enabled in self.enable_changes if edge < sample][-1]

    # Registers
    def name_of(self, address):
        reg = self.regmap.by_offset.get(address)
        return reg.name if reg else None

    def is_firewall(self, address):
        return FW_BASE <= address <= FW_END

    def write_refused(self, name, secure):
        """True when the rules of secure registers and locks refuse a write, None when they leave it open."""
        reg = self.regmap[name]
        if reg.secure and not secure:
            return True
        if name in OPEN_AFTER_LOCK:
            return False
        match = WINDOW_NAME.match(name)
        if match and (self.global_lock or (self.window_locks >> int(match.group(1))) & 1):
            return True
        if self.global_lock and (DEFAULT_NAME.match(name) or MAPPING_NAME.match(name)):
            return True
        if self.is_firewall(reg.offset):
            return False
        return None

    def apb_write(self, address, value, strobe, secure, edge):
        """Apply a write whose access phase completes at edge; return the predicted PSLVERR or None."""
        name = self.name_of(address)
        if name is None:
            return True if self.is_firewall(address) else None
        refused = self.write_refused(name, secure)
        if refused or not self.is_firewall(address):
            return refused
        lanes = lane_mask(strobe)
        ones = value & lanes
        if name == "FW_CTRL":
            if ones & 2:
                self.global_lock = True
            if ones & 1:
                self.commits.append(edge)
                self.history.append((edge, self.shadow.copy()))
        elif name == "FW_LOCK":
            self.window_locks |= ones
        elif name == "FW_INT_STATUS":
            if ones & 1:
                self.status_clears.append(edge)
        elif name == "FW_INT_ENABLE":
            if lanes & 1:
                self.int_enable = bool(value & 1)
                self.enable_changes.append((edge, self.int_enable))
        elif name == "FW_CLEAR":
            if ones & 1:
                self.record_clears.append(edge)
            if ones & 2:
                self.count_clears.append(edge)
        elif DEFAULT_NAME.match(name):
            port = int(DEFAULT_NAME.match(name).group(1))
            old = self.shadow.defaults[port]
            self.shadow.defaults[port] = ((old & ~lanes) | (value & lanes)) & ALL_ACCESS
        elif WINDOW_NAME.match(name):
            number, part = WINDOW_NAME.match(name).groups()
            window = self.shadow.windows[int(number) // NUM_WINDOWS][int(number) % NUM_WINDOWS]
            if part == "BASE":
                window.base = ((window.base & ~lanes) | (value & lanes)) & PAGE_MASK
            elif part == "LIMIT":
                window.limit = ((window.limit & ~lanes) | (value & lanes)) & PAGE_MASK
            else:
                old = window.access | (WINDOW_ENABLE if window.enable else 0)
                merged = (old & ~lanes) | (value & lanes)
                window.access = merged & ALL_ACCESS
                window.enable = bool(merged & WINDOW_ENABLE)
        return False

    def window_word(self, number, part):
        window = self.shadow.windows[number // NUM_WINDOWS][number % NUM_WINDOWS]
        if part == "BASE":
            return window.base
        if part == "LIMIT":
            return window.limit
        return window.access | (WINDOW_ENABLE if window.enable else 0)

    def read_check(self, address, sample):
        """Allowed values of a firewall register read sampled at edge sample, or None outside the firewall."""
        if not self.is_firewall(address):
            return None
        name = self.name_of(address)
        if name is None:
            return {0}
        if name == "FW_CTRL":
            return {int(self.global_lock) << 1}
        if name == "FW_LOCK":
            return {self.window_locks}
        if name == "FW_STATUS":
            return {self.settled(sample)}
        if name == "FW_INT_STATUS":
            low, high = self.status_range(sample)
            return set(range(low, high + 1))
        if name == "FW_INT_ENABLE":
            return {int(self.int_enable)}
        if name == "FW_CLEAR":
            return {0}
        if name.startswith("FW_RECORD"):
            index = {"FW_RECORD": 0, "FW_RECORD_ADDR_LO": 1, "FW_RECORD_ADDR_HI": 2}[name]
            return {words[index] for words in self.record_words(sample)}
        match = DEFAULT_NAME.match(name)
        if match:
            return {self.shadow.defaults[int(match.group(1))]}
        match = REFUSED_NAME.match(name)
        if match:
            low, high = self.count_range(int(match.group(1)), sample)
            return set(range(low, high + 1))
        match = WINDOW_NAME.match(name)
        if match:
            return {self.window_word(int(match.group(1)), match.group(2))}
        return None


# Register programming from the testbench
async def program_window(env, port, window, base, limit, access, enable=True):
    number = NUM_WINDOWS * port + window
    await env.write_reg(f"WINDOW{number}_BASE", base)
    await env.write_reg(f"WINDOW{number}_LIMIT", limit)
    await env.write_reg(f"WINDOW{number}_CFG", access | (WINDOW_ENABLE if enable else 0))


async def set_default(env, port, access):
    await env.write_reg(f"FWPORT{port}_DEFAULT", access)


async def commit(env):
    await env.write_reg("FW_CTRL", env.regmap.pack("FW_CTRL", COMMIT=1))


async def clear_record(env):
    await env.write_reg("FW_CLEAR", env.regmap.pack("FW_CLEAR", RECORD=1))


async def read_settled(env):
    return env.regmap.get_field("FW_STATUS", "SETTLED", await env.read_reg("FW_STATUS"))


async def check_state(env):
    """Read the status, record and counts, which the access check compares with the model, and check fw_irq."""
    firewall = env.model.firewall
    low, high = firewall.irq_range(env.now())
    seen = int(env.dut.fw_irq.value)
    if not low <= seen <= high:
        env.scoreboard.error(f"fw_irq is {seen}, expected {low if low == high else 'either'}")
    names = ["FW_STATUS", "FW_INT_STATUS", "FW_RECORD", "FW_RECORD_ADDR_LO", "FW_RECORD_ADDR_HI"]
    names += [f"FWPORT{port}_REFUSED" for port in range(NUM_PORTS)]
    values = {}
    for name in names:
        values[name] = await env.read_reg(name)
    counts = [values[f"FWPORT{port}_REFUSED"] for port in range(NUM_PORTS)]
    env.log.info("firewall: settled %#x, refusal counts %s, record %#x at %#x", values["FW_STATUS"], counts,
                 values["FW_RECORD"], values["FW_RECORD_ADDR_HI"] << 32 | values["FW_RECORD_ADDR_LO"])
    return values

"""Patrol scrub walk, its rate and the traffic beside it."""

from collections import Counter

from . import ecc
from .refmodel import SOURCE_SCRUB
from .regs import RegisterMap
from .traffic import Outstanding, random_burst, random_bytes

NUM_BG = 8
NUM_COL = 128
NUM_BANK = 4
TRAFFIC_BASE = 1 << 20
TRAFFIC_SPAN = 1 << 20
REGMAP = RegisterMap()


def small_geometry(folds=True):
    """One rank and 14 row bits; a fold moves AXI lines but not the walk."""
    registers = {"GEOMETRY": REGMAP.pack("GEOMETRY", TWO_RANKS=0, ROW_BITS=14)}
    if folds:
        registers["FOLD_SUBCH"] = 0b0010
        registers["FOLD_BG0"] = 0b0001
        registers["FOLD_BANK1"] = 0b0100
    return registers


def walk_keys(ranks=1, last_row=0):
    """DRAM locations of one walk in walk order: bank group, column, bank, rank, row."""
    keys = []
    for row in range(last_row + 1):
        for rank in range(ranks):
            for bank in range(NUM_BANK):
                for col in range(NUM_COL):
                    for bg in range(NUM_BG):
                        keys.append((rank, bg, bank, row, col))
    return keys


class Walk:
    """The walk of both sub-channels with its preloaded contents."""

    def __init__(self, bench, rng, last_row=0):
        self.bench = bench
        self.keys = walk_keys(1, last_row)
        self.order = {key: index for index, key in enumerate(self.keys)}
        self.contents = [{}, {}]
        for subch, sub in enumerate(bench.env.phy.dimm.subch):
            lines = [random_bytes(rng, 64) for _ in self.keys]
            for key, data, burst in zip(self.keys, lines, ecc.encode_lines(lines)):
                self.contents[subch][key] = data
                sub.memory[key] = burst
        bench.observer.default_source = SOURCE_SCRUB

    def reads(self, subch, after=0):
        """RD times in tCK of walk locations, and the locations in the order first read."""
        history = self.bench.observer.history
        events = sorted((t, key) for (s, key), items in history.items() if s == subch and key in self.order
                        for t, kind, _ in items if kind == "RD" and t > after)
        return events

    def check_prefix(self, subch):
        """Scrubbed lines form whole walks and then a prefix of the next, each line once per walk."""
        env = self.bench.env
        counts = Counter(key for _, s, key, _, _ in self.bench.observer.outcomes if s == subch and key in self.order)
        passes = max(counts.values(), default=0)
        for level in range(1, passes + 1):
            indices = sorted(self.order[key] for key, count in counts.items() if count >= level)
            if indices != list(range(len(indices))):
                missing = sorted(set(range(indices[-1] + 1)) - set(indices))[:4]
                env.scoreboard.error(f"subch {subch}: walk {level} skipped lines {missing} before line {indices[-1]}")
            if level < passes and len(indices) != len(self.keys):
                env.scoreboard.error(f"subch {subch}: walk {level + 1} started after {len(indices)} lines")
        return sum(counts.values())

    def check_rate(self, subch, start_cycle, interval, after=0):
        """The i-th scrub read issues no earlier than i credits allow."""
        env = self.bench.env
        for count, (t, key) in enumerate(self.reads(subch, after), start=1):
            allowed = (t // 4 - start_cycle) // interval + 1
            if count > allowed:
                env.scoreboard.error(f"subch {subch}: scrub read {count} at cycle {t // 4}, only {allowed} credits "
                                     f"{t // 4 - start_cycle} cycles after the rate was set")
                return

    def check_memory(self):
        """Every walk line decodes clean with its preloaded data."""
        env = self.bench.env
        bad = 0
        for subch, sub in enumerate(env.phy.dimm.subch):
            for key, data in self.contents[subch].items():
                decoded, status, _, _ = ecc.decode_burst(sub.memory.get(key, 0))
                if status != ecc.CLEAN or decoded != data:
                    bad += 1
                    if bad <= 4:
                        env.scoreboard.error(f"subch {subch} {key}: stored line decodes {status}, "
                                             f"data {'matches' if decoded == data else 'differs'}")
        env.log.info("walk contents checked, %d bad lines", bad)


async def traffic(env, port, rng, stop, outstanding=8, max_bytes=512):
    """Random reads and writes outside the walk's rows until stop is set."""
    master = env.masters[port]
    window = Outstanding(outstanding)
    while not stop:
        await window.admit()
        address, length, size = random_burst(rng, TRAFFIC_BASE, TRAFFIC_SPAN, max_bytes)
        if rng.random() < 0.6:
            window.add(master.init_read(address, length, arid=rng.randrange(4), size=size))
        else:
            window.add(master.init_write(address, random_bytes(rng, length), awid=rng.randrange(4), size=size))
    await window.finish()


async def set_rate(env, interval, promote=64, last_row=0):
    await env.write_reg("SCRUB_ROWS", env.regmap.pack("SCRUB_ROWS", LAST=last_row))
    await env.write_reg("SCRUB_CTRL", env.regmap.pack("SCRUB_CTRL", INTERVAL=interval, PROMOTE=promote))
    return env.now()


async def walks(env):
    value = await env.read_reg("SCRUB_WALKS")
    return env.regmap.get_field("SCRUB_WALKS", "A", value), env.regmap.get_field("SCRUB_WALKS", "B", value)

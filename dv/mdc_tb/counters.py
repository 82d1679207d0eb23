"""Performance counters read over APB and compared with the testbench's own monitors."""

from collections import defaultdict

from .ddr5 import PHASES

SUBCH_COUNTERS = ("RD", "WR", "ACT", "PRE", "ROW_HIT", "ROW_MISS", "TURN", "REFAB", "REFSB", "RFM", "LIMIT",
                  "REPLAY", "DATA_PHASES", "PD_CYCLES", "SR_CYCLES", "MRW")
PORT_COUNTERS = ("RD_LINES", "WR_LINES", "LAT_SUM")

# Device-model statistics behind each command counter
MODEL_KINDS = {
    "RD": ("RD",),
    "WR": ("WR",),
    "ACT": ("ACT",),
    "PRE": ("PRE", "PRESB", "PREAB"),
    "REFAB": ("REFAB",),
    "REFSB": ("REFSB",),
    "RFM": ("RFMAB", "RFMSB"),
    "MRW": ("MRW",),
    "TURN": ("turnarounds",),
}

# Cycles before a PERF_CTRL write's access phase whose events may fall on either side of it
COPY_SLACK = 8


async def read_wide(env, name):
    low = await env.read_reg(f"{name}_LO")
    high = await env.read_reg(f"{name}_HI")
    return (high << 32) | low


async def clear(env):
    """Set every counter to 0; returns the cycle of the write."""
    await env.write_reg("PERF_CTRL", env.regmap.pack("PERF_CTRL", CLEAR=1))
    return env.now()


async def take_snapshot(env):
    """Copy every counter into its snapshot."""
    await env.write_reg("PERF_CTRL", env.regmap.pack("PERF_CTRL", SNAPSHOT=1))
    return env.now()


async def read_snapshot(env):
    values = {"CYCLES": await read_wide(env, "CYCLES")}
    for subch in range(2):
        for name in SUBCH_COUNTERS:
            values[(subch, name)] = await read_wide(env, f"SUBCH{subch}_{name}")
    for port in range(4):
        for name in PORT_COUNTERS:
            values[(port, name)] = await read_wide(env, f"PORT{port}_{name}")
        values[(port, "LAT_MAX")] = await env.read_reg(f"PORT{port}_LAT_MAX")
    return values


def model_stats(env):
    """Copy of the device model's command statistics per sub-channel."""
    return [defaultdict(int, sub.stats) for sub in env.phy.dimm.subch]


class CommandTimes:
    """Cycle of every DFI command and turnaround, so that a count can be bounded per counter.

    Create it before the CLEAR, because a command up to 8 cycles before the CLEAR may still count.
    """

    def __init__(self, env):
        self.events = []
        self.last_column = [None, None]
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        kind = command.kind.name
        cycle = t // PHASES
        for name, kinds in MODEL_KINDS.items():
            if kind in kinds:
                self.events.append((cycle, subch, name))
        if kind in ("RD", "WR"):
            if self.last_column[subch] not in (None, kind):
                self.events.append((cycle, subch, "TURN"))
            self.last_column[subch] = kind

    def count(self, subch, name, first, last):
        return sum(1 for cycle, where, counted in self.events
                   if where == subch and counted == name and first <= cycle <= last)

    def bounds(self, subch, name, clear_mark, snapshot_mark):
        """Fewest and most events a snapshot may hold, from the cycles of the two writes' access phases.

        Events after the CLEAR and more than 8 cycles before the SNAPSHOT must count, events in the
        8 cycles before either write may count or not, and later ones must not.
        """
        certain = self.count(subch, name, clear_mark + 1, snapshot_mark - COPY_SLACK - 1)
        near = (self.count(subch, name, clear_mark - COPY_SLACK, clear_mark)
                + self.count(subch, name, max(clear_mark + 1, snapshot_mark - COPY_SLACK), snapshot_mark))
        return certain, certain + near


class CounterCheck:
    """Collects disagreements between the counters and the monitors; a check fails on any."""

    def __init__(self, env, label):
        self.env = env
        self.label = label
        self.lines = []

    def compare(self, what, counted, monitored, tolerance):
        ok = abs(counted - monitored) <= tolerance
        self.lines.append(f"{self.label}: {what}: counters {counted}, monitors {monitored}, "
                          f"tolerance {tolerance} ({'agree' if ok else 'DISAGREE'})")
        if not ok:
            self.env.scoreboard.error(self.lines[-1])
        return ok

    def commands(self, values, before, after, tolerance=0):
        """Command counts and turnarounds of each sub-channel against the device model.

        While traffic runs, commands of the last 8 cycles before a CLEAR or SNAPSHOT may fall on
        either side of it, so the caller passes a tolerance; with the block idle it is 0.
        """
        for subch in range(2):
            for name, kinds in MODEL_KINDS.items():
                seen = sum(after[subch][kind] - before[subch][kind] for kind in kinds)
                self.compare(f"sub-channel {subch} {name}", values[(subch, name)], seen, tolerance)
            hits = values[(subch, "ROW_HIT")] + values[(subch, "ROW_MISS")]
            self.compare(f"sub-channel {subch} ROW_HIT + ROW_MISS against RD + WR", hits,
                         values[(subch, "RD")] + values[(subch, "WR")], 0)

    def compare_range(self, what, counted, low, high):
        ok = low <= counted <= high
        self.lines.append(f"{self.label}: {what}: counters {counted}, monitors {low} to {high} "
                          f"({'agree' if ok else 'DISAGREE'})")
        if not ok:
            self.env.scoreboard.error(self.lines[-1])
        return ok

    def command_window(self, values, times, clear_mark, snapshot_mark):
        """Command counts and turnarounds of each sub-channel, each bounded by its own events near the writes."""
        for subch in range(2):
            for name in MODEL_KINDS:
                low, high = times.bounds(subch, name, clear_mark, snapshot_mark)
                self.compare_range(f"sub-channel {subch} {name}", values[(subch, name)], low, high)
            hits = values[(subch, "ROW_HIT")] + values[(subch, "ROW_MISS")]
            self.compare(f"sub-channel {subch} ROW_HIT + ROW_MISS against RD + WR", hits,
                         values[(subch, "RD")] + values[(subch, "WR")], 0)

    def utilization(self, values, phases, cycles):
        """DATA_PHASES over 4 CYCLES per sub-channel against the PHY model's phase count."""
        counted = values[(0, "DATA_PHASES")] + values[(1, "DATA_PHASES")]
        self.compare("window cycles", values["CYCLES"], cycles, 4)
        self.compare("data phases", counted, phases, 8 * (abs(values["CYCLES"] - cycles) + 12))
        return counted / (8 * values["CYCLES"]) if values["CYCLES"] else 0.0

"""Scrub reads against a port write batch"""

import random

import cocotb
from cocotbext.axi.axi_channels import AxiBBus, AxiBMonitor

from mdc_tb.commands import CommandLog
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.faults import LINE, line_at, start
from mdc_tb.scoreboard import Tap
from mdc_tb.scrub import REGMAP, Walk, set_rate, small_geometry
from mdc_tb.traffic import Outstanding, random_bytes

SUBCH = 0
WRITE_GROUPS = (6, 7)
OCC_CAP = 24
INTERVAL = 4
FILL_CYCLES = 150
WR_MAX = 255
CYCLES_MAX = 4095
OUTSTANDING = 16

# Queued writes below which the batch may legally turn. One more than WR_LOW (0) allows for a
# write whose data is still parked after its B.
QUEUED_FLOOR = 2

# The specification gives no latency from the SCRUB_CTRL write to the first credit's offer, so a
# promoted line is taken as admitted at most this many cycles after its credit.
OFFER_SLACK = 6


def cdiv(value):
    return max(0, -(-value // 4))


def issue_allowance(timing):
    """Cycles for one row opening, one turnaround and the command pipeline, as in the issue bound."""
    close = max(cdiv(timing["RAS"]), cdiv(timing["RTP"] - 2), cdiv(timing["CWL"] + 8 + timing["WR"] - 2))
    opening = max(close + cdiv(timing["RP"]), cdiv(timing["RC"]), cdiv(timing["RTP"] + timing["RP"] - 2),
                  cdiv(timing["CWL"] + 8 + timing["WR"] + timing["RP"] - 2))
    turn = max(max(2, cdiv(timing["RDWR"])), cdiv(timing["CWL"] + 8 + timing["WTR_S"]),
               cdiv(timing["CWL"] + 8 + timing["WTR_L"]), max(2, cdiv(timing["CWL"] + 8 + timing["RTRS"] - timing["CL"])),
               max(2, cdiv(8 + timing["RTRS"])))
    return opening + cdiv(timing["FAW"]) + cdiv(timing["RCD"] + 2) + turn + 10


def registers(age_cap):
    values = small_geometry(folds=False)
    values["REFRESH"] = REGMAP.pack("REFRESH", ENABLE=0)
    values["SCHED"] = REGMAP.pack("SCHED", AUTO_PRECHARGE=1, AGE_CAP=age_cap)
    values["BATCH"] = REGMAP.pack("BATCH", WR_HIGH=24, WR_LOW=0, BATCH_MIN=8)
    values["BATCH_LIMIT"] = REGMAP.pack("BATCH_LIMIT", RD_MAX=64, WR_MAX=WR_MAX, CYCLES_MAX=CYCLES_MAX)
    values["ADMIT"] = REGMAP.pack("ADMIT", OCC_CAP=OCC_CAP)
    return values


class WriteLoad:
    """Full-line writes from every port to two bank groups of sub-channel A, counted at B."""

    def __init__(self, env, seed):
        self.env = env
        self.seed = seed
        self.answered = []
        self.stop = []
        self.monitors = []
        for port in range(4):
            bus = AxiBBus.from_prefix(env.dut, f"s{port}_axi")
            monitor = AxiBMonitor(bus, env.dut.clk, env.dut.rst_n, reset_active_level=False)
            monitor.queue = Tap(self.on_b)
            self.monitors.append(monitor)

    def on_b(self, transfer):
        self.answered.append(self.env.now())

    async def port(self, port):
        env = self.env
        rng = random.Random(self.seed + port)
        window = Outstanding(OUTSTANDING)
        count = 0
        while not self.stop:
            await window.admit()
            line = line_at(env, subch=SUBCH, rank=0, bg=WRITE_GROUPS[count % 2], bank=port, row=64 + port,
                           col=(count // 2) % 128)
            window.add(env.masters[port].init_write(line * LINE, random_bytes(rng, LINE), awid=port))
            count += 1
        await window.finish()

    def start(self):
        return [cocotb.start_soon(self.port(port)) for port in range(4)]

    def queued_floor(self, cycle, writes):
        """Writes surely in the queue at a cycle: lines answered with B less WRs issued."""
        answered = sum(1 for when in self.answered if when <= cycle)
        issued = sum(1 for t in writes if t // PHASES <= cycle)
        return answered - issued


async def load_then_scrub(dut, name, seed, age_cap, promote, hold_cycles):
    """Fill sub-channel A with a write batch, start the scrubber, and return what the DFI showed."""
    bench = await start(dut, name, mark_count=0, registers=registers(age_cap))
    env = bench.env
    Walk(bench, random.Random(seed))
    log = CommandLog(env)
    load = WriteLoad(env, seed + 10)

    # Load the queue with writes
    begin = env.now()
    writers = load.start()
    await env.cycles(FILL_CYCLES)
    writes = [t for _, t, _ in log.select((Cmd.WR,), subch=SUBCH)]
    env.log.info("%d WRs on sub-channel A and %d writes queued %d cycles after the load began", len(writes),
                 load.queued_floor(env.now(), writes), FILL_CYCLES)

    # Start the scrubber beside the batch
    scrub_start = await set_rate(env, INTERVAL, promote=promote)
    env.log.info("scrubber started at cycle %d, interval %d, promote %d", scrub_start, INTERVAL, promote)
    await env.cycles(hold_cycles)

    # Stop the scrubber and the load, then check everything that completed
    await set_rate(env, 0)
    load.stop.append(True)
    for writer in writers:
        await writer
    await bench.check_all(expect_overflow=None)
    return bench, log, load, begin, scrub_start


@cocotb.test()
async def ordinary_scrub_read_waits_out_the_write_batch(dut):
    """A scrub line that is not promoted presses only by its age, so it cannot end a write batch early."""
    age_cap = 400
    bench, log, load, begin, scrub_start = await load_then_scrub(dut, "scrub_yield", 5201, age_cap, promote=0,
                                                                 hold_cycles=age_cap + 600)
    env = bench.env

    # Find when the batch could first turn for a reason other than a read's age
    writes = [t for _, t, _ in log.select((Cmd.WR,), subch=SUBCH, since=PHASES * begin)]
    reads = [t for _, t, _ in log.select((Cmd.RD,), subch=SUBCH, since=PHASES * begin)]
    first_read = reads[0] // PHASES if reads else None
    pressing = scrub_start + age_cap
    allowed = min(pressing, begin + CYCLES_MAX)
    if len(writes) >= WR_MAX:
        allowed = min(allowed, writes[WR_MAX - 1] // PHASES + 1)
    last = first_read if first_read is not None else pressing
    for cycle in range(scrub_start, last):
        if load.queued_floor(cycle, writes) < QUEUED_FLOOR:
            allowed = min(allowed, cycle)
            break
    env.log.info("first RD on sub-channel A at cycle %s, %s cycles after the scrubber started; the batch may "
                 "turn from cycle %d (age cap passed from cycle %d)", first_read,
                 None if first_read is None else first_read - scrub_start, allowed, pressing)

    # The stimulus must hold the batch open until the scrub line presses
    if allowed < pressing:
        env.scoreboard.error(f"the write batch could turn at cycle {allowed}, before the scrub line's age "
                             f"passed the cap at cycle {pressing}, so the check cannot run")

    # No scrub read before its age presses, and one soon after
    if first_read is None:
        env.scoreboard.error(f"no RD on sub-channel A within {age_cap + 600} cycles of starting the scrubber")
    elif first_read < allowed:
        env.scoreboard.error(f"scrub RD at cycle {first_read} ended the write batch {allowed - first_read} cycles "
                             f"before a scrub line admitted after cycle {scrub_start} could pass the age cap "
                             f"of {age_cap}, while {load.queued_floor(first_read, writes)} writes were queued")
    env.finish()


@cocotb.test()
async def promoted_scrub_read_ends_the_write_batch(dut):
    """A promoted scrub line is starved from its admission, so the write batch turns for it at once."""
    age_cap = 4000
    bench, log, load, begin, scrub_start = await load_then_scrub(dut, "scrub_promoted", 5301, age_cap,
                                                                 promote=1,
                                                                 hold_cycles=300)
    env = bench.env

    # The first credit reaches PROMOTE, and its line is admitted in the first class
    timing = env.regmap.timing_tck()
    latest_admission = scrub_start + INTERVAL + OFFER_SLACK
    deadline = latest_admission + 4 + issue_allowance(timing)
    writes = [t for _, t, _ in log.select((Cmd.WR,), subch=SUBCH, since=PHASES * begin)]
    reads = [t for _, t, _ in log.select((Cmd.RD,), subch=SUBCH, since=PHASES * begin)]
    first_read = reads[0] // PHASES if reads else None
    env.log.info("first RD on sub-channel A at cycle %s, %s cycles after the scrubber started, deadline %d",
                 first_read, None if first_read is None else first_read - scrub_start, deadline)

    # The batch must still hold writes when the promoted line arrives
    floor = load.queued_floor(latest_admission, writes)
    if floor < QUEUED_FLOOR:
        env.scoreboard.error(f"only {floor} writes queued at cycle {latest_admission}, so the check cannot run")

    # The read issues within one turn and row opening of its admission
    if first_read is None or first_read > deadline:
        env.scoreboard.error(f"the promoted scrub RD came at cycle {first_read}, after cycle {deadline}, with "
                             f"writes still queued and the age cap at {age_cap}")
    elif first_read <= scrub_start:
        env.scoreboard.error(f"RD on sub-channel A at cycle {first_read}, before the scrubber started")
    env.finish()

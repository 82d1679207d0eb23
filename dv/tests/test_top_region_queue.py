"""Queued region checks and rewrites."""

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from mdc_tb.env import Env
from mdc_tb.phy import resolve

SEEDS = tuple(int(text) for text in os.environ.get("MDC_SEEDS", "4,33,34,35,48,52").split(","))
NUM_REGIONS = 8
REGION_LINES = 4096
ROUNDS = 4
DRAIN_MARGIN = 400

# Tiles of 4 by 4 lines at a pitch of 32 lines, legal with a size of 4,096 lines and refused with a size of 0
TILED = {"ENABLE": 1, "TILED": 1, "TILE_W_LOG2": 2, "TILE_H_LOG2": 2, "PITCH": 32}
NO_PITCH = {**TILED, "PITCH": 0}
DIVIDED_CYCLES = 41
PLAIN_CYCLES = 3


def check_cycles(fields, size):
    """Cycles of the check that a setting starts, and whether the setting is refused."""
    refused = size == 0 or fields["PITCH"] == 0
    return (PLAIN_CYCLES if refused else DIVIDED_CYCLES), refused


class CfgWrite:
    def __init__(self, region, edge, cycles, refused):
        self.region = region
        self.edge = edge
        self.cycles = cycles
        self.refused = refused
        self.next_edge = None
        self.verdict = None


class RegionChecks:
    """Drives the APB bus alone and records what it reads, with irq sampled at every edge.

    A read that completes at edge C shows the state sampled at edge C - 1, which is the sample
    number used for every read here. irq sampled at edge s is compared with a read of sample s.
    A write that completes at edge w has its access phase in sample w, and the check that it
    starts runs from sample w + 1.
    """

    def __init__(self, env):
        self.env = env
        self.regmap = env.regmap
        self.log = env.log
        self.sizes = [REGION_LINES] * NUM_REGIONS
        self.writes = [[] for _ in range(NUM_REGIONS)]
        self.size_writes = [[] for _ in range(NUM_REGIONS)]
        self.status = [[] for _ in range(NUM_REGIONS)]
        self.busy_reads = []
        self.int_reads = []
        self.irq = {}
        self.clears = []
        self.enable_writes = []
        self.slot = 0
        self.region_reads = 0
        self.rotation = 0
        self.verdicts = []
        self.watcher = cocotb.start_soon(self.watch_irq())

    async def watch_irq(self):
        clk = self.env.dut.clk
        while True:
            await RisingEdge(clk)
            self.irq[self.env.now()] = resolve(self.env.dut.irq)

    # Bus accesses
    async def read(self, name):
        data, error = await self.env.apb_access(self.regmap.offset(name), False)
        if error:
            self.env.scoreboard.error(f"read of {name} refused with PSLVERR")
        return self.env.now() - 1, data

    async def write(self, name, value):
        _, error = await self.env.apb_access(self.regmap.offset(name), True, value)
        return self.env.now(), error

    async def read_region(self, region):
        name = f"REGION{region}_STATUS"
        sample, data = await self.read(name)
        fields = self.regmap.unpack(name, data)
        self.status[region].append((sample, fields["READY"], fields["CFG_ERR"]))
        return fields

    async def read_busy(self):
        sample, data = await self.read("STATUS")
        busy = self.regmap.get_field("STATUS", "DIV_BUSY", data)
        self.busy_reads.append((sample, busy))
        return busy

    async def read_interrupts(self):
        sample, data = await self.read("INT_STATUS")
        self.int_reads.append((sample, self.regmap.get_field("INT_STATUS", "CFG_ERR", data)))

    async def write_size(self, region, size):
        edge, error = await self.write(f"REGION{region}_SIZE", size)
        if error:
            self.env.scoreboard.error(f"REGION{region}_SIZE = {size} refused with PSLVERR")
        self.size_writes[region].append((edge, size))
        self.sizes[region] = size

    async def write_cfg(self, region, fields):
        name = f"REGION{region}_CFG"
        edge, error = await self.write(name, self.regmap.pack(name, **fields))
        if error:
            self.env.scoreboard.error(f"{name} write refused with PSLVERR")
        cycles, refused = check_cycles(fields, self.sizes[region])
        if self.writes[region]:
            self.writes[region][-1].next_edge = edge
        self.writes[region].append(CfgWrite(region, edge, cycles, refused))
        return edge

    async def prepare(self):
        regmap = self.regmap
        await self.write("INT_ENABLE", regmap.pack("INT_ENABLE", CFG_ERR=1))
        for region in range(NUM_REGIONS):
            base = regmap.pack(f"REGION{region}_BASE_LO", ADDR=region * REGION_LINES)
            await self.write(f"REGION{region}_BASE_LO", base)
            await self.write_size(region, REGION_LINES)

    async def rewrite(self, region, size):
        """Read the region's status, then write its size and its tiled setting."""
        before = await self.read_region(region)
        await self.write_size(region, size)
        edge = await self.write_cfg(region, TILED)
        self.log.info("rewrite region %d with size %d at edge %d, READY %d before", region, size, edge,
                      before["READY"])

    async def try_enable(self):
        """Write CTRL.ENABLE while checks are queued and expect the write refused."""
        regmap = self.regmap
        edge, error = await self.write("CTRL", regmap.pack("CTRL", ENABLE=1))
        self.enable_writes.append((edge, error))
        _, ctrl = await self.read("CTRL")
        self.log.info("CTRL.ENABLE written at edge %d: PSLVERR %d, CTRL reads %#x", edge, error, ctrl)
        if regmap.get_field("CTRL", "ENABLE", ctrl):
            self.env.scoreboard.error(f"CTRL.ENABLE set by the write at edge {edge} while checks are queued")
            await self.write("CTRL", 0)

    # Polling
    def pending(self, region):
        writes = self.writes[region]
        if not writes:
            return False
        last = writes[-1].edge
        return not any(sample > last and ready for sample, ready, _ in self.status[region])

    def pending_regions(self):
        return [region for region in range(NUM_REGIONS) if self.pending(region)]

    def last_ready(self, region):
        """READY of the latest read of the region after its last write, or None without one."""
        writes = self.writes[region]
        reads = self.status[region]
        if not writes or not reads or reads[-1][0] <= writes[-1].edge:
            return None
        return reads[-1][1]

    def next_region(self):
        """Read refused settings in every other region read, to place their verdicts closely."""
        self.region_reads += 1
        pending = self.pending_regions()
        refused = [region for region in pending if self.writes[region][-1].refused]
        if refused and self.region_reads % 2:
            self.rotation += 1
            return refused[self.rotation % len(refused)]
        if pending and self.region_reads % 8:
            self.rotation += 1
            return pending[self.rotation % len(pending)]
        region = self.region_reads // 8 % NUM_REGIONS
        return region

    async def clear_raised(self):
        """Clear INT_STATUS.CFG_ERR when irq shows it, so that every later verdict raises irq again."""
        latest = max(self.irq) if self.irq else None
        if latest is None or not self.irq[latest]:
            return False
        if self.clears and self.clears[-1] >= latest - 1:
            return False
        edge, error = await self.write("INT_STATUS", self.regmap.pack("INT_STATUS", CFG_ERR=1))
        if error:
            self.env.scoreboard.error("INT_STATUS clear refused with PSLVERR")
        self.clears.append(edge)
        self.log.info("irq high at edge %d, INT_STATUS.CFG_ERR cleared at edge %d", latest, edge)
        return True

    async def poll_once(self):
        if await self.clear_raised():
            return
        self.slot += 1
        if self.slot % 12 == 0:
            await self.read_interrupts()
        elif self.slot % 3 == 0:
            await self.read_busy()
        else:
            await self.read_region(self.next_region())

    async def poll_until(self, edge):
        while self.env.now() < edge - 1:
            await self.poll_once()
        while self.env.now() < edge:
            await RisingEdge(self.env.dut.clk)

    def busy_limit(self):
        first = min(write.edge for writes in self.writes for write in writes)
        return first + sum(write.cycles for writes in self.writes for write in writes) + DRAIN_MARGIN

    async def drain(self):
        """Poll until every region shows READY after its last write and STATUS.DIV_BUSY reads 0."""
        limit = self.busy_limit()
        while self.env.now() < limit:
            if await self.clear_raised():
                continue
            if not self.pending_regions():
                busy = await self.read_busy()
                if not busy:
                    break
                continue
            await self.poll_once()
        else:
            self.env.scoreboard.error(f"checks still pending or DIV_BUSY still 1 at edge {limit}: regions "
                                      f"{self.pending_regions()}")

        # Read every region and the interrupt state once more, and clear a late verdict
        for region in range(NUM_REGIONS):
            await self.read_region(region)
        await self.env.cycles(4)
        while await self.clear_raised():
            await self.env.cycles(4)
        await self.read_interrupts()
        await self.read_busy()
        await self.env.cycles(4)

    # Checks after the run
    def collect_verdicts(self):
        """Place each CFG write's verdict between reads, and return the samples proven busy."""
        error = self.env.scoreboard.error
        proven = set()
        self.verdicts = []
        for region in range(NUM_REGIONS):
            for write in self.writes[region]:
                end = write.next_edge if write.next_edge is not None else float("inf")
                seen = [read for read in self.status[region] if write.edge < read[0] < end]
                ready_at = next((index for index, read in enumerate(seen) if read[1]), None)
                waiting = seen if ready_at is None else seen[:ready_at]
                last_waiting = waiting[-1][0] if waiting else write.edge
                if waiting:
                    proven.update(range(write.edge + 1, last_waiting + 1))
                earliest = write.edge + write.cycles
                what = f"region {region} setting written at edge {write.edge}"

                # Take the verdict from the first read that shows READY
                if ready_at is not None:
                    sample, _, cfg_err = seen[ready_at]
                    for later, ready, later_err in seen[ready_at:]:
                        if not ready or later_err != cfg_err:
                            error(f"{what}: READY {ready} and CFG_ERR {later_err} at sample {later} after READY "
                                  f"and CFG_ERR {cfg_err} at sample {sample}")
                            break
                    if sample <= earliest:
                        error(f"{what}: READY at sample {sample}, before its {write.cycles} cycles had run")
                    if cfg_err != write.refused:
                        error(f"{what}: CFG_ERR {cfg_err}, expected {int(write.refused)}")
                    write.verdict = {"region": region, "low": max(last_waiting, min(earliest, sample - 1)),
                                     "high": sample, "definite": True, "refused": bool(cfg_err),
                                     "cycles": write.cycles, "edge": write.edge}
                    self.verdicts.append(write.verdict)
                    continue
                if write.next_edge is None:
                    error(f"{what}: READY never read 1 after its last setting")
                    continue

                # Keep a verdict that could have held between the last read and the next write
                low = max(last_waiting, earliest)
                if write.next_edge > low:
                    sizes = [size for edge, size in self.size_writes[region] if write.edge < edge < write.next_edge]
                    write.verdict = {"region": region, "low": low, "high": write.next_edge, "definite": False,
                                     "refused": write.refused or 0 in sizes, "cycles": write.cycles,
                                     "edge": write.edge}
                    self.verdicts.append(write.verdict)
        return proven

    def check_serial(self):
        """Two verdicts that held one after the other are at least the later check's cycles apart."""
        definite = [verdict for verdict in self.verdicts if verdict["definite"]]
        for first in definite:
            for second in definite:
                if first is second or first["high"] > second["low"]:
                    continue
                if second["high"] - first["low"] - 1 < second["cycles"]:
                    self.env.scoreboard.error(
                        f"checks of region {first['region']} (verdict in samples {first['low'] + 1} to "
                        f"{first['high']}) and region {second['region']} (samples {second['low'] + 1} to "
                        f"{second['high']}) overlap, the second needs {second['cycles']} cycles")
                    return

    def check_busy(self, proven):
        error = self.env.scoreboard.error
        writes = sorted((write for writes in self.writes for write in writes), key=lambda write: write.edge)

        # Compare DIV_BUSY with the checks proven pending and with the checks that have ended
        for sample, busy in self.busy_reads:
            if not busy and sample in proven:
                error(f"DIV_BUSY 0 at sample {sample} while a region check is queued or running")
            settled = True
            for region in range(NUM_REGIONS):
                before = [write for write in self.writes[region] if write.edge < sample]
                if before and not (before[-1].verdict and before[-1].verdict["definite"]
                                   and before[-1].verdict["high"] <= sample):
                    settled = False
            if busy and settled:
                error(f"DIV_BUSY 1 at sample {sample} after every region check had ended")
            if busy:
                proven.add(sample)

        # Bound the busy samples by the cycles of the checks started before them. Every CFG write starts one
        # check and the checks run one after another, so no fixed bound holds while writes keep coming.
        first = writes[0].edge
        counted = 0
        allowed = 0
        index = 0
        for sample in sorted(proven):
            while index < len(writes) and writes[index].edge < sample:
                allowed += writes[index].cycles
                index += 1
            counted += sample > first
            if counted > allowed:
                error(f"{counted} busy cycles proven by sample {sample}, more than the {allowed} cycles of the "
                      f"{index} checks started before it")
                break
        return first, sum(write.cycles for write in writes), len(writes)

    def check_interrupts(self):
        error = self.env.scoreboard.error
        refusals = [verdict for verdict in self.verdicts if verdict["refused"]]

        def could_hold(cycle):
            return any(verdict["low"] < cycle <= verdict["high"] for verdict in refusals)

        # Explain every rise of irq by a refused verdict in the cycle before it
        edges = sorted(self.irq)
        unknown = [edge for edge in edges if self.irq[edge] is None]
        if unknown:
            error(f"irq unknown at {len(unknown)} edges, first {unknown[0]}")
        rises = [edge for edge in edges if self.irq[edge] == 1 and self.irq.get(edge - 1) == 0]
        for rise in rises:
            if not could_hold(rise - 1):
                error(f"irq rose at edge {rise} with no refused verdict that could first hold at {rise - 1}")

        # Raise irq for every refused verdict that held
        for verdict in refusals:
            if verdict["definite"] and not any(self.irq.get(edge) == 1
                                               for edge in range(verdict["low"] + 2, verdict["high"] + 2)):
                error(f"region {verdict['region']} refused in samples {verdict['low'] + 1} to {verdict['high']} "
                      f"but irq stayed low up to edge {verdict['high'] + 1}")

        # Drop irq after each clear and agree with every read of INT_STATUS
        for clear in self.clears:
            if self.irq.get(clear + 1) == 1 and not any(could_hold(cycle) for cycle in range(clear - 2, clear + 2)):
                error(f"irq still high at edge {clear + 1} after INT_STATUS.CFG_ERR was cleared at edge {clear}")
        for sample, cfg_err in self.int_reads:
            if sample in self.irq and self.irq[sample] != cfg_err:
                error(f"INT_STATUS.CFG_ERR reads {cfg_err} at sample {sample} while irq was {self.irq[sample]}")
        return rises

    def check(self):
        proven = self.collect_verdicts()
        self.check_serial()
        for edge, error in self.enable_writes:
            if edge not in proven:
                self.env.scoreboard.error(f"CTRL.ENABLE write at edge {edge} not placed while a check was pending")
            if not error:
                self.env.scoreboard.error(f"CTRL.ENABLE write at edge {edge} accepted while DIV_BUSY is 1")
        first, cycles, count = self.check_busy(proven)
        rises = self.check_interrupts()

        # Report the busy stretch from the first write
        high = [sample for sample, busy in self.busy_reads if busy]
        last_high = max(high) if high else first
        low = [sample for sample, busy in self.busy_reads if not busy and sample > last_high]
        fall = min(low) if low else None
        self.log.info("%d CFG writes from edge %d allow %d busy cycles; %d proven busy, DIV_BUSY last read 1 at %d "
                      "and 0 at %s, so busy for %d to %s cycles", count, first, cycles, len(proven), last_high,
                      fall, last_high - first, None if fall is None else fall - 1 - first)
        for verdict in sorted(self.verdicts, key=lambda verdict: verdict["high"]):
            if verdict["refused"]:
                self.log.info("region %d written at edge %d: refused verdict %s in samples %d to %d",
                              verdict["region"], verdict["edge"], "held" if verdict["definite"] else "could hold",
                              verdict["low"] + 1, verdict["high"])
        self.log.info("irq rose at edges %s, %d clears", rises, len(self.clears))


async def start(dut, name):
    env = Env(dut, name)
    await env.apply_reset()
    bench = RegionChecks(env)
    await bench.prepare()

    # Write the eight legal settings back to back, then try to enable behind them
    for region in range(NUM_REGIONS):
        await bench.write_cfg(region, TILED)
    env.log.info("eight tiled settings written by edge %d", env.now())
    await bench.try_enable()
    return env, bench


@cocotb.test()
@cocotb.parametrize(seed=list(SEEDS))
async def random_rewrites_behind_queued_checks(dut, seed):
    """One to four rewrites of random regions, size 0 or 4,096, while the eight checks are queued or running."""
    env, bench = await start(dut, f"region_rewrites_{seed}")
    rng = random.Random(seed)

    # Rewrite random regions 0 to 60 cycles apart
    await bench.poll_until(env.now() + rng.randint(0, 250))
    count = rng.randint(1, 4)
    env.log.info("seed %d: %d rewrites", seed, count)
    for index in range(count):
        await bench.rewrite(rng.randrange(NUM_REGIONS), rng.choice((0, REGION_LINES)))
        if index + 1 < count:
            await bench.poll_until(env.now() + rng.randint(0, 60))

    # Wait for every check to end, then check the run
    await bench.drain()
    bench.check()
    env.finish()


@cocotb.test()
async def every_region_rewritten_behind_the_others(dut):
    """Each region rewritten as soon as its check ends, four times, while the checks of the others are queued."""
    env, bench = await start(dut, "region_rewrites_directed")
    rewrites = [0] * NUM_REGIONS
    done_round = 0

    while min(rewrites) < ROUNDS:
        await bench.poll_once()

        # Discard a queued verdict and try to enable once in every round
        if min(rewrites) == done_round:
            pending = [region for region in bench.pending_regions() if bench.last_ready(region) == 0
                       and rewrites[region] < ROUNDS - 1]
            if len(pending) >= 2:
                region = pending[-1]
                env.log.info("round %d: region %d refused and rewritten at once", done_round, region)
                await bench.write_cfg(region, NO_PITCH)
                await bench.write_cfg(region, TILED)
                await bench.try_enable()
                done_round += 1

        # Rewrite a region whose check has ended while others are still queued
        for region in range(NUM_REGIONS):
            if rewrites[region] >= ROUNDS or bench.last_ready(region) != 1:
                continue
            others = [other for other in bench.pending_regions() if other != region]
            if rewrites[region] == ROUNDS - 1 and region % 2:
                await bench.write_size(region, 0)
            await bench.write_cfg(region, TILED)
            rewrites[region] += 1
            env.log.info("region %d rewritten (%d of %d) at edge %d with %d others pending", region,
                         rewrites[region], ROUNDS, env.now(), len(others))
            break

    # Wait for every check to end, then check the run
    await bench.drain()
    bench.check()
    env.finish()

"""Address mapper unit tests."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from mdc_tb import mapping
from mdc_tb.mapping import MapConfig, Region

CLOCK_PS = 1666
STAGES = 7
SEED = 20261220
WATCHDOG_NS = 2_000_000
LINE_ADDR_BITS = 34
TAG_BITS = 8

# Widths of the flat configuration ports
BASE_BITS = 34
SIZE_BITS = 26
TILE_LOG_BITS = 3
PITCH_BITS = 11
RECIP_BITS = 38
FOLD_SOURCE_BITS = 19


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        assert 0 <= value < 1 << width
        word |= value << (index * width)
    return word


def drive_config(dut, cfg):
    regions = cfg.regions
    dut.region_enable.value = pack([int(r.enable) for r in regions], 1)
    dut.region_tiled.value = pack([int(r.tiled) for r in regions], 1)
    dut.region_base.value = pack([r.base_line for r in regions], BASE_BITS)
    dut.region_size.value = pack([r.size_lines for r in regions], SIZE_BITS)
    dut.region_tile_w_log2.value = pack([r.tile_w_log2 for r in regions], TILE_LOG_BITS)
    dut.region_tile_h_log2.value = pack([r.tile_h_log2 for r in regions], TILE_LOG_BITS)
    dut.region_pitch.value = pack([r.pitch_lines for r in regions], PITCH_BITS)
    recips = [mapping.recip(r.pitch_lines) if r.pitch_lines else 0 for r in regions]
    dut.region_recip.value = pack(recips, RECIP_BITS)
    dut.fold_mask.value = pack(cfg.fold_masks, FOLD_SOURCE_BITS)
    dut.two_ranks.value = int(cfg.two_ranks)
    dut.row_bits.value = cfg.row_bits


async def start(dut, cfg):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    dut.rst_n.value = 0
    dut.req_valid.value = 0
    dut.req_addr.value = 0
    dut.req_tag.value = 0
    dut.rsp_ready.value = 0
    drive_config(dut, cfg)
    await RisingEdge(dut.clk)
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert not int(dut.rsp_valid.value), "rsp_valid high during reset"
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


class Pipeline:
    """Cycle-exact model of the mapper's seven stages and its stall."""

    def __init__(self, dut, cfg):
        self.dut = dut
        self.cfg = cfg
        self.slots = [None] * STAGES
        self.sent = 0
        self.received = 0
        self.stall_cycles = 0
        self.errors = []

    def expected(self, addr, tag):
        location = mapping.map_line(self.cfg, addr)
        region = mapping.match_region(self.cfg, addr)
        tiled = region is not None and self.cfg.regions[region].tiled
        return {"addr": addr, "tag": tag, "location": location, "region": region, "tiled": tiled}

    def check_output(self, cycle):
        dut = self.dut
        valid = int(dut.rsp_valid.value)
        head = self.slots[-1]
        if valid != (head is not None):
            self.errors.append(f"cycle {cycle}: rsp_valid {valid}, expected {int(head is not None)}")
            return
        if head is None:
            return
        seen = mapping.Location(
            int(dut.rsp_subch.value),
            int(dut.rsp_rank.value),
            int(dut.rsp_bg.value),
            int(dut.rsp_bank.value),
            int(dut.rsp_row.value),
            int(dut.rsp_col.value),
        )
        problems = []
        if int(dut.rsp_tag.value) != head["tag"]:
            problems.append(f"tag {int(dut.rsp_tag.value)}, expected {head['tag']}")
        if seen != head["location"]:
            problems.append(f"location {seen}, expected {head['location']}")
        if int(dut.rsp_tiled.value) != int(head["tiled"]):
            problems.append(f"rsp_tiled {int(dut.rsp_tiled.value)}, expected {int(head['tiled'])}")
        if head["region"] is not None and int(dut.rsp_region.value) != head["region"]:
            problems.append(f"rsp_region {int(dut.rsp_region.value)}, expected {head['region']}")
        if problems:
            self.errors.append(f"cycle {cycle}: line {head['addr']:#x}: " + "; ".join(problems))

    def clock(self, cycle, req_valid, addr, tag, rsp_ready):
        """Check the values sampled at a rising edge, then advance the model."""
        dut = self.dut
        self.check_output(cycle)
        stall = self.slots[-1] is not None and not rsp_ready
        ready = int(dut.req_ready.value)
        if ready != int(not stall):
            self.errors.append(f"cycle {cycle}: req_ready {ready}, expected {int(not stall)}")
        if stall:
            self.stall_cycles += 1
            return False
        if self.slots[-1] is not None:
            self.received += 1
        accepted = req_valid and ready
        self.slots = [self.expected(addr, tag) if accepted else None] + self.slots[:-1]
        self.sent += int(accepted)
        return accepted


async def run_traffic(dut, cfg, addresses, rng, ready_rate=1.0, valid_rate=1.0, label="", release_reset=False):
    """Send the addresses through the mapper and check every response in order."""
    model = Pipeline(dut, cfg)
    pending = list(addresses)
    tag = 0
    cycle = 0
    limit = 20 * len(addresses) + 100
    while (pending or any(model.slots)) and cycle < limit:
        await FallingEdge(dut.clk)
        if release_reset and cycle == 0:
            dut.rst_n.value = 1
            req_valid = True
        else:
            req_valid = bool(pending) and rng.random() < valid_rate
        rsp_ready = rng.random() < ready_rate
        addr = pending[0] if pending else 0
        dut.req_valid.value = int(req_valid)
        dut.req_addr.value = addr
        dut.req_tag.value = tag
        dut.rsp_ready.value = int(rsp_ready)
        await RisingEdge(dut.clk)
        if model.clock(cycle, req_valid, addr, tag, rsp_ready):
            pending.pop(0)
            tag = (tag + 1) % (1 << TAG_BITS)
        cycle += 1
        if len(model.errors) > 20:
            break

    await FallingEdge(dut.clk)
    dut.req_valid.value = 0
    dut.rsp_ready.value = 0
    for error in model.errors[:20]:
        dut._log.error("%s", error)
    assert not model.errors, f"{label}: {len(model.errors)} mismatches"
    assert not pending and not any(model.slots), f"{label}: traffic did not drain in {limit} cycles"
    dut._log.info(
        "%s: %d lines mapped in %d cycles, %d stall cycles", label, model.received, cycle, model.stall_cycles
    )
    return cycle


def capacity_lines(cfg):
    return mapping.capacity_bytes(cfg) >> 6


def tiled_region(rng, tile_w_log2, tile_h_log2, limit, max_lines=1 << 22):
    """A random legal tiled region of the given tile shape below line limit."""
    top = mapping.placement_top(tile_w_log2, tile_h_log2)
    while True:
        tiles_across = rng.choice([1, 2, 3, 5, 7, rng.randrange(1, 64)])
        pitch = tiles_across << tile_w_log2
        if pitch >= 1 << PITCH_BITS:
            continue
        step = 1 << tile_h_log2
        rows = step
        while (pitch * rows) % (1 << top):
            rows += step
        rows *= rng.randrange(1, 4)
        if pitch * rows >= max_lines:
            continue
        base = rng.randrange(0, (limit - pitch * rows) >> top) << top
        region = Region(True, True, base, pitch * rows, tile_w_log2, tile_h_log2, pitch)
        assert mapping.region_legal(region)
        return region


def linear_region(rng, limit):
    size = rng.randrange(1, 1 << 20)
    return Region(True, False, rng.randrange(0, limit - size), size)


def random_config(rng, shapes=None):
    cfg = MapConfig(
        two_ranks=rng.random() < 0.7,
        row_bits=rng.randrange(14, 19),
        fold_masks=[rng.getrandbits(FOLD_SOURCE_BITS) if rng.random() < 0.7 else 0 for _ in range(6)],
    )
    limit = capacity_lines(cfg)
    shapes = list(shapes or [])
    for r in range(8):
        choice = rng.random()
        if shapes:
            cfg.regions[r] = tiled_region(rng, *shapes.pop(), limit)
        elif choice < 0.45:
            tw = rng.randrange(0, 8)
            th = rng.randrange(0, min(7, 11 - tw) + 1)
            cfg.regions[r] = tiled_region(rng, tw, th, limit)
        elif choice < 0.7:
            cfg.regions[r] = linear_region(rng, limit)
        else:
            region = tiled_region(rng, rng.randrange(0, 4), rng.randrange(0, 4), limit)
            region.enable = False
            cfg.regions[r] = region
    return cfg


def addresses_for(cfg, rng, count):
    """Lines inside the regions, on their edges, and anywhere below the capacity."""
    enabled = [r for r in cfg.regions if r.size_lines]
    limit = capacity_lines(cfg)
    lines = []
    while len(lines) < count:
        pick = rng.random()
        region = rng.choice(enabled)
        if pick < 0.6:
            lines.append(region.base_line + rng.randrange(region.size_lines))
        elif pick < 0.8:
            edge = rng.choice([-1, 0, 1, region.size_lines - 1, region.size_lines, region.size_lines + 1])
            lines.append(region.base_line + edge)
        else:
            lines.append(rng.randrange(limit))
    return [line for line in lines if 0 <= line < limit]


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def linear_map_and_specification_example(dut):
    rng = random.Random(SEED)
    cfg = MapConfig(two_ranks=True, row_bits=16)
    await start(dut, cfg)
    limit = capacity_lines(cfg)
    lines = [0x8_3456_7890 >> 6, 0, limit - 1]
    lines += [1 << bit for bit in range(limit.bit_length() - 1)]
    lines += [rng.randrange(limit) for _ in range(100)]
    await run_traffic(dut, cfg, lines, rng, label="linear map, two ranks")

    for two_ranks, row_bits in ((False, 14), (True, 18), (False, 18)):
        cfg = MapConfig(two_ranks=two_ranks, row_bits=row_bits, fold_masks=[rng.getrandbits(19) for _ in range(6)])
        drive_config(dut, cfg)
        limit = capacity_lines(cfg)
        lines = [0, limit - 1] + [rng.randrange(limit) for _ in range(100)]
        await run_traffic(dut, cfg, lines, rng, ready_rate=0.7, label=f"linear map, {row_bits} row bits")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def full_rate_latency(dut):
    rng = random.Random(SEED + 1)
    cfg = random_config(rng)
    await start(dut, cfg)
    lines = addresses_for(cfg, rng, 200)
    cycles = await run_traffic(dut, cfg, lines, rng, label="one line every cycle")
    assert cycles == len(lines) + STAGES, f"{len(lines)} lines took {cycles} cycles"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def every_tile_shape(dut):
    rng = random.Random(SEED + 2)
    shapes = [(tw, th) for tw in range(8) for th in range(8) if tw + th <= 11]
    cfg = MapConfig()
    await start(dut, cfg)
    dut._log.info("checking %d tile shapes, four per configuration", len(shapes))
    for first in range(0, len(shapes), 4):
        group = shapes[first:first + 4]
        cfg = random_config(rng, shapes=group)
        drive_config(dut, cfg)
        await RisingEdge(dut.clk)
        lines = addresses_for(cfg, rng, 120)
        await run_traffic(dut, cfg, lines, rng, ready_rate=0.7, valid_rate=0.8, label=f"tile shapes {group}")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_configurations_with_backpressure(dut):
    rng = random.Random(SEED + 3)
    cfg = MapConfig()
    await start(dut, cfg)
    for n in range(12):
        cfg = random_config(rng)
        drive_config(dut, cfg)
        await RisingEdge(dut.clk)
        ready_rate = rng.choice([0.2, 0.5, 0.9, 1.0])
        lines = addresses_for(cfg, rng, 250)
        await run_traffic(dut, cfg, lines, rng, ready_rate=ready_rate, label=f"configuration {n}, ready {ready_rate}")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def large_regions_and_extreme_pitches(dut):
    rng = random.Random(SEED + 4)
    cfg = MapConfig()
    await start(dut, cfg)
    cases = [
        (0, 0, 2047, 1 << 14),
        (0, 0, 1, 1 << 20),
        (0, 7, 2047, 1 << 14),
        (7, 0, 1920, 1 << 10),
        (4, 4, 2032, 1 << 12),
        (7, 4, 1024, 1 << 15),
        (3, 7, 1000, 1 << 14),
        (2, 3, 1996, 1 << 15),
    ]
    cfg = MapConfig(two_ranks=True, row_bits=18, fold_masks=[rng.getrandbits(19) for _ in range(6)])
    base = 0
    for r, (tw, th, pitch, rows) in enumerate(cases):
        top = mapping.placement_top(tw, th)
        size = pitch * rows
        while size % (1 << top):
            rows += 1 << th
            size = pitch * rows
        assert size < 1 << 26
        base = -(-base // (1 << top)) * (1 << top)
        cfg.regions[r] = Region(True, True, base, size, tw, th, pitch)
        assert mapping.region_legal(cfg.regions[r]), cases[r]
        base += size
    drive_config(dut, cfg)
    await RisingEdge(dut.clk)

    # Favour the far end of each region, where the reciprocal is least exact
    lines = []
    for region in cfg.regions:
        for _ in range(40):
            lines.append(region.base_line + region.size_lines - 1 - rng.randrange(min(region.size_lines, 5000)))
        lines.append(region.base_line + region.size_lines - 1)
        lines.append(region.base_line + region.size_lines)
    await run_traffic(dut, cfg, lines, rng, ready_rate=0.6, label="large regions")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def overlapping_regions_lowest_wins(dut):
    rng = random.Random(SEED + 5)
    outer = Region(True, True, 0, 64 * 256, 3, 3, 64)
    inner = Region(True, False, 1024, 2048)
    cfg = MapConfig(regions=[Region(), inner, outer] + [Region() for _ in range(5)])
    await start(dut, cfg)
    lines = [rng.randrange(0, outer.size_lines + 64) for _ in range(300)]
    await run_traffic(dut, cfg, lines, rng, ready_rate=0.8, label="region 1 inside region 2")

    cfg.regions[1] = Region(True, True, 0, 32 * 64, 2, 3, 32)
    cfg.regions[2] = inner
    drive_config(dut, cfg)
    await RisingEdge(dut.clk)
    lines = [rng.randrange(0, 32 * 64 + 64) for _ in range(300)]
    await run_traffic(dut, cfg, lines, rng, ready_rate=0.8, label="tiled region ahead of a linear one")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_in_mid_traffic(dut):
    rng = random.Random(SEED + 6)
    cfg = random_config(rng)
    await start(dut, cfg)
    lines = addresses_for(cfg, rng, 20)

    dut._log.info("filling the pipeline, then asserting reset")
    for n, line in enumerate(lines[:STAGES]):
        await FallingEdge(dut.clk)
        dut.req_valid.value = 1
        dut.req_addr.value = line
        dut.req_tag.value = n
        dut.rsp_ready.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.req_valid.value = 1
    await RisingEdge(dut.clk)
    for _ in range(3):
        await RisingEdge(dut.clk)
        assert not int(dut.rsp_valid.value), "rsp_valid high during reset"

    dut._log.info("releasing reset with a request waiting in the first cycle")
    await run_traffic(dut, cfg, lines, rng, ready_rate=0.7, label="after reset", release_reset=True)

"""Directed top-level tests for the design review cases."""

import random
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import Combine

from mdc_tb import mapping
from mdc_tb.ddr5 import Cmd
from mdc_tb.env import Env
from mdc_tb.rcd import describe
from mdc_tb.refmodel import RESP_OKAY
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64


def line_address(subch=0, rank=0, bg=0, bank=0, row=0, col=0):
    """Byte address of a line under the linear map with two ranks and no fold."""
    index = subch | (bg << 1) | (col << 4) | (bank << 11) | (rank << 13) | (row << 14)
    return index * LINE


async def started(dut, name, registers=None, map_cfg=None):
    env = Env(dut, name)
    await env.bring_up(registers=registers, map_cfg=map_cfg)
    return env


async def wait_all(events):
    if events:
        await Combine(*[event.wait() for event in events])


def check_okay(env, event, what):
    if event.data is None or event.data.resp != RESP_OKAY:
        env.scoreboard.error(f"{what} answered {None if event.data is None else event.data.resp}, expected OKAY")


class CommandLog:
    """Records activates, refreshes and refresh management seen at the DFI."""

    def __init__(self, env):
        self.env = env
        self.acts = defaultdict(list)
        self.refreshes = []
        self.managed = []
        self.first_read_after = {}
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if command.kind == Cmd.ACT:
            self.acts[(subch, command.rank)].append((t, command.bg))
        elif command.kind == Cmd.REFAB:
            self.refreshes.append((subch, command.rank, t))
        elif command.kind in (Cmd.RFMAB, Cmd.RFMSB):
            self.managed.append((subch, command.rank, command.kind, t))
        elif command.kind == Cmd.RD:
            self.first_read_after.setdefault((subch, command.rank), t)

    def closest_activates(self):
        """Smallest ACT to ACT distance in tCK between bank groups of one rank, and how often it occurred."""
        best, count = None, 0
        for times in self.acts.values():
            for (t0, bg0), (t1, bg1) in zip(times, times[1:]):
                if bg0 == bg1:
                    continue
                gap = t1 - t0
                if best is None or gap < best:
                    best, count = gap, 1
                elif gap == best:
                    count += 1
        return best, count

    async def next_refresh(self, subch, rank, limit):
        """Wait for the next REFAB of a rank and return its tCK, or None after limit cycles."""
        seen = len(self.refreshes)
        for _ in range(limit):
            await self.env.cycles(1)
            for entry in self.refreshes[seen:]:
                if entry[0] == subch and entry[1] == rank:
                    self.first_read_after.pop((subch, rank), None)
                    return entry[2]
            seen = len(self.refreshes)
        return None


async def read_stream(env, port, rng, pick_address, stop, outstanding, length=LINE, ids=range(8)):
    """Keep reads in flight on one port until stop is set."""
    window = Outstanding(outstanding)
    issued = 0
    while not stop["now"]:
        await window.admit()
        window.add(env.masters[port].init_read(pick_address(rng), length, arid=rng.choice(list(ids))))
        issued += 1
    await window.finish()
    return issued


async def prefill(env, rng, addresses, port=0):
    """Write a random full line at every address and return the data."""
    data = {address: random_bytes(rng, LINE) for address in addresses}
    events = [env.masters[port].init_write(address, value, awid=7) for address, value in data.items()]
    await wait_all(events)
    await env.drain()
    return data


async def read_back(env, expected, port=0, what="line"):
    """Read every line again and compare with the expected bytes."""
    events = {address: env.masters[port].init_read(address, LINE, arid=6) for address in expected}
    await wait_all(list(events.values()))
    wrong = 0
    for address, event in events.items():
        if event.data.data != expected[address]:
            wrong += 1
            if wrong <= 8:
                env.scoreboard.error(f"{what} {address:#x} reads back other data than expected")
    env.log.info("read back %d lines, %d differ", len(expected), wrong)


@cocotb.test()
async def dr1_activates_in_consecutive_cycles(dut):
    """Activates wanted in consecutive cycles on one rank keep tRRD_S, tFAW and every rule."""
    env = await started(dut, "dr1")
    log = CommandLog(env)
    rng = random.Random(201)

    # Read eight rows in eight bank groups at once
    env.log.info("eight-bank-group rounds, each round waited for")
    row = 100
    for round_index in range(12):
        events = []
        for bg in range(8):
            address = line_address(bg=bg, bank=round_index % 4, row=row, col=rng.randrange(128))
            events.append(env.masters[bg % 4].init_read(address, LINE, arid=bg))
            row += 1
        await wait_all(events)
        await env.cycles(rng.randrange(0, 24))

    # Overlap rounds so new rows meet open banks
    env.log.info("eight-bank-group rounds, overlapped")
    events = []
    for round_index in range(16):
        for bg in range(8):
            address = line_address(bg=bg, bank=round_index % 2, row=row, col=rng.randrange(128))
            events.append(env.masters[bg % 4].init_read(address, LINE, arid=bg))
            row += 1
        await env.cycles(rng.randrange(2, 12))
    await wait_all(events)

    # Write eight bank groups at once
    env.log.info("eight-bank-group write rounds")
    for round_index in range(8):
        events = []
        for bg in range(8):
            address = line_address(bg=bg, bank=round_index % 4, row=row, col=rng.randrange(128))
            events.append(env.masters[bg % 4].init_write(address, random_bytes(rng, LINE), awid=bg))
            row += 1
        await wait_all(events)
    await env.drain()
    gap, count = log.closest_activates()
    env.log.info("directed part: closest ACTs to two bank groups of one rank %s tCK apart (%d times)", gap, count)

    # Mix random single lines on rank 0
    env.log.info("random back-to-back single-line reads and writes on rank 0")

    async def random_rank0(port, local, count):
        window = Outstanding(16)
        for _ in range(count):
            await window.admit()
            address = line_address(
                subch=local.randrange(2), bg=local.randrange(8), bank=local.randrange(4),
                row=2000 + local.randrange(6), col=local.randrange(128),
            )
            identifier = local.randrange(8)
            if local.random() < 2 / 3:
                window.add(env.masters[port].init_read(address, LINE, arid=identifier))
            else:
                window.add(env.masters[port].init_write(address, random_bytes(local, LINE), awid=identifier))
        await window.finish()

    tasks = [cocotb.start_soon(random_rank0(port, random.Random(rng.random()), 300)) for port in range(4)]
    await Combine(*tasks)
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    acts = sum(len(times) for times in log.acts.values())
    gap, count = log.closest_activates()
    env.log.info("%d ACTs, closest to two bank groups of one rank %s tCK apart (%d times)", acts, gap, count)
    env.finish()


@cocotb.test()
async def dr3_write_stream_reuses_indices(dut):
    """Single-line writes cycle the queue indices at CWL 16 and read back intact."""
    registers = {"T_CWL": 16, "T_CL": 18}
    env = await started(dut, "dr3", registers)
    rng = random.Random(301)
    per_port = 256
    expected = {}

    # Stream writes to distinct lines
    async def writer(port, local):
        window = Outstanding(32)
        for index in range(per_port):
            await window.admit()
            address = line_address(
                subch=index & 1, bg=(index >> 1) & 7, bank=port, row=500 + (index >> 7), col=(index >> 4) & 0x7F,
            )
            data = random_bytes(local, LINE)
            expected[address] = data
            window.add(env.masters[port].init_write(address, data, awid=index % 8))
        await window.finish()

    env.log.info("%d single-line writes on four ports", 4 * per_port)
    start = env.now()
    await Combine(*[cocotb.start_soon(writer(port, random.Random(rng.random()))) for port in range(4)])
    env.log.info("every B returned after %d cycles", env.now() - start)

    # Read everything back
    await read_back(env, expected, port=1)
    await env.drain()
    await env.wait_idle()
    for sub in env.phy.dimm.subch:
        env.log.info("sub-channel %s wrote %d bursts", sub.name, sub.stats["WR"])
    env.check_device_contents()
    if len(expected) != 4 * per_port:
        env.scoreboard.error(f"the stream reached {len(expected)} distinct lines, expected {4 * per_port}")
    env.finish()


@cocotb.test()
async def dr4_reads_behind_refresh(dut):
    """Reads held by a refresh and dependent writes past BATCH.WR_HIGH complete in order."""
    registers = {"T_RFC": 2000}
    env = await started(dut, "dr4", registers)
    log = CommandLog(env)
    rng = random.Random(401)
    high = env.regmap.get_field("BATCH", "WR_HIGH", env.regmap["BATCH"].reset)
    count = high + 16
    addresses = [
        line_address(bg=index % 8, bank=(index // 8) % 4, row=300 + index, col=index) for index in range(count)
    ]
    old = await prefill(env, rng, addresses)
    await env.wait_idle()

    for round_index, partial in enumerate((False, True)):
        # Start right after a refresh of rank 0
        refresh_at = await log.next_refresh(0, 0, 3 * env.phy.dimm.timing.REFI // 4)
        if refresh_at is None:
            env.scoreboard.error("no REFAB of rank 0 in sub-channel A within three refresh intervals")
            break
        env.log.info("round %d: REFAB at tCK %d, %d reads then %d %s writes to the same lines",
                     round_index, refresh_at, count, count, "partial" if partial else "full")

        # Queue reads behind the refresh
        reads = [
            env.masters[1 + index % 3].init_read(address, LINE, arid=index % 4)
            for index, address in enumerate(addresses)
        ]
        await env.cycles(60)

        # Add dependent writes past the high watermark
        writes = []
        expected = {}
        for index, address in enumerate(addresses):
            data = random_bytes(rng, LINE)
            if partial:
                writes.append(env.masters[0].init_write(address + 16, data[16:48], awid=index % 4))
                expected[address] = old[address][:16] + data[16:48] + old[address][48:]
            else:
                writes.append(env.masters[0].init_write(address, data, awid=index % 4))
                expected[address] = data
        start = env.now()
        await wait_all(reads + writes)
        first_read = log.first_read_after.get((0, 0))
        held = None if first_read is None else (first_read - refresh_at) // 4
        env.log.info("round %d: every read and write answered after %d cycles, first RD %s cycles after REFAB",
                     round_index, env.now() - start, held)
        for event in writes:
            check_okay(env, event, "write behind the refresh")

        # Check the data written
        await read_back(env, expected)
        old = expected

    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def dr6_partial_block_in_read_batch(dut):
    """A 48-byte by 18-row partial-write block merges correctly during a read batch."""
    env = await started(dut, "dr6")
    rng = random.Random(601)
    rows = 18

    # Place one block with rows a line apart and one with rows in one sub-channel
    blocks = {
        "pitch 64": [0x100000 + LINE * row for row in range(rows)],
        "pitch 128": [0x200000 + 2 * LINE * row for row in range(rows)],
    }
    lines = [address for block in blocks.values() for address in block]
    old = await prefill(env, rng, lines)
    env.log.info("%d block lines written", len(lines))

    # Run a read batch on three ports
    stop = {"now": False}

    def elsewhere(local):
        return line_address(subch=local.randrange(2), bg=local.randrange(8), bank=local.randrange(4),
                            row=4000 + local.randrange(32), col=local.randrange(128))

    streams = [
        cocotb.start_soon(read_stream(env, port, random.Random(rng.random()), elsewhere, stop, 24))
        for port in (1, 2, 3)
    ]
    await env.cycles(300)

    # Write both blocks with 48-byte strobes
    expected = {}
    writes = []
    for name, block in blocks.items():
        env.log.info("partial-write block, %s, %d rows", name, rows)
        for row, address in enumerate(block):
            offset = 8 * (row % 3)
            data = random_bytes(rng, 48)
            writes.append(env.masters[0].init_write(address + offset, data, awid=row % 4))
            expected[address] = old[address][:offset] + data + old[address][offset + 48:]
    await wait_all(writes)
    for event in writes:
        check_okay(env, event, "partial write")
    await read_back(env, expected, what="merged line")

    stop["now"] = True
    await Combine(*streams)
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    env.finish()


@cocotb.test()
async def dr7_three_readers_same_cycle(dut):
    """Three ports read one line in the same cycle while a fourth writes it, repeated."""
    env = await started(dut, "dr7")
    rng = random.Random(701)
    address = line_address(subch=1, bg=3, bank=2, row=77, col=5)
    rounds = 0
    last = None

    async def round_trip(write_offset, stagger, data):
        readers = []
        write = None
        if write_offset < 0:
            write = env.masters[0].init_write(address, data, awid=rounds % 4)
            await env.cycles(-write_offset)
        readers.append(env.masters[1].init_read(address, LINE, arid=rounds % 4))
        readers.append(env.masters[2].init_read(address, LINE, arid=rounds % 4))
        if stagger:
            await env.cycles(stagger)
        readers.append(env.masters[3].init_read(address, LINE, arid=rounds % 4))
        if write is None:
            await env.cycles(write_offset - stagger if write_offset > stagger else 0)
            write = env.masters[0].init_write(address, data, awid=rounds % 4)
        await wait_all(readers + [write])

    # Issue the three reads in one cycle
    env.log.info("three same-cycle reads against a write from -8 to +23 cycles")
    for write_offset in range(-8, 24):
        last = random_bytes(rng, LINE)
        await round_trip(write_offset, 0, last)
        rounds += 1
        await env.cycles(rng.randrange(0, 4))

    # Stagger the third reader to meet the first one's free
    env.log.info("third reader staggered by 1 to 60 cycles")
    for stagger in range(1, 61):
        last = random_bytes(rng, LINE)
        await round_trip(rng.randrange(0, 30), stagger, last)
        rounds += 1

    await env.drain()
    result = await env.read(2, address, LINE, arid=5)
    if result.data != last:
        env.scoreboard.error("after the last write the line reads other data")
    env.log.info("%d rounds done", rounds)
    await env.drain()
    env.finish()


@cocotb.test()
async def r1_tiled_region_alignment(dut):
    """The 192-line 8x8 tiled region is refused and unused; the 384-line one maps as the reference does."""
    env = Env(dut, "r1")
    regmap = env.regmap
    rng = random.Random(801)
    await env.apply_reset()

    # Program the refused region
    env.log.info("REGION0: tile 8x8, pitch 24, size 192, base 0")
    illegal = regmap.pack("REGION0_CFG", ENABLE=1, TILED=1, TILE_W_LOG2=3, TILE_H_LOG2=3, PITCH=24)
    await env.write_reg("REGION0_BASE_LO", 0)
    await env.write_reg("REGION0_BASE_HI", 0)
    await env.write_reg("REGION0_SIZE", 192)
    await env.write_reg("REGION0_CFG", illegal)
    await env.poll_field("REGION0_STATUS", "READY", 1)
    status = await env.read_reg("REGION0_STATUS")
    interrupts = await env.read_reg("INT_STATUS")
    env.log.info("REGION0_STATUS %#x, INT_STATUS %#x", status, interrupts)
    if not regmap.get_field("REGION0_STATUS", "CFG_ERR", status):
        env.scoreboard.error(f"REGION0_STATUS {status:#x}: the 192-line region was not refused")
    if not regmap.get_field("INT_STATUS", "CFG_ERR", interrupts):
        env.scoreboard.error(f"INT_STATUS {interrupts:#x}: CFG_ERR not set by the refused region")

    # Show that the refused region is not used
    await env.bring_up(reset=False)
    data = random_bytes(rng, 200 * LINE)
    events = [env.masters[0].init_write(offset, data[offset:offset + 1024], awid=1)
              for offset in range(0, len(data), 1024)]
    await wait_all(events)
    result = await env.read(1, 0, len(data) - 4096, arid=2)
    tail = await env.read(1, len(data) - 4096, 4096, arid=2)
    if result.data + tail.data != data:
        env.scoreboard.error("lines 0 to 199 read back other data with the region refused")
    await env.drain()
    await env.wait_idle()
    env.check_device_contents()
    stored = sum(len(sub.memory) for sub in env.phy.dimm.subch)
    if stored != 200:
        env.scoreboard.error(f"200 lines written under the linear map, the device holds {stored} bursts")
    for line in (20, 192):
        subch, key = env.device_key(line)
        env.log.info("line %d is held at sub-channel %d %s (linear)", line, subch, key)

    # Program the legal region from a fresh reset
    env.log.info("REGION0: tile 8x8, pitch 24, size 384, base 0")
    region = mapping.Region(enable=True, tiled=True, base_line=0, size_lines=384, tile_w_log2=3,
                            tile_h_log2=3, pitch_lines=24)
    cfg = mapping.MapConfig()
    cfg.regions[0] = region
    await env.bring_up(map_cfg=cfg)
    status = await env.read_reg("REGION0_STATUS")
    interrupts = await env.read_reg("INT_STATUS")
    if regmap.get_field("REGION0_STATUS", "CFG_ERR", status) or regmap.get_field("INT_STATUS", "CFG_ERR", interrupts):
        env.scoreboard.error(f"the 384-line region shows CFG_ERR (STATUS {status:#x}, INT_STATUS {interrupts:#x})")

    # Write the region and a few lines past it
    total = 384 + 16
    data = random_bytes(rng, total * LINE)
    events = [env.masters[2].init_write(offset, data[offset:offset + 1024], awid=3)
              for offset in range(0, len(data), 1024)]
    await wait_all(events)
    reads = [env.masters[3].init_read(offset, 1024, arid=4) for offset in range(0, len(data), 1024)]
    await wait_all(reads)
    if b"".join(event.data.data for event in reads) != data:
        env.scoreboard.error("the tiled region read back other data")
    await env.drain()
    await env.wait_idle()
    checked = env.check_device_contents()
    stored = sum(len(sub.memory) for sub in env.phy.dimm.subch)
    if stored != total:
        env.scoreboard.error(f"{total} lines written with the tiled region, the device holds {stored} bursts")
    for line in (20, 192):
        subch, key = env.device_key(line)
        env.log.info("line %d is held at sub-channel %d %s (tiled)", line, subch, key)
    env.log.info("%d lines checked at their mapped locations", checked)
    env.finish()


@cocotb.test()
async def r3_lone_write_then_read(dut):
    """A lone write and its dependent read complete in bound while three ports keep reads waiting."""
    env = Env(dut, "r3")
    await env.bring_up(registers={"BATCH": env.regmap.pack("BATCH", WR_HIGH=16)})
    rng = random.Random(901)
    stop = {"now": False}

    # Keep reads waiting in sub-channel A
    def subch_a(local):
        return line_address(subch=0, rank=local.randrange(2), bg=local.randrange(8), bank=local.randrange(4),
                            row=local.randrange(64), col=local.randrange(128))

    streams = [
        cocotb.start_soon(read_stream(env, port, random.Random(rng.random()), subch_a, stop, 24))
        for port in (1, 2, 3)
    ]
    await env.cycles(500)

    # Write X, wait for B, then read X
    worst = 0
    for round_index in range(4):
        address = line_address(subch=0, bg=round_index, bank=1, row=9000 + round_index, col=3)
        data = random_bytes(rng, LINE)
        start = env.now()
        result = await env.write(0, address, data, awid=1)
        written = env.now()
        read = await env.read(0, address, LINE, arid=2)
        latency = env.now() - written
        worst = max(worst, latency)
        env.log.info("round %d: B after %d cycles, read of X after %d more cycles", round_index,
                     written - start, latency)
        if result.resp != RESP_OKAY or read.data != data:
            env.scoreboard.error(f"round {round_index}: X at {address:#x} answered {result.resp} or read other data")
        if latency > COMPLETION_LIMIT:
            env.scoreboard.error(f"round {round_index}: read of X took {latency} cycles")

    stop["now"] = True
    await Combine(*streams)
    await env.drain()
    env.log.info("worst read of X %d cycles", worst)
    env.finish()


@cocotb.test()
async def r5_reader_beside_urgent_streams(dut):
    """A read of a non-urgent port completes in bound while two urgent ports stream reads."""
    env = await started(dut, "r5")
    rng = random.Random(1001)

    # Pick urgent lines spread out or on one bank group
    def anywhere(local):
        return line_address(subch=local.randrange(2), rank=local.randrange(2), bg=local.randrange(8),
                            bank=local.randrange(4), row=local.randrange(256), col=local.randrange(127))

    def hot(local):
        return line_address(subch=local.randrange(2), bank=local.randrange(4), row=local.randrange(256),
                            col=local.randrange(128))

    dut.urgent.value = 0b0011
    worst = 0
    phases = (
        ("spread over both sub-channels", anywhere, 2 * LINE, 5),
        ("on rank 0 bank group 0 of both sub-channels", hot, LINE, 0),
    )
    for phase, pick, length, bg in phases:
        # Stream urgent reads
        env.log.info("urgent ports 0 and 1 stream reads %s", phase)
        stop = {"now": False}
        streams = [
            cocotb.start_soon(read_stream(env, port, random.Random(rng.random()), pick, stop, 48, length=length))
            for port in (0, 1)
        ]
        await env.cycles(500)

        # Read from port 2 now and then
        for round_index in range(4):
            address = line_address(subch=round_index & 1, bg=bg, bank=3, row=7000 + round_index, col=9)
            start = env.now()
            result = await env.read(2, address, LINE, arid=3)
            latency = env.now() - start
            worst = max(worst, latency)
            env.log.info("round %d: port 2 read answered after %d cycles", round_index, latency)
            if result.resp != RESP_OKAY:
                env.scoreboard.error(f"round {round_index}: port 2 read answered {result.resp}")
            if latency > COMPLETION_LIMIT:
                env.scoreboard.error(f"round {round_index}: port 2 read took {latency} cycles")
            await env.cycles(1000)

        stop["now"] = True
        await Combine(*streams)
    dut.urgent.value = 0
    await env.drain()
    env.log.info("worst port 2 read %d cycles", worst)
    env.finish()


@cocotb.test()
async def r4_row_hammer_four_rows(dut):
    """Four rows of one bank group hammered from three ports get at most RAA.BLOCK activates per management."""
    env = Env(dut, "r4")
    registers = {
        "RAA": env.regmap.pack("RAA", MANAGE=8, BLOCK=16),
        "RAA_DECREMENT": env.regmap.pack("RAA_DECREMENT", VALUE=8),
    }
    await env.bring_up(registers=registers)
    log = CommandLog(env)
    rng = random.Random(1101)
    until = env.now() + 8000
    served = {"hammer": 0, "other": 0}

    # Hammer four rows of one bank
    async def hammer(port, local):
        while env.now() < until:
            address = line_address(bg=0, bank=0, row=local.randrange(4), col=local.randrange(128))
            await env.read(port, address, LINE, arid=port)
            served["hammer"] += 1

    # Read other bank groups from port 3
    async def other(local):
        while env.now() < until:
            address = line_address(subch=local.randrange(2), bg=local.randrange(1, 8), bank=local.randrange(4),
                                   row=local.randrange(1024), col=local.randrange(128))
            await env.read(3, address, LINE, arid=9)
            served["other"] += 1

    env.log.info("hammering rows 0 to 3 of rank 0 bg 0 bank 0 from ports 0 to 2 until cycle %d", until)
    tasks = [cocotb.start_soon(hammer(port, random.Random(rng.random()))) for port in range(3)]
    tasks.append(cocotb.start_soon(other(random.Random(rng.random()))))
    await Combine(*tasks)
    await env.drain()

    # Check the activate counts
    sub = env.phy.dimm.subch[0]
    hammered = [t for t, bg in log.acts[(0, 0)] if bg == 0]
    env.log.info("%d ACTs to bg 0, %d RFMAB and %d RFMSB in sub-channel A, at most %d ACTs to one row (%s)",
                 len(hammered), sub.stats["RFMAB"], sub.stats["RFMSB"], sub.max_row_activates, sub.max_row_where)
    env.log.info("%d hammer reads and %d other reads served", served["hammer"], served["other"])
    env.log.info("refresh management at cycles %s", [t // 4 for _, _, _, t in log.managed][:24])
    if sub.max_row_activates > 16:
        env.scoreboard.error(f"a row got {sub.max_row_activates} activates between refresh management events")
    if len(hammered) > 16 and not log.managed:
        env.scoreboard.error(f"{len(hammered)} ACTs to bg 0 and no refresh management command")
    if served["other"] < 50:
        env.scoreboard.error(f"only {served['other']} reads to other bank groups were served")
    env.finish()


async def line_reads(env, port, rng, pick_address, until, outstanding=4):
    """Reads from pick_address on one port until a cycle number."""
    window = Outstanding(outstanding)
    issued = 0
    while env.now() < until:
        await window.admit()
        window.add(env.masters[port].init_read(pick_address(rng), LINE, arid=port))
        issued += 1
    await window.finish()
    return issued


@cocotb.test()
async def nr2_skip_left_only_by_reset(dut):
    """Once scheduling runs on SKIP, a START or a SKIP = 0 write is refused and traffic and refresh go on."""
    env = Env(dut, "nr2")
    regmap = env.regmap

    # Refresh every 1,000 cycles with little slack, so that a stop shows within the run
    refresh_cycles = 1000
    await env.bring_up(skip_init=False, registers={
        "T_REFI": 4 * refresh_cycles,
        "REFRESH": regmap.pack("REFRESH", POSTPONE_MAX=1, PULLIN_MAX=0),
    })
    log = CommandLog(env)
    mrw_seen = []
    env.phy.command_listeners.append(
        lambda subch, t, command: mrw_seen.append(t) if command.kind == Cmd.MRW else None)

    # Schedule on SKIP set after the enable
    await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", SKIP=1))
    status = await env.read_reg("STATUS")
    if not regmap.get_field("STATUS", "RUNNING", status):
        env.scoreboard.error(f"STATUS {status:#x} does not show RUNNING")

    # Load a list whose MRW would show at the DFI if it ever ran
    mrw = regmap.entry("SEQ_ENTRY", "MRW", DATA=0x5A, ADDR=0x0D, RANKS=0b11, SUBCH=0b11)
    await env.write_reg("SEQ0_ENTRY", mrw)
    await env.write_reg("SEQ1_ENTRY", regmap.entry("SEQ_ENTRY", "DONE"))

    rng = random.Random(1201)
    until = env.now() + 1000 + 4 * refresh_cycles
    tasks = [cocotb.start_soon(read_write_lines(env, port, random.Random(rng.random()), until)) for port in range(4)]

    # Try every refused value in mid-traffic, then the accepted SKIP write
    attempts = (
        ("START with SKIP clear", regmap.pack("INIT_CTRL", START=1), True),
        ("SKIP clear", 0, True),
        ("START with SKIP set", regmap.pack("INIT_CTRL", START=1, SKIP=1), True),
        ("SKIP set again", regmap.pack("INIT_CTRL", SKIP=1), False),
        ("START with SKIP clear, byte 0 only", regmap.pack("INIT_CTRL", START=1), True),
    )
    for what, value, refused in attempts:
        await env.cycles(200)
        env.log.info("writing INIT_CTRL = %#x (%s), expecting %s", value, what, "PSLVERR" if refused else "OKAY")
        strobe = 0x1 if "byte 0" in what else 0xF
        await env.write_reg("INIT_CTRL", value, expect_error=refused, strobe=strobe)
        control = await env.read_reg("INIT_CTRL")
        init_status = await env.read_reg("INIT_STATUS")
        status = await env.read_reg("STATUS")
        if control != regmap.pack("INIT_CTRL", SKIP=1):
            env.scoreboard.error(f"after {what}: INIT_CTRL reads {control:#x}, expected SKIP only")
        if init_status != 0:
            env.scoreboard.error(f"after {what}: INIT_STATUS reads {init_status:#x}, expected 0")
        if not regmap.get_field("STATUS", "RUNNING", status):
            env.scoreboard.error(f"after {what}: STATUS {status:#x} does not show RUNNING")
    refused_at = env.now()

    await Combine(*tasks)
    await env.drain()

    # Check that refresh kept pace for every rank after the last write and no list command issued
    after = [entry for entry in log.refreshes if entry[2] >= 4 * refused_at]
    due = (env.now() - refused_at) // refresh_cycles
    for subch in range(2):
        for rank in range(2):
            count = sum(1 for entry in after if entry[:2] == (subch, rank))
            env.log.info("sub-channel %d rank %d: %d REFAB in the %d intervals after the refused writes",
                         subch, rank, count, due)
            if count < due - 2:
                env.scoreboard.error(f"sub-channel {subch} rank {rank}: {count} REFAB in {due} refresh intervals "
                                     f"after the refused writes, POSTPONE_MAX 1")
    if mrw_seen:
        env.scoreboard.error(f"{len(mrw_seen)} MRW commands of the refused list reached the DFI")
    env.finish()


async def read_write_lines(env, port, rng, until, outstanding=4):
    """Random single-line reads and writes over both ranks until a cycle number."""
    window = Outstanding(outstanding)
    while env.now() < until:
        await window.admit()
        address = line_address(subch=rng.randrange(2), rank=rng.randrange(2), bg=rng.randrange(8),
                               bank=rng.randrange(4), row=rng.randrange(512), col=rng.randrange(128))
        if rng.random() < 0.6:
            window.add(env.masters[port].init_read(address, LINE, arid=port))
        else:
            window.add(env.masters[port].init_write(address, random_bytes(rng, LINE), awid=port))
    await window.finish()


class ActivateCounters:
    """Rolling activation count per bank as the specification states it, with a decrement of 1."""

    def __init__(self, env, block):
        self.env = env
        self.block = block
        self.counts = defaultdict(int)
        self.acts = defaultdict(int)
        self.managed = 0
        self.highest = 0
        self.first = []
        self.recent = deque(maxlen=24)
        env.phy.command_listeners.append(self.on_command)

    def show(self):
        for label, entries in (("first", self.first), ("last", self.recent)):
            self.env.log.info("%s %d commands:\n  %s", label, len(entries), "\n  ".join(entries))

    async def show_before_watchdog(self):
        """Show the command stream shortly before the completion watchdog ends the test."""
        while True:
            await self.env.cycles(128)
            oldest = [port.oldest() for port in self.env.scoreboard.ports if port.oldest() is not None]
            if oldest and self.env.now() - min(oldest) > COMPLETION_LIMIT - 512:
                self.show()
                return

    def on_command(self, subch, t, command):
        entry = describe(subch, t, command)
        if len(self.first) < 40:
            self.first.append(entry)
        self.recent.append(entry)
        if command.kind == Cmd.ACT:
            key = (subch, command.rank, command.bg, command.bank)
            self.counts[key] += 1
            self.acts[key] += 1
            self.highest = max(self.highest, self.counts[key])
            if self.counts[key] > self.block:
                self.env.scoreboard.error(f"ACT at tCK {t} raises the count of bank {key} to {self.counts[key]}, "
                                          f"RAA.BLOCK is {self.block}")
        elif command.kind in (Cmd.RFMAB, Cmd.RFMSB):
            self.managed += 1
            for key in self.counts:
                same_rank = key[0] == subch and key[1] == command.rank
                if same_rank and (command.kind == Cmd.RFMAB or key[3] == command.bank):
                    self.counts[key] = max(0, self.counts[key] - 1)


async def hammer_at_zero_decrement(dut, name, same_bank):
    env = Env(dut, name)
    regmap = env.regmap
    block = 6
    registers = {"RAA": regmap.pack("RAA", BLOCK=block)}
    if same_bank:
        registers["REFRESH"] = regmap.pack("REFRESH", SAME_BANK=1)
    await env.bring_up(registers=registers)
    decrement = await env.read_reg("RAA_DECREMENT")
    if decrement != 0:
        env.scoreboard.error(f"RAA_DECREMENT reads {decrement:#x}, expected its reset value 0")
    model = ActivateCounters(env, block)
    cocotb.start_soon(model.show_before_watchdog())
    rng = random.Random(1301 + same_bank)
    first = len(env.scoreboard.read_latencies)

    # Miss in rank 0 bg 0 bank 0 of sub-channel A from every port
    def one_bank(local):
        return line_address(row=local.randrange(64), col=local.randrange(128))

    until = env.now() + 3000
    env.log.info("four ports miss in one bank, RAA.BLOCK %d, RAA_DECREMENT 0, %s refresh", block,
                 "same-bank" if same_bank else "all-bank")
    tasks = [cocotb.start_soon(line_reads(env, port, random.Random(rng.random()), one_bank, until))
             for port in range(4)]
    issued = sum([await task for task in tasks])
    await env.drain()

    # Check the blocks were reached and every read completed in bound
    latencies = env.scoreboard.read_latencies[first:]
    hammered = model.acts[(0, 0, 0, 0)]
    worst = max(latencies) if latencies else None
    env.log.info("%d reads, %d ACTs to the bank, %d refresh-management commands, worst read %s cycles",
                 issued, hammered, model.managed, worst)
    if hammered <= block or model.highest < block:
        env.scoreboard.error(f"{hammered} ACTs to the bank never reached RAA.BLOCK {block}")
    if model.managed < hammered - block:
        env.scoreboard.error(f"{hammered} ACTs with {model.managed} refresh-management commands at a decrement of 1")
    if len(latencies) != issued:
        env.scoreboard.error(f"{issued} reads issued, {len(latencies)} answered")
    if worst is not None and worst > COMPLETION_LIMIT:
        env.scoreboard.error(f"a read took {worst} cycles, the completion bound is {COMPLETION_LIMIT}")

    if env.errors():
        model.show()
    env.finish()


@cocotb.test()
async def nr4_zero_decrement_all_bank(dut):
    """RAA_DECREMENT 0 acts as 1: a bank blocked at RAA.BLOCK leaves its block after each RFMAB."""
    await hammer_at_zero_decrement(dut, "nr4_all_bank", same_bank=False)


@cocotb.test()
async def nr4_zero_decrement_same_bank(dut):
    """The same with same-bank refresh, where RFMSB lowers the counters of the bank index."""
    await hammer_at_zero_decrement(dut, "nr4_same_bank", same_bank=True)

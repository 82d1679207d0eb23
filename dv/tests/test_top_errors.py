"""Error handling at the ports: re-read, write-back, poison, retirement, log, counters and interrupts."""

import os
import random

import cocotb

from mdc_tb import ecc
from mdc_tb.commands import CommandLog
from mdc_tb.ddr5 import Cmd
from mdc_tb.faults import LINE, fault_mask, line_at, retire, start
from mdc_tb.refmodel import SOURCE_READ, SOURCE_RMW, decode_line
from mdc_tb.scoreboard import ERROR_INTERRUPTS, poison_free
from mdc_tb.traffic import RandomMix, random_bytes, random_traffic

SEED = os.environ.get("MDC_SEED")


def seed(default):
    """The fixed seed of a case, or MDC_SEED when it is set."""
    return default if SEED is None else int(SEED)


def check_inside_open_row(env, bench, commands, chain, bad_index):
    """The first read of the bad line falls between corrected reads of its row with no ACT to the bank between."""
    first_reads = []
    for line in chain:
        reads = [t for t, kind, _ in bench.observer.history[env.device_key(line)] if kind == "RD"]
        first_reads.append(reads[0] if reads else None)
    if None in first_reads:
        env.scoreboard.error("a line of the row chain was never read")
        return
    bad = first_reads[bad_index]
    good = [t for index, t in enumerate(first_reads) if index != bad_index]
    subch, (rank, bg, bank, _, _) = env.device_key(chain[bad_index])
    before = max((t for t in good if t < bad), default=None)
    after = min((t for t in good if t > bad), default=None)
    env.log.info("row chain: corrected reads at tCK %s, uncorrectable first read at tCK %d", good, bad)
    if before is None or after is None:
        env.scoreboard.error("the uncorrectable line was not read between corrected lines of its row")
        return
    opened = [t for _, t, command in commands.select((Cmd.ACT,), subch, rank, bank, since=before, until=after)
              if command.bg == bg]
    if opened:
        env.scoreboard.error(f"ACT to the chain's bank at tCK {opened[0]} between the corrected reads around "
                             f"the uncorrectable line, so the row was not kept open")


@cocotb.test()
async def uncorrectable_line_inside_correctable_chain(dut):
    """One uncorrectable line among corrected ones, in a burst and in a row chain."""
    bench = await start(dut, "err_chain")
    env = bench.env
    rng = random.Random(seed(1101))

    # Corrupt a 16-line burst: every line one device, line 5 two devices
    base = 0x1000_0000
    lines = [base // LINE + index for index in range(16)]
    for index, line in enumerate(lines):
        bench.preload(line, random_bytes(rng, LINE))
        devices = [1, 7] if index == 5 else [rng.randrange(10)]
        bench.corrupt(line, fault_mask(rng, devices, "uncorrectable" if index == 5 else "corrected"))
    bench.fail(lines[5])
    env.log.info("burst of 16 lines, line 5 uncorrectable, the others corrected")
    await env.read(0, base, 16 * LINE, arid=3)
    await bench.settle()
    bench.observer.check()
    await bench.observer.check_log()

    # Corrupt a row chain of eight same-ID reads, the fourth one uncorrectable
    chain = [line_at(env, subch=1, rank=1, bg=2, bank=3, row=77, col=10 + k) for k in range(8)]
    for index, line in enumerate(chain):
        bench.preload(line, random_bytes(rng, LINE))
        devices = [0, 9] if index == 3 else [rng.randrange(10)]
        bench.corrupt(line, fault_mask(rng, devices, "uncorrectable" if index == 3 else "corrected"))
    bench.fail(chain[3])
    env.log.info("row chain of 8 reads, read 3 uncorrectable")
    commands = CommandLog(env)
    events = [env.masters[1].init_read(line * LINE, LINE, arid=5) for line in chain]
    for event in events:
        await event.wait()
    await bench.check_all()
    check_inside_open_row(env, bench, commands, chain, 3)

    # Read everything again: corrected lines were written back and decode clean
    env.log.info("reading every line again")
    await env.read(2, base, 16 * LINE, arid=1)
    for line in chain:
        await env.read(3, line * LINE, LINE, arid=2)
    await bench.check_all()
    clean = [line for line in lines + chain if line not in (lines[5], chain[3])]
    env.check_device_contents(clean)
    fixed = sum(1 for _, _, _, _, outcome in bench.observer.outcomes if outcome.write_back)
    env.log.info("%d lines written back", fixed)
    if fixed != len(clean):
        env.scoreboard.error(f"{fixed} write-backs, expected {len(clean)}")
    env.finish()


@cocotb.test()
async def write_after_corrected_read_keeps_the_write(dut):
    """A write queued behind a corrected read lands after that read's write-back."""
    bench = await start(dut, "err_wb_order")
    env = bench.env
    rng = random.Random(seed(1151))
    lines = [line_at(env, subch=k % 2, rank=0, bg=k, bank=1, row=600, col=20 + k) for k in range(6)]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))
        bench.corrupt(line, fault_mask(rng, [rng.randrange(10)], "corrected"))

    # Read each line and write it at once from the same port, so the write is admitted second
    events = []
    for index, line in enumerate(lines):
        port = index % 4
        events.append(env.masters[port].init_read(line * LINE, LINE, arid=1))
        events.append(env.masters[port].init_write(line * LINE, random_bytes(rng, LINE), awid=1))
    for event in events:
        await event.wait()
    await bench.check_all()
    for line in lines:
        await env.read(3, line * LINE, LINE, arid=2)
    await bench.settle()
    env.check_device_contents(lines)
    env.finish()


@cocotb.test()
async def reread_succeeds_after_transient_fault(dut):
    """A fault gone before the re-read: OKAY with correct data, logged as re-read."""
    bench = await start(dut, "err_retry_good")
    env = bench.env
    rng = random.Random(seed(1201))
    lines = [line_at(env, subch=s, rank=s, bg=3, bank=1, row=300, col=c) for s, c in ((0, 5), (1, 6), (0, 40))]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))

    # Clean re-read, and a re-read that still corrects a stored single-device fault
    bench.read_fault(lines[0], fault_mask(rng, [2, 3], "uncorrectable"), transient=True)
    bench.read_fault(lines[1], fault_mask(rng, [4, 8], "uncorrectable"), transient=True)
    stored = fault_mask(rng, [6], "corrected")
    bench.corrupt(lines[2], stored)

    # Redraw until both faults together are uncorrectable, because three bad symbols can miscorrect
    transient = fault_mask(rng, [0, 1], "uncorrectable", codewords=[2])
    while decode_line(stored ^ transient).verdict != "uncorrectable":
        transient = fault_mask(rng, [0, 1], "uncorrectable", codewords=[2])
    bench.read_fault(lines[2], transient, transient=True)
    for index, line in enumerate(lines):
        await env.read(index, line * LINE, LINE, arid=7)
    await bench.check_all()
    retried = [outcome for _, _, _, _, outcome in bench.observer.outcomes if outcome.retried]
    if len(retried) != 3:
        env.scoreboard.error(f"{len(retried)} lines were re-read, expected 3")

    # An RMW read whose re-read succeeds merges and writes the whole line
    line = line_at(env, subch=1, rank=0, bg=6, bank=2, row=301, col=7)
    bench.preload(line, random_bytes(rng, LINE), SOURCE_RMW)
    bench.read_fault(line, fault_mask(rng, [5, 9], "uncorrectable"), transient=True)
    await env.write(2, line * LINE + 33, random_bytes(rng, 5), awid=3)
    await bench.check_all()
    bench.observer.tag(line, SOURCE_READ)
    await env.read(3, line * LINE, LINE, arid=4)
    await bench.check_all()
    rmw = [o for _, _, _, source, o in bench.observer.outcomes if source == SOURCE_RMW]
    if not (len(rmw) == 1 and rmw[0].retried and rmw[0].entry.source == SOURCE_RMW):
        env.scoreboard.error("the RMW read was not modelled as re-read and logged")
    env.finish()


@cocotb.test()
async def reread_fails_returns_slverr(dut):
    """A fault still there at the re-read: SLVERR on that line's beats only."""
    bench = await start(dut, "err_retry_bad")
    env = bench.env
    rng = random.Random(seed(1301))
    base = 0x2_0000_0000
    lines = [base // LINE + index for index in range(4)]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))
    bench.read_fault(lines[2], fault_mask(rng, [3, 5], "uncorrectable"))
    bench.fail(lines[2])

    # Another port and ID read beside the failing burst
    other = [line_at(env, subch=1, rank=0, bg=6, bank=2, row=9, col=c) for c in range(4)]
    for line in other:
        bench.preload(line, random_bytes(rng, LINE))
    slow = env.masters[0].init_read(base, 4 * LINE, arid=1)
    fast = [env.masters[1].init_read(line * LINE, LINE, arid=2) for line in other]
    for event in [slow] + fast:
        await event.wait()
    await bench.check_all()
    await env.cycles(2)
    if int(dut.irq.value) != 0:
        env.scoreboard.error("irq high with every INT_ENABLE bit clear")
    env.finish()


@cocotb.test()
async def poisoned_line_after_failed_rmw(dut):
    """A partial write over an uncorrectable line writes poison; later reads return SLVERR."""
    bench = await start(dut, "err_poison")
    env = bench.env
    rng = random.Random(seed(1401))
    line = line_at(env, subch=1, rank=1, bg=5, bank=0, row=1234, col=99)
    address = line * LINE
    bench.preload(line, random_bytes(rng, LINE), SOURCE_RMW)
    bench.read_fault(line, fault_mask(rng, [2, 9], "uncorrectable"))

    # Write eight bytes: the RMW read fails twice and the merged line is poisoned
    env.log.info("partial write over an uncorrectable line")
    await env.write(0, address + 8, random_bytes(rng, 8), awid=4)
    await bench.settle()
    bench.observer.check()
    sub, key = bench.memory(line)
    sub.read_faults.pop(key)
    bench.fail(line)

    # Read the poisoned line twice, then write it whole and read it back
    bench.observer.tag(line, SOURCE_READ)
    for port in (1, 2):
        await env.read(port, address, LINE, arid=6)
    await bench.settle()
    env.log.info("full write over the poisoned line")
    await env.write(3, address, random_bytes(rng, LINE), awid=1)
    await bench.settle()
    bench.fail(line, False)
    await env.read(0, address, LINE, arid=6)
    await bench.check_all()
    sources = [source for _, _, _, source, outcome in bench.observer.outcomes if outcome.entry is not None]
    if sources != [SOURCE_RMW, SOURCE_READ, SOURCE_READ]:
        env.scoreboard.error(f"logged sources {sources}, expected RMW, read, read")
    env.finish()


@cocotb.test()
async def poison_survives_single_device_fault(dut):
    """A poisoned line read beside a constant single-device fault returns SLVERR and stays poisoned."""
    bench = await start(dut, "err_poison_fault")
    env = bench.env
    rng = random.Random(seed(2201))
    line = line_at(env, subch=0, rank=1, bg=2, bank=3, row=2345, col=17)
    address = line * LINE
    burst_lines = [line - 1, line, line + 1, line + 2]
    for neighbour in burst_lines:
        if neighbour != line:
            bench.preload(neighbour, random_bytes(rng, LINE))
    bench.preload(line, random_bytes(rng, LINE), SOURCE_RMW)
    bench.read_fault(line, fault_mask(rng, [3, 6], "uncorrectable"))

    # Poison the line with a partial write whose old data fails twice
    env.log.info("partial write over an uncorrectable line")
    await env.write(1, address + 16, random_bytes(rng, 8), awid=2)
    await bench.settle()
    bench.observer.check()
    sub, key = bench.memory(line)
    sub.read_faults.pop(key)
    poisoned = sub.memory.get(key, 0)
    if ecc.decode_burst(poison_free(poisoned))[1] != ecc.CLEAN:
        env.scoreboard.error("the write after the failed RMW does not carry the poison pattern")
    bench.fail(line)
    bench.observer.tag(line, SOURCE_READ)
    place = env.device_key(line)

    # Read a burst around the line with one faulty device at a time
    for device, value in ((8, 0x01), (0, 0x11)):
        env.log.info("device %d of sub-channel %d rank %d adds %#04x to every codeword", device, place[0],
                     key[0], value)
        writes = len(bench.observer.writes_after(place, -1))
        sub.set_device_fault(key[0], device, "symbol", value)
        await env.read(2, burst_lines[0] * LINE, len(burst_lines) * LINE, arid=5)
        await bench.settle()
        sub.clear_device_faults()
        if len(bench.observer.writes_after(place, -1)) != writes:
            env.scoreboard.error(f"the poisoned line was written after its read with device {device} faulty")
        if sub.memory.get(key, 0) != poisoned:
            env.scoreboard.error(f"the stored poisoned line changed after its read with device {device} faulty")
        await bench.check_all()
    if ecc.decode_burst(poison_free(sub.memory.get(key, 0)))[1] != ecc.CLEAN:
        env.scoreboard.error("the line lost its poison pattern")
    env.finish()


@cocotb.test()
async def retirement_by_count(dut):
    """A device localized MARK_COUNT times is marked and retired; later lines decode with erasure."""
    bench = await start(dut, "err_retire_count", mark_count=4, auto_retire=True)
    env = bench.env
    rng = random.Random(seed(1501))
    await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", DEV_RETIRED=1))
    lines = [line_at(env, subch=1, rank=1, bg=k % 8, bank=k % 4, row=50 + k, col=k) for k in range(10)]
    neighbours = [line_at(env, subch=0, rank=1, bg=1, bank=1, row=50, col=k) for k in range(2)]
    neighbours += [line_at(env, subch=1, rank=0, bg=1, bank=1, row=50, col=k) for k in range(2)]
    for line in lines + neighbours:
        bench.preload(line, random_bytes(rng, LINE))
    env.phy.dimm.subch[1].set_device_fault(1, 6, "flip", 0x9)

    # Read one line at a time so the retirement point is clear of lines in flight
    for index, line in enumerate(lines):
        await env.read(index % 4, line * LINE, LINE, arid=1)
        await env.cycles(20)
        if index == 3:
            await bench.settle()
            await env.cycles(2)
            if int(dut.irq.value) != 1:
                env.scoreboard.error("irq low after the fourth localized line with DEV_RETIRED enabled")
    for line in neighbours:
        await env.read(0, line * LINE, LINE, arid=2)
    await bench.check_all()
    slot = bench.model.slots[(1, 1)]
    if not (slot.retired and slot.device == 6):
        env.scoreboard.error("the model did not retire device 6 of sub-channel B rank 1")
    written = sum(1 for _, _, _, _, outcome in bench.observer.outcomes if outcome.write_back)
    env.log.info("%d of %d lines written back before retirement", written, len(lines))
    if written != 4:
        env.scoreboard.error(f"{written} write-backs, expected the 4 lines before retirement")
    await env.cycles(2)
    if int(dut.irq.value) != 0:
        env.scoreboard.error("irq still high after INT_STATUS was cleared")
    env.phy.dimm.subch[1].clear_device_faults()
    env.finish()


@cocotb.test()
async def retirement_by_software(dut):
    """RETIRE switches a rank to erasure decoding; a second retirement is refused."""
    bench = await start(dut, "err_retire_sw", mark_count=0)
    env = bench.env
    rng = random.Random(seed(1601))
    lines = [line_at(env, subch=0, rank=0, bg=k, bank=2, row=900, col=k) for k in range(8)]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))
    env.phy.dimm.subch[0].set_device_fault(0, 2, "flip", 0x6)
    for line in lines[:3]:
        await env.read(1, line * LINE, LINE, arid=0)
    await bench.settle()

    # Retire device 2, then read the rest
    value = await retire(bench, 0, 0, 2)
    readback = await env.read_reg("RETIRE")
    if readback != value:
        env.scoreboard.error(f"RETIRE reads {readback:#x} after writing {value:#x}")
    for line in lines[3:]:
        await env.read(2, line * LINE, LINE, arid=0)

    # Refused writes: a slot with a retired device, and a device above 9
    await retire(bench, 0, 0, 5, expect_error=True)
    await env.write_reg("RETIRE", env.regmap.pack("RETIRE", SUBCH=1, RANK=1, DEVICE=12), expect_error=True)
    readback = await env.read_reg("RETIRE")
    if readback != value:
        env.scoreboard.error(f"RETIRE reads {readback:#x} after refused writes, expected {value:#x}")
    await bench.check_all()
    written = sum(1 for _, _, _, _, outcome in bench.observer.outcomes if outcome.write_back)
    if written != 3:
        env.scoreboard.error(f"{written} write-backs, expected the 3 lines read before retirement")
    env.phy.dimm.subch[0].clear_device_faults()
    env.finish()


@cocotb.test()
async def second_device_after_retirement_is_uncorrectable(dut):
    """With a dead device retired, a fault in any other device is SLVERR, never good data."""
    bench = await start(dut, "err_second", mark_count=0)
    env = bench.env
    rng = random.Random(seed(1701))
    await retire(bench, 1, 0, 4)
    env.phy.dimm.subch[1].set_device_fault(0, 4, "flip", 0xF)
    lines = [line_at(env, subch=1, rank=0, bg=k % 8, bank=k % 4, row=4000 + k, col=3 * k) for k in range(12)]
    for index, line in enumerate(lines):
        bench.preload(line, random_bytes(rng, LINE))
        if index % 3:
            other = rng.choice([d for d in range(10) if d != 4])
            codewords = sorted(rng.sample(range(8), rng.randint(1, 8)))
            bench.corrupt(line, fault_mask(rng, [other], "corrected", codewords))
            bench.fail(line)
    for index, line in enumerate(lines):
        await env.read(index % 4, line * LINE, LINE, arid=index % 3)
    await bench.check_all()
    env.phy.dimm.subch[1].clear_device_faults()
    env.finish()


@cocotb.test()
async def second_candidate_raises_interrupt_not_retired(dut):
    """A second device reaching the count on a slot with a retired device is a candidate only."""
    bench = await start(dut, "err_candidate", mark_count=3, auto_retire=True)
    env = bench.env
    rng = random.Random(seed(1801))
    await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", DEV_CANDIDATE=1))
    await retire(bench, 1, 1, 1)
    await bench.observer.check_interrupts()
    env.phy.dimm.subch[1].set_device_fault(1, 5, "flip", 0x3)
    lines = [line_at(env, subch=1, rank=1, bg=k, bank=0, row=10, col=k) for k in range(4)]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))
        bench.fail(line)
    for line in lines:
        await env.read(0, line * LINE, LINE, arid=1)
        await env.cycles(20)
    await bench.settle()
    await env.cycles(2)
    if int(dut.irq.value) != 1:
        env.scoreboard.error("irq low with DEV_CANDIDATE set and enabled")
    await bench.check_all()
    slot = bench.model.slots[(1, 1)]
    if not (slot.candidate and slot.candidate_device == 5 and slot.device == 1):
        env.scoreboard.error("the model did not make device 5 the candidate beside retired device 1")
    env.phy.dimm.subch[1].clear_device_faults()
    env.finish()


@cocotb.test()
async def device_count_stops_at_255(dut):
    """A device localized on more than 255 lines keeps a count of 255."""
    bench = await start(dut, "err_count_limit", mark_count=0)
    env = bench.env
    env.phy.dimm.subch[0].set_device_fault(0, 9, "flip", 0x5)
    base = 0x4_0000_0000
    for line in range(base // LINE, base // LINE + 9 * 64):
        bench.observer.tag(line, SOURCE_READ)
    for index in range(9):
        await env.read(index % 4, base + index * 4096, 4096, arid=index % 2)
    await bench.settle()
    count = bench.model.device_count(0, 0, 9)
    env.log.info("model count of device 9 on sub-channel A rank 0: %d", count)
    if count != 255:
        env.scoreboard.error(f"the run localized device 9 only {count} times, short of the limit")
    await bench.check_all(expect_overflow=True)
    env.phy.dimm.subch[0].clear_device_faults()
    env.finish()


@cocotb.test()
async def log_fields_and_overflow(dut):
    """Log entries of every source and verdict, field by field, then overflow, pop and clear."""
    bench = await start(dut, "err_log", mark_count=0)
    env = bench.env
    rng = random.Random(seed(1901))
    regmap = env.regmap

    # An empty log reads 0 and a pop does nothing
    await env.write_reg("LOG_STATUS", regmap.pack("LOG_STATUS", POP=1))
    for name in ("LOG_STATUS", "LOG_INFO", "LOG_LOC", "LOG_SYNDROME", "LOG_ADDR_LO", "LOG_ADDR_HI"):
        value = await env.read_reg(name)
        if value:
            env.scoreboard.error(f"{name} reads {value:#x} on an empty log")

    # Two-line bursts with both lines corrected, so both sub-channels log at about the same time
    for index in range(3):
        pair = line_at(env, subch=0, rank=index % 2, bg=index, bank=2, row=321 + index, col=5)
        for line in (pair, pair + 1):
            bench.preload(line, random_bytes(rng, LINE))
            bench.corrupt(line, fault_mask(rng, [rng.randrange(10)], "corrected"))
        await env.read(index, pair * LINE, 2 * LINE, arid=1)
    bench.observer.settle()
    edges = [[edge for edge, subch, _, _, _ in bench.observer.outcomes if subch == s] for s in (0, 1)]
    together = sorted(set(edges[0]) & set(edges[1]))
    env.log.info("lines of both sub-channels decoded at the same edge: %d pairs", len(together))
    if not together:
        env.scoreboard.error("no two lines of A and B arrived in one cycle, so the A-first order is not exercised")

    # Reads of corrected, re-read and failing lines, and RMW reads, spread over the DRAM
    plans = []
    for index in range(20):
        location = dict(subch=index % 2, rank=(index // 2) % 2, bg=rng.randrange(8), bank=rng.randrange(4),
                        row=rng.randrange(1 << 16), col=rng.randrange(128))
        line = line_at(env, **location)
        kind = ("corrected", "symbol", "retry", "fail", "rmw")[index % 5]
        plans.append((line, kind))
        bench.preload(line, random_bytes(rng, LINE), SOURCE_RMW if kind == "rmw" else SOURCE_READ)
        if kind == "corrected":
            bench.corrupt(line, fault_mask(rng, [rng.randrange(10)], "corrected"))
        elif kind == "symbol":
            bench.corrupt(line, fault_mask(rng, [rng.randrange(10)], "corrected", [rng.randrange(8)]))
        elif kind == "retry":
            bench.read_fault(line, fault_mask(rng, [0, 5], "uncorrectable"), transient=True)
        elif kind == "fail":
            bench.read_fault(line, fault_mask(rng, [3, 8], "uncorrectable", [rng.randrange(8)]))
            bench.fail(line)
        else:
            bench.corrupt(line, fault_mask(rng, [rng.randrange(10)], "corrected"))
    for index, (line, kind) in enumerate(plans):
        if kind == "rmw":
            await env.write(index % 4, line * LINE + 4, random_bytes(rng, 20), awid=2)
        else:
            await env.read(index % 4, line * LINE, LINE, arid=3)
        await env.cycles(10)
    await bench.settle()
    env.log.info("model log holds %d entries, overflow %s", len(bench.model.log), bench.model.overflow)
    await bench.check_all(expect_overflow=True)

    # The overflow flag clears by writing 1
    await env.write_reg("LOG_STATUS", regmap.pack("LOG_STATUS", OVERFLOW=1))
    status = await env.read_reg("LOG_STATUS")
    if status:
        env.scoreboard.error(f"LOG_STATUS {status:#x} after clearing the overflow of an empty log")
    env.finish()


@cocotb.test()
async def interrupt_enable_clear_and_irq(dut):
    """irq is the OR of enabled status bits; a status bit clears by writing 1."""
    bench = await start(dut, "err_irq")
    env = bench.env
    rng = random.Random(seed(2001))
    regmap = env.regmap
    line = line_at(env, subch=0, rank=1, bg=4, bank=3, row=11, col=12)
    bench.preload(line, random_bytes(rng, LINE))
    bench.corrupt(line, fault_mask(rng, [8], "corrected"))
    await env.read(0, line * LINE, LINE, arid=0)
    await bench.settle()

    async def expect(irq, what):
        await env.cycles(2)
        if int(dut.irq.value) != irq:
            env.scoreboard.error(f"irq {int(dut.irq.value)} {what}, expected {irq}")

    # Set but not enabled, enabled, enabled elsewhere, cleared
    await expect(0, "with CORR set and no bit enabled")
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", UNCORR=1, POISON=1))
    await expect(0, "with CORR set and only UNCORR and POISON enabled")
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", CORR=1))
    await expect(1, "with CORR set and enabled")
    await env.write_reg("INT_STATUS", regmap.pack("INT_STATUS", UNCORR=1))
    await expect(1, "after clearing a bit that was not set")
    seen = await bench.observer.check_interrupts()
    if not seen["CORR"]:
        env.scoreboard.error("INT_STATUS.CORR not set by a corrected line")
    await expect(0, "after clearing CORR")

    # An uncorrectable read sets UNCORR and POISON; each enable alone raises irq
    bad = line_at(env, subch=1, rank=0, bg=0, bank=0, row=12, col=13)
    bench.preload(bad, random_bytes(rng, LINE))
    bench.read_fault(bad, fault_mask(rng, [1, 2], "uncorrectable"))
    bench.fail(bad)
    await env.read(1, bad * LINE, LINE, arid=0)
    await bench.settle()
    for name in ERROR_INTERRUPTS:
        await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", **{name: 1}))
        await expect(int(name in bench.model.interrupts), f"with only INT_ENABLE.{name}")
    await env.write_reg("INT_ENABLE", regmap.pack("INT_ENABLE", POISON=1))
    await env.write_reg("INT_STATUS", regmap.pack("INT_STATUS", UNCORR=1))
    await expect(1, "with POISON still set after clearing UNCORR")
    bench.model.clear_interrupts(["UNCORR"])
    await bench.check_all()
    await expect(0, "after clearing every bit")
    env.finish()


@cocotb.test()
async def random_single_device_faults(dut):
    """Random traffic with single-device faults: every line read returns correct data with OKAY."""
    bench = await start(dut, "err_random", mark_count=8, auto_retire=True)
    env = bench.env
    rng = random.Random(seed(2101))
    dimm = env.phy.dimm
    faulty = {(s, r): rng.randrange(10) for s in range(2) for r in range(2)}
    env.log.info("faulty device per sub-channel and rank: %s", faulty)
    span = 1 << 16
    base = 0x3_0000_0000
    bench.observer.default_source = SOURCE_READ

    async def inject():
        # Plant transient, stored and whole-rank faults, one device per rank and sub-channel
        while not done:
            await env.cycles(rng.randrange(4, 12))
            line = (base + rng.randrange(span)) // LINE
            subch, key = env.device_key(line)
            device = faulty[(subch, key[0])]
            codewords = sorted(rng.sample(range(8), rng.randint(1, 8)))
            mask = fault_mask(rng, [device], "corrected", codewords)
            choice = rng.random()
            if choice < 0.5:
                dimm.subch[subch].add_line_fault(key, mask, transient=True)
            elif key in dimm.subch[subch].memory:
                dimm.subch[subch].corrupt_stored(key, mask)
            if env.now() > dead_from and not dimm.subch[subch].device_faults:
                env.log.info("device %d of sub-channel %d rank 0 fails at cycle %d", faulty[(subch, 0)], subch,
                             env.now())
                dimm.subch[subch].set_device_fault(0, faulty[(subch, 0)], "flip", rng.randrange(1, 16))

    done = False
    dead_from = env.now() + 1500
    injector = cocotb.start_soon(inject())
    mix = RandomMix(base=base, span=span, read_share=0.6, max_bytes=512, sizes=(2, 3, 4, 5), outstanding=8)
    first = seed(2110)
    tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(first + port), 60, mix)) for port in range(4)]
    for task in tasks:
        await task
    done = True
    await injector
    await bench.settle()
    for sub in dimm.subch:
        sub.clear_device_faults()
        sub.transient_faults.clear()
    verdicts = {}
    for _, _, _, _, outcome in bench.observer.outcomes:
        verdicts[outcome.final.verdict] = verdicts.get(outcome.final.verdict, 0) + 1
    erased = sum(1 for _, _, _, _, outcome in bench.observer.outcomes if outcome.final.erasure is not None)
    env.log.info("final verdicts of %d lines read: %s, %d decoded with erasure", len(bench.observer.outcomes),
                 verdicts, erased)
    if not erased:
        env.scoreboard.error("no line was decoded with erasure, so no device was retired in the run")
    if verdicts.get("uncorrectable") or bench.observer.waiting:
        env.scoreboard.error("a single-device fault was decoded uncorrectable")
    if not verdicts.get("corrected"):
        env.scoreboard.error("no line read was corrected, so the run injected nothing")
    for subch in range(2):
        value = await env.read_reg(f"ERRCNT{subch}_UNCORR")
        if value:
            env.scoreboard.error(f"ERRCNT{subch}_UNCORR is {value} after single-device faults only")
    env.finish()

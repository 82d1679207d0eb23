"""Error handling around retired devices: re-reads, poison, marks and candidates."""

import random

import cocotb

from mdc_tb import ecc
from mdc_tb.faults import LINE, fault_mask, line_at, retire, start
from mdc_tb.refmodel import SOURCE_READ, SOURCE_RMW
from mdc_tb.scoreboard import poison_free
from mdc_tb.traffic import random_bytes


async def read_one_by_one(env, lines, port=0, arid=1, gap=20):
    for line in lines:
        await env.read(port, line * LINE, LINE, arid=arid)
        await env.cycles(gap)


@cocotb.test()
async def reread_corrected_only_at_retired_device(dut):
    """A re-read that erasure decoding corrects only at the retired device."""
    bench = await start(dut, "err_reread_erased", mark_count=0)
    env = bench.env
    rng = random.Random(5101)
    dimm = env.phy.dimm

    # Retire device 6 of sub-channel A rank 1 and make it fail on every read
    await retire(bench, 0, 1, 6)
    dimm.subch[0].set_device_fault(1, 6, "flip", 0x9)

    # First reads also see a one-off error at another device, so only the re-read decodes
    lines = [line_at(env, subch=0, rank=1, bg=k, bank=1, row=510, col=3 * k) for k in range(4)]
    for index, line in enumerate(lines):
        bench.preload(line, random_bytes(rng, LINE))
        other = (2, 9, 0, 7)[index]
        codewords = sorted(rng.sample(range(8), rng.randint(1, 8)))
        bench.read_fault(line, fault_mask(rng, [other], "corrected", codewords), transient=True)

    # A line of the same rank with no other error is decoded once and left alone
    quiet = line_at(env, subch=0, rank=1, bg=5, bank=3, row=511, col=9)
    bench.preload(quiet, random_bytes(rng, LINE))
    env.log.info("reading %d lines that need a re-read and one that does not", len(lines))
    await read_one_by_one(env, lines + [quiet])
    await env.read(1, lines[0] * LINE, LINE, arid=2)
    await bench.settle()
    dimm.subch[0].clear_device_faults()

    # Nothing is written back, and each re-read line is logged and counted once
    outcomes = [outcome for _, _, _, _, outcome in bench.observer.outcomes]
    retried = [outcome for outcome in outcomes if outcome.retried]
    env.log.info("%d lines decoded, %d re-read, final verdicts %s", len(outcomes), len(retried),
                 sorted({outcome.final.verdict for outcome in outcomes}))
    if len(retried) != len(lines):
        env.scoreboard.error(f"{len(retried)} lines re-read in the model, expected {len(lines)}")
    if any(outcome.write_back for outcome in outcomes):
        env.scoreboard.error("the model writes back a line corrected only at the retired device")
    for line in lines + [quiet]:
        place = env.device_key(line)
        written = bench.observer.writes_after(place, 0)
        if written:
            env.scoreboard.error(f"line {line * LINE:#x}: WR at tCK {written[0][0]}, expected no write-back")
        reads = [t for t, kind, _ in bench.observer.history[place] if kind == "RD"]
        expected = 3 if line == lines[0] else (1 if line == quiet else 2)
        if len(reads) != expected:
            env.scoreboard.error(f"line {line * LINE:#x}: {len(reads)} reads, expected {expected}")

    # Each entry shows VERDICT 0, RETRIED 1 and the retired device with its syndromes
    for outcome in retried:
        entry = outcome.entry
        if entry is None or (entry.verdict, entry.retried, entry.localized, entry.device) != (0, True, True, 6) \
                or not (entry.s1 and entry.s2):
            env.scoreboard.error(f"the model logs a re-read corrected only at retired device 6 as {entry}")
    counters = bench.model.counters[0]
    env.log.info("model counters of sub-channel A: %s", counters)
    if (counters["RETRY_GOOD"], counters["CORRECTED"], counters["UNCORR"]) != (len(lines), 0, 0):
        env.scoreboard.error(f"model counters {counters}, expected RETRY_GOOD {len(lines)} and nothing else")
    await bench.check_all()
    env.finish()


@cocotb.test()
async def poisoned_line_under_erasure_decoding(dut):
    """A poisoned line stays uncorrectable when its rank decodes with erasure and the retired device fails."""
    bench = await start(dut, "err_poison_erased", mark_count=0)
    env = bench.env
    rng = random.Random(5201)
    dimm = env.phy.dimm

    # Poison one line in each rank of sub-channel B with a partial write over a failing line
    poisoned = []
    for rank, devices in ((0, [1, 5]), (1, [3, 8])):
        line = line_at(env, subch=1, rank=rank, bg=4, bank=2, row=1500 + rank, col=33)
        bench.preload(line, random_bytes(rng, LINE), SOURCE_RMW)
        bench.read_fault(line, fault_mask(rng, devices, "uncorrectable"))
        await env.write(rank, line * LINE + 24, random_bytes(rng, 16), awid=1)
        poisoned.append(line)
    await bench.settle()
    bench.observer.check()
    stored = {}
    for line in poisoned:
        sub, key = bench.memory(line)
        sub.read_faults.pop(key)
        stored[line] = sub.memory.get(key, 0)
        if ecc.decode_burst(poison_free(stored[line]))[1] != ecc.CLEAN:
            env.scoreboard.error(f"line {line * LINE:#x}: the write after the failed RMW is not poisoned")
        bench.fail(line)
        bench.observer.tag(line, SOURCE_READ)

    # Retire a check device in rank 0 and a data device in rank 1, each failing on every read
    for rank, device in ((0, 8), (1, 2)):
        await retire(bench, 1, rank, device)
        dimm.subch[1].set_device_fault(rank, device, "flip", 0x6)
    env.log.info("reading the poisoned lines with the retired devices failing")
    for port, line in enumerate(poisoned):
        await env.read(port, line * LINE, LINE, arid=3)
    await bench.settle()
    dimm.subch[1].clear_device_faults()

    # Both lines return SLVERR, are never written, and keep their poison
    for line in poisoned:
        sub, key = bench.memory(line)
        if sub.memory.get(key, 0) != stored[line]:
            env.scoreboard.error(f"line {line * LINE:#x}: the poisoned line was written by its read")
    await bench.check_all()
    env.finish()


@cocotb.test()
async def marked_device_retired_by_software(dut):
    """A device marked by its count is replaced or retired by a RETIRE write."""
    bench = await start(dut, "err_mark_replace", mark_count=3, auto_retire=False)
    env = bench.env
    rng = random.Random(5301)
    dimm = env.phy.dimm
    await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", DEV_MARKED=1))

    # Mark device 2 of A rank 1 and device 4 of B rank 1, with no retirement
    faults = {0: 2, 1: 4}
    lines = {subch: [line_at(env, subch=subch, rank=1, bg=k, bank=0, row=620 + subch, col=k) for k in range(8)]
             for subch in (0, 1)}
    for subch, device in faults.items():
        dimm.subch[subch].set_device_fault(1, device, "flip", 0x5)
        for line in lines[subch]:
            bench.preload(line, random_bytes(rng, LINE))
    for subch in (0, 1):
        await read_one_by_one(env, lines[subch][:4], port=subch)
    await bench.settle()
    await env.cycles(4)
    if int(dut.irq.value) != 1:
        env.scoreboard.error("irq low with DEV_MARKED set and enabled")
    await bench.check_all()

    # Retire the marked device of A, and another device in place of the marked one of B
    await retire(bench, 0, 1, 2)
    await retire(bench, 1, 1, 7)
    for line in lines[1][4:]:
        bench.fail(line)
    for subch in (0, 1):
        await read_one_by_one(env, lines[subch][4:], port=2 + subch)
    await bench.settle()
    for subch in (0, 1):
        dimm.subch[subch].clear_device_faults()
    written = {subch: sum(1 for _, s, _, _, o in bench.observer.outcomes if s == subch and o.write_back)
               for subch in (0, 1)}
    env.log.info("write-backs per sub-channel: %s", written)
    if written != {0: 4, 1: 4}:
        env.scoreboard.error(f"write-backs {written}, expected 4 per sub-channel, all before the retirements")
    await bench.check_all()
    env.finish()


@cocotb.test()
async def latest_candidate_wins(dut):
    """Two more devices reach the mark count beside a retired one; the later is the candidate."""
    bench = await start(dut, "err_candidates", mark_count=2, auto_retire=True)
    env = bench.env
    rng = random.Random(5401)
    sub = env.phy.dimm.subch[0]
    await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", DEV_CANDIDATE=1))

    # Device 3 of A rank 0 is retired by its count
    lines = [line_at(env, subch=0, rank=0, bg=k % 8, bank=k // 8, row=730, col=k) for k in range(12)]
    for line in lines:
        bench.preload(line, random_bytes(rng, LINE))
    sub.set_device_fault(0, 3, "flip", 0x7)
    await read_one_by_one(env, lines[:4])
    sub.clear_device_faults()
    await bench.check_all()

    # Device 5, then device 0, reach the count and each becomes the candidate
    for device, chunk in ((5, lines[4:8]), (0, lines[8:12])):
        env.log.info("device %d fails on every read", device)
        sub.set_device_fault(0, device, "flip", 0xC)
        for line in chunk:
            bench.fail(line)
        await read_one_by_one(env, chunk, port=1)
        await bench.settle()
        sub.clear_device_faults()
        slot = bench.model.slots[(0, 0)]
        env.log.info("model slot: device %d retired %s, candidate %s device %d", slot.device, slot.retired,
                     slot.candidate, slot.candidate_device)
        if not (slot.retired and slot.device == 3 and slot.candidate and slot.candidate_device == device):
            env.scoreboard.error(f"the model does not hold device {device} as candidate beside retired device 3")
        await env.cycles(4)
        if int(dut.irq.value) != 1:
            env.scoreboard.error(f"irq low after device {device} became the candidate")
        await bench.check_all()
    env.finish()

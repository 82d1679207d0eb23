"""Patrol scrub: full walks, rate, promotion, and retirement while scrub reads are in flight."""

import random

import cocotb

from mdc_tb.faults import LINE, fault_mask, line_at, retire, start
from mdc_tb.scrub import NUM_BG, NUM_COL, NUM_BANK, Walk, set_rate, small_geometry, traffic, walks
from mdc_tb.traffic import random_bytes


@cocotb.test()
async def full_walk_finds_planted_faults_beside_traffic(dut):
    """A full walk at the programmed rate writes back a fault planted in every bank of both sub-channels."""
    bench = await start(dut, "scrub_walk", mark_count=0, registers=small_geometry())
    env = bench.env
    rng = random.Random(3101)
    walk = Walk(bench, rng)

    # Plant one corrected fault per bank, and at both ends of the walk
    planted = []
    for subch in range(2):
        places = [(0, rng.randrange(NUM_BG), bank, 0, rng.randrange(NUM_COL)) for bank in range(NUM_BANK)]
        places += [walk.keys[0], walk.keys[-1]]
        for key in dict.fromkeys(places):
            mask = fault_mask(rng, [rng.randrange(10)], "corrected", sorted(rng.sample(range(8), rng.randint(1, 8))))
            env.phy.dimm.subch[subch].corrupt_stored(key, mask)
            planted.append((subch, key))
    env.log.info("planted %d corrected faults", len(planted))

    # Add a fault gone before the re-read on each sub-channel, and one that stays, late in the walk
    retried = [(subch, walk.keys[100 + 17 * subch]) for subch in range(2)]
    failing = (1, walk.keys[-5])
    for subch, key in retried:
        env.phy.dimm.subch[subch].add_line_fault(key, fault_mask(rng, [2, 7], "uncorrectable"), transient=True)
    env.phy.dimm.subch[1].add_line_fault(failing[1], fault_mask(rng, [0, 4], "uncorrectable"))
    assert not set(retried + [failing]) & set(planted)

    # Scrub beside four ports of traffic until both walks complete
    interval = 3
    lines = len(walk.keys)
    stop = []
    ports = [cocotb.start_soon(traffic(env, port, random.Random(3110 + port), stop)) for port in range(4)]
    start_cycle = await set_rate(env, interval)
    finished = None
    limit = lines * interval + 20000
    while env.now() - start_cycle < limit:
        await env.cycles(256)
        if min(await walks(env)) >= 1:
            finished = env.now() - start_cycle
            break
    stop.append(True)
    for port in ports:
        await port
    await set_rate(env, 0)
    await bench.settle()
    env.log.info("walk of %d lines per sub-channel done after %s cycles at interval %d", lines, finished, interval)
    if finished is None:
        env.scoreboard.error(f"SCRUB_WALKS did not count a walk of both sub-channels within {limit} cycles")

    # Every line read in the walk, at the programmed rate, and every planted fault written back
    for subch in range(2):
        walk.check_rate(subch, start_cycle, interval)
        unread = set(walk.keys) - {key for _, key in walk.reads(subch)}
        if unread:
            env.scoreboard.error(f"subch {subch}: {len(unread)} walk lines never read, such as {sorted(unread)[0]}")
    fixed = {(subch, key) for _, subch, key, _, outcome in bench.observer.outcomes if outcome.write_back}
    if fixed != set(planted):
        env.scoreboard.error(f"write-backs at {sorted(fixed - set(planted))[:3]} not planted, "
                             f"planted faults {sorted(set(planted) - fixed)[:3]} not written back")
    await bench.check_all()
    if bench.observer.writes_after(failing, 0):
        env.scoreboard.error(f"subch 1 {failing[1]}: a scrub line that stayed uncorrectable was written")
    env.phy.dimm.subch[1].read_faults.clear()
    walk.check_memory()
    for subch in range(2):
        env.log.info("subch %d: %d walk lines scrubbed", subch, walk.check_prefix(subch))
    env.finish()


@cocotb.test()
async def scrub_stop_keeps_position_and_clears_credits(dut):
    """INTERVAL 0 stops the walk where it is and drops the credits that traffic held back."""
    bench = await start(dut, "scrub_stop", mark_count=0, registers=small_geometry(folds=False))
    env = bench.env
    rng = random.Random(3601)
    walk = Walk(bench, rng)
    interval = 4

    # Hold the scrubber back with traffic so that it owes credits, then stop it
    stop = []
    ports = [cocotb.start_soon(traffic(env, port, random.Random(3610 + port), stop, outstanding=24))
             for port in range(4)]
    await env.cycles(300)
    await set_rate(env, interval, promote=0)
    await env.cycles(1500)
    await set_rate(env, 0)
    stop.append(True)
    for port in ports:
        await port
    await bench.settle()
    before = [len(walk.reads(subch)) for subch in range(2)]
    env.log.info("scrub reads while held back: %s", before)

    # Restart without traffic: the rate counts from the restart, and the walk goes on
    mark = 4 * env.now()
    restart = await set_rate(env, interval, promote=0)
    await env.cycles(800)
    await set_rate(env, 0)
    await bench.settle()
    for subch in range(2):
        walk.check_rate(subch, restart, interval, after=mark)
        after = len(walk.reads(subch, after=mark))
        env.log.info("subch %d: %d scrub reads in 800 cycles after the restart", subch, after)
        if after < 800 // interval - 8:
            env.scoreboard.error(f"subch {subch}: only {after} scrub reads in 800 idle cycles at interval {interval}")
        walk.check_prefix(subch)
    await bench.check_all()
    env.finish()


@cocotb.test()
async def scrub_promotion_under_saturating_traffic(dut):
    """Saturating traffic holds the scrubber back until it is promoted at PROMOTE credits."""
    bench = await start(dut, "scrub_promote", mark_count=0, registers=small_geometry(folds=False))
    env = bench.env
    rng = random.Random(3201)
    walk = Walk(bench, rng)
    interval = 8
    promote = 4

    # Without promotion the scrubber falls behind
    stop = []
    ports = [cocotb.start_soon(traffic(env, port, random.Random(3210 + port), stop, outstanding=24))
             for port in range(4)]
    await env.cycles(300)
    start_cycle = await set_rate(env, interval, promote=0)
    await env.cycles(1500)
    held = len(walk.reads(0)) + len(walk.reads(1))
    owed = 2 * ((env.now() - start_cycle) // interval)
    env.log.info("without promotion: %d scrub reads of %d credits", held, owed)
    if held > owed - 2 * (promote + 2):
        env.scoreboard.error(f"traffic does not hold the scrubber back ({held} reads of {owed} credits), "
                             "so promotion is not exercised")

    # With promotion it keeps within PROMOTE credits of its rate
    await env.write_reg("SCRUB_CTRL", env.regmap.pack("SCRUB_CTRL", INTERVAL=interval, PROMOTE=promote))
    await env.cycles(2000)
    end_cycle = env.now()
    for subch in range(2):
        issued = len(walk.reads(subch))
        owed = (end_cycle - start_cycle - 300) // interval - promote
        env.log.info("subch %d: %d scrub reads by cycle %d, at least %d owed", subch, issued, end_cycle, owed)
        if issued < owed:
            env.scoreboard.error(f"subch {subch}: {issued} scrub reads after promotion, expected at least {owed}")
        walk.check_rate(subch, start_cycle, interval)
    stop.append(True)
    for port in ports:
        await port
    await set_rate(env, 0)
    await bench.check_all()

    # Lines admitted before the stop are read by now, so the walk has no gap
    for subch in range(2):
        walk.check_prefix(subch)
    env.finish()


@cocotb.test()
async def scrub_meets_port_writes_on_its_lines(dut):
    """Port writes to lines the scrubber is correcting are never overwritten by a write-back."""
    bench = await start(dut, "scrub_meet", mark_count=0, registers=small_geometry(folds=False))
    env = bench.env
    rng = random.Random(3501)
    walk = Walk(bench, rng)
    targets = []
    for index in range(48):
        rank, bg, bank, row, col = walk.keys[rng.randrange(256)]
        subch = rng.randrange(2)
        line = line_at(env, subch=subch, rank=rank, bg=bg, bank=bank, row=row, col=col)
        if line in targets:
            continue
        targets.append(line)
        _, key = env.device_key(line)
        env.phy.dimm.subch[subch].corrupt_stored(key, fault_mask(rng, [rng.randrange(10)], "corrected"))

    # Write every target once while the scrubber passes over them
    start_cycle = await set_rate(env, 1)
    for line in targets:
        await env.cycles(rng.randrange(0, 12))
        env.masters[rng.randrange(4)].init_write(line * LINE, random_bytes(rng, LINE), awid=3)
    await env.cycles(400)
    await set_rate(env, 0)
    await bench.settle()
    for line in targets:
        await env.read(0, line * LINE, LINE, arid=4)
    await bench.check_all(expect_overflow=None)
    env.check_device_contents(targets)
    for subch in range(2):
        walk.check_rate(subch, start_cycle, 1)
    env.finish()


async def scrub_with_retirement(dut, name, software):
    """Scrub a rank whose device 3 of sub-channel A is dead, and retire it in mid-walk."""
    bench = await start(dut, name, mark_count=0 if software else 8, auto_retire=not software,
                        registers=small_geometry(folds=False))
    env = bench.env
    rng = random.Random(3301 if software else 3401)
    walk = Walk(bench, rng)
    env.phy.dimm.subch[0].set_device_fault(0, 3, "flip", 0xB)
    interval = 4 if software else 2
    start_cycle = await set_rate(env, interval)
    if software:
        await env.cycles(600 + rng.randrange(8))
        await retire(bench, 0, 0, 3)
        env.log.info("device 3 retired by software at cycle %d", env.now())
    await env.cycles(1200)
    await set_rate(env, 0)
    await bench.settle()

    # Each line decoded in one mode: corrected and written back before, clean after
    normal = [o for _, s, _, _, o in bench.observer.outcomes if s == 0 and o.final.erasure is None]
    erased = [o for _, s, _, _, o in bench.observer.outcomes if s == 0 and o.final.erasure is not None]
    env.log.info("sub-channel A: %d lines decoded normally, %d with erasure", len(normal), len(erased))
    if not normal or not erased:
        env.scoreboard.error("the retirement did not fall inside the scrub walk")
    slot = bench.model.slots[(0, 0)]
    if not (slot.retired and slot.device == 3):
        env.scoreboard.error("the model did not retire device 3 of sub-channel A rank 0")
    writes = sum(len(bench.observer.writes_after((0, key), 0)) for key in walk.keys)
    expected = sum(1 for o in normal if o.write_back)
    if writes != expected:
        env.scoreboard.error(f"{writes} writes to sub-channel A walk lines, expected {expected} write-backs")
    for subch in range(2):
        read = walk.check_prefix(subch)
        walk.check_rate(subch, start_cycle, interval)
        env.log.info("subch %d: first %d walk lines scrubbed", subch, read)
    await bench.check_all(expect_overflow=None)
    env.phy.dimm.subch[0].clear_device_faults()
    walk.check_memory()
    env.finish()


@cocotb.test()
async def device_retired_by_software_while_scrub_in_flight(dut):
    """RETIRE written while scrub reads of its rank are in flight."""
    await scrub_with_retirement(dut, "scrub_retire_sw", software=True)


@cocotb.test()
async def device_retired_by_count_while_scrub_in_flight(dut):
    """A device reaches MARK_COUNT and is retired while later scrub reads of its rank are in flight."""
    await scrub_with_retirement(dut, "scrub_retire_count", software=False)


"""Directed cases of the starved-request rules, one for each checker finding."""

import random

import cocotb

from mdc_tb.commands import line_address
from mdc_tb.env import Env
from mdc_tb.starvation import StarvationCheck
from mdc_tb.traffic import Outstanding, random_bytes

LINE = 64
AGE_CAP = 512
OCC_CAP = 16
# Cycles for an ADMIT write to take effect, after which no port line enters the queue
HOLD_SLACK = 8
ADMIT_LIMIT = 400
# Cycles within which every held line is admitted once the cap is raised, at one line per cycle
ADMIT_SPREAD = 128
BANKS = 16


def bank_rows(index):
    """A line of row 40 + index and one of row 90 + index in bank group 0 to 3 of one of 16 banks."""
    where = {"subch": index % 2, "rank": (index // 2) % 2, "bg": (index // 4) % 4, "bank": index % 4}
    return line_address(row=40 + index, col=index, **where), line_address(row=90 + index, col=index, **where)


def registers(env):
    """Let a read batch run long and keep writes waiting while reads arrive."""
    regmap = env.regmap
    return {
        "BATCH": regmap.pack("BATCH", WR_HIGH=64, WR_LOW=0, BATCH_MIN=1),
        "BATCH_LIMIT": regmap.pack("BATCH_LIMIT", RD_MAX=255, WR_MAX=16, CYCLES_MAX=4095),
    }


async def read_stream(env, port, rng, stop):
    """Keep reads of bank groups 4 to 7 waiting, so that the read batch holds the queued writes."""
    window = Outstanding(12)
    master = env.masters[port]
    while not stop["now"]:
        await window.admit()
        address = line_address(subch=rng.randrange(2), rank=rng.randrange(2), bg=4 + rng.randrange(4),
                               bank=rng.randrange(4), row=rng.randrange(1 << 10), col=rng.randrange(128))
        window.add(master.init_read(address, LINE, arid=2))
    await window.finish()


async def wait_admitted(env, writes):
    """Wait for the B of every write, which shows that it was admitted."""
    deadline = env.now() + ADMIT_LIMIT
    while not all(write.is_set() for write in writes) and env.now() < deadline:
        await env.cycles(1)
    if not all(write.is_set() for write in writes):
        env.scoreboard.error(f"{len(writes)} writes were not all admitted within {ADMIT_LIMIT} cycles")
    return env.now()


async def queue_and_stop(env, check, rng, first, rest):
    """Queue the first writes one at a time, then the rest, behind a read batch, stop, and hold admission."""
    regmap = env.regmap
    stop = {"now": False}
    streams = [cocotb.start_soon(read_stream(env, port, random.Random(rng.random()), stop)) for port in range(4)]
    await env.cycles(100)
    writes = []
    admitted = {}
    for index, address in enumerate(first):
        writes.append(env.masters[index % 4].init_write(address, random_bytes(rng, LINE), awid=0))
        admitted[address] = await wait_admitted(env, writes)
    writes += [env.masters[index % 4].init_write(address, random_bytes(rng, LINE), awid=0)
               for index, address in enumerate(rest)]
    last = await wait_admitted(env, writes)
    admitted.update({address: last for address in rest})

    # Stop at once, then hold admission
    stop["now"] = True
    await env.stop_scheduling()
    await env.write_reg("ADMIT", regmap.pack("ADMIT", OCC_CAP=0))
    held = env.now() + HOLD_SLACK
    await env.cycles(HOLD_SLACK)
    env.log.info("writes admitted by cycle %d, stopped and admission held from cycle %d", last, held)

    # Bound the admission of every request so far
    queued = {*first, *rest}
    for entry in check.entries:
        if entry.address in queued:
            entry.latest = admitted[entry.address]
        else:
            # A stream read may still have been at its port
            entry.latest = held + 2 * AGE_CAP
    served = sum(entry.served is not None for entry in check.entries if entry.address in queued)
    env.log.info("%d of the %d queued writes issued before the stop", served, len(queued))
    return streams, writes, held


async def admit_and_resume(env, check, held):
    """Let the queued writes and the held lines pass the cap, then admit them and resume.

    The held lines are admitted in the first class, so each is starved from its admission. The
    first can be admitted in the cycle after the cap is raised, and all of them within
    ADMIT_SPREAD cycles.
    """
    regmap = env.regmap
    await env.cycles(2 * AGE_CAP)
    admit_cycle = env.now()
    for entry in check.entries:
        if entry.accepted >= held:
            entry.accepted = admit_cycle - AGE_CAP - 1
            entry.latest = admit_cycle + ADMIT_SPREAD - AGE_CAP - 1
    await env.write_reg("ADMIT", regmap.pack("ADMIT", OCC_CAP=OCC_CAP))
    await env.resume_scheduling()
    env.log.info("admission opened at cycle %d and scheduling resumed at cycle %d", admit_cycle, env.now())
    return admit_cycle


async def finish(env, check, events, streams):
    for event in events:
        await event.wait()
    for stream in streams:
        await stream
    await env.drain()
    check.report(env.scoreboard)
    env.finish()


@cocotb.test()
async def line_admitted_past_cap_is_starved(dut):
    """A line that waited past the age cap at its port is starved from its admission, beside starved writes."""
    env = Env(dut, "admitted_past_cap")
    await env.bring_up(registers=registers(env))
    check = StarvationCheck(env, AGE_CAP, all_bank_closes=False)
    rng = random.Random(8101)
    pairs = [bank_rows(index) for index in range(BANKS)]
    streams, writes, held = await queue_and_stop(env, check, rng, [pairs[0][0]], [old for old, _ in pairs[1:]])

    # Offer a line of another row in every bank of a queued write
    late = []
    for index, (_, other) in enumerate(pairs):
        if index % 2:
            late.append(env.masters[index % 4].init_read(other, LINE, arid=1))
        else:
            late.append(env.masters[index % 4].init_write(other, random_bytes(rng, LINE), awid=1))

    # Every held line and every queued write is starved, so each may take a bank from the others
    await admit_and_resume(env, check, held)
    await finish(env, check, writes + late, streams)


@cocotb.test()
async def oldest_starved_write_keeps_its_row(dut):
    """The oldest starved write keeps its open row against starved reads of another row of its bank."""
    env = Env(dut, "oldest_keeps_row")
    await env.bring_up(registers=registers(env))
    check = StarvationCheck(env, AGE_CAP, all_bank_closes=False, oldest_rule=True)
    rng = random.Random(8201)
    pairs = [bank_rows(index) for index in range(BANKS)]

    # Queue the other writes together, so that only the checker bound in the sub-channel knows their order
    streams, writes, held = await queue_and_stop(env, check, rng, [pairs[0][0]], [old for old, _ in pairs[1:]])

    # Offer a read of another row in every bank, each followed by a write to its line from the same port
    late = []
    for index, (_, other) in enumerate(pairs):
        master = env.masters[index % 4]
        late.append(master.init_read(other, LINE, arid=1))
        late.append(master.init_write(other, random_bytes(rng, LINE), awid=1))

    # Only the oldest write keeps its row against the starved reads
    await admit_and_resume(env, check, held)
    await finish(env, check, writes + late, streams)

"""Firewall commit, secure registers, reset default and locks."""

import random

import cocotb

from mdc_tb.env import PROT_NONSECURE, PROT_SECURE, Env, TestbenchError
from mdc_tb.refmodel import BURST_INCR
from mdc_tb.firewall import (
    MAPPING_NAME,
    NS_RD,
    NS_WR,
    S_RD,
    S_WR,
    check_state,
    commit,
    program_window,
    read_settled,
    set_default,
)
from mdc_tb.traffic import RandomMix, random_bytes, random_traffic

LINE = 64
PAGE = 4096
ALL = S_RD | S_WR | NS_RD | NS_WR
SECURE_ONLY_DEFAULTS = 0x3333


async def started(dut, name):
    env = Env(dut, name)
    await env.bring_up()
    return env


def expect(env, condition, text):
    if not condition:
        env.scoreboard.error(text)


async def wait_for(env, predicate, what, limit=4000):
    for _ in range(limit // 4):
        if predicate():
            return
        await env.cycles(4)
    raise TestbenchError(f"{what} did not happen within {limit} cycles")


async def hold_reads(env, where):
    if where == "staging":
        await env.write_reg("ADMIT", env.regmap.pack("ADMIT", OCC_CAP=0))
    else:
        await env.stop_scheduling()


async def release_reads(env, where):
    if where == "staging":
        await env.write_reg("ADMIT", env.regmap["ADMIT"].reset)
    else:
        await env.resume_scheduling()


async def held_across_commit(dut, name, where):
    env = await started(dut, name)
    rng = random.Random(4201)
    port = 1
    page = 0x30100
    address = page * PAGE
    old = random_bytes(rng, 2 * LINE)
    await env.write(port, address, old, awid=1)

    # Hold a read and a write without its beats
    env.log.info("holding a read in the %s and sending an AW without W beats", where)
    await hold_reads(env, where)
    board = env.scoreboard.ports[port]
    read_task = cocotb.start_soon(env.read(port, address, LINE, arid=2))
    await env.send_aw(port, address + LINE, 1, awid=3)
    await wait_for(env, lambda: board.reads and board.writes, "the AR and AW handshakes")
    await env.cycles(8)

    # Take the page away from non-secure software on every port
    env.log.info("committing a secure-only window over the page")
    for owner in range(4):
        await program_window(env, owner, 0, page, page, S_RD | S_WR)
    await commit(env)
    settled = await read_settled(env)
    expect(env, not settled >> port & 1, f"SETTLED {settled:#x} shows port {port} settled with two bursts held")
    expect(env, not read_task.done(), f"the read was not held in the {where} over the commit")
    refused_task = cocotb.start_soon(env.read(port, address, LINE, arid=4))

    # Let the read finish, then the write
    await release_reads(env, where)
    result = await read_task
    expect(env, result.data == old[:LINE], "the read held across the commit did not return the old data")
    await refused_task
    settled = await read_settled(env)
    expect(env, not settled >> port & 1, f"SETTLED {settled:#x} shows port {port} settled before the write's B")
    env.log.info("sending the held W beats")
    await env.send_w(port, [(rng.getrandbits(256), (1 << 32) - 1) for _ in range(2)])
    for _ in range(200):
        if (await read_settled(env)) >> port & 1:
            break
    else:
        env.scoreboard.error(f"SETTLED bit {port} stayed 0 after both held bursts responded")
    await env.drain()

    # Give the page to secure software and check that non-secure access is refused
    env.log.info("writing the page from secure software and reading it from both sides")
    secret = random_bytes(rng, 2 * LINE)
    await env.write(0, address, secret, awid=5, prot=PROT_SECURE)
    seen = await env.read(port, address, 2 * LINE, arid=6)
    expect(env, seen.data == bytes(2 * LINE), "a non-secure read of the secure page returned data")
    await env.write(port, address, random_bytes(rng, LINE), awid=6)
    mine = await env.read(2, address, 2 * LINE, arid=7, prot=PROT_SECURE)
    expect(env, mine.data == secret, "the secure page does not hold what secure software wrote")
    await env.drain()
    await check_state(env)
    env.finish()


@cocotb.test()
async def commit_with_read_in_staging(dut):
    """An allowed read held in staging by an occupancy cap of 0 and an allowed write with held W beats."""
    await held_across_commit(dut, "held_in_staging", "staging")


@cocotb.test()
async def commit_with_read_in_stopped_queue(dut):
    """An allowed read held in the queue of a stopped scheduler and an allowed write with held W beats."""
    await held_across_commit(dut, "held_in_queue", "queue")


@cocotb.test()
async def settled_at_the_commit_edge(dut):
    """A read and a write whose address handshakes fall around a commit edge, held in flight over a status read."""
    env = await started(dut, "settled_edge")
    firewall = env.model.firewall
    receiver = env.masters[1].read_if.r_channel
    offsets = set()
    for delay in range(6):

        async def send():
            await env.cycles(delay)
            await env.raw_read(1, 0x30400000, 0, 5, BURST_INCR, prot=PROT_SECURE)
            await env.send_aw(2, 0x30401000, 0, prot=PROT_SECURE)

        # Hold the R beat and the W beat, so that both bursts stay in flight
        receiver.pause = True
        task = cocotb.start_soon(send())
        await commit(env)
        edge = firewall.commits[-1]
        await task
        await env.cycles(8)
        await read_settled(env)
        offsets.update(f.accepted - edge for f in firewall.in_flight())

        # Release both and read the status again
        receiver.pause = False
        await env.send_w(2, [(0x5A5A, 0xF)])
        await env.drain()
        await read_settled(env)
    env.log.info("held bursts handshaken at %s cycles from the commit edge", sorted(offsets))
    if not {0, 1} <= offsets:
        env.scoreboard.error(f"no held burst at the commit edge or the edge after it ({sorted(offsets)})")
    env.finish()


@cocotb.test()
async def refused_and_illegal_writes_held_over_commit(dut):
    """A refused and an illegal write whose W beats are held keep SETTLED at 0 until their error responses."""
    env = await started(dut, "held_errors")
    page = 0x30500
    await program_window(env, 3, 0, page, page, S_RD | S_WR)
    await commit(env)
    await env.send_aw(3, page * PAGE, 1, awid=1)
    await env.send_aw(0, page * PAGE, 1, burst=0, awid=2)
    await env.cycles(16)

    # Commit and check that both ports wait for their error responses
    await commit(env)
    settled = await read_settled(env)
    expect(env, settled & 0b1001 == 0, f"SETTLED {settled:#x} with a refused and an illegal write held")
    beats = [(index, (1 << 32) - 1) for index in range(2)]
    await env.send_w(3, beats)
    await env.send_w(0, beats)
    await env.drain()
    settled = await read_settled(env)
    expect(env, settled == 0xF, f"SETTLED {settled:#x} after both error responses")
    await check_state(env)
    env.finish()


@cocotb.test()
async def nonsecure_writes_to_secure_registers(dut):
    """Every secure register refuses a non-secure write and keeps its value, while reads stay open."""
    env = Env(dut, "secure_registers")
    await env.apply_reset()
    regmap = env.regmap
    secure = [reg for reg in regmap.registers.values() if reg.secure]
    env.log.info("writing %d secure registers from non-secure software", len(secure))

    # Drive PPROT on the pin, so that bits 0 and 2 vary and only bit 1 decides
    for index, reg in enumerate(secure):
        dut.pprot.value = (0b010, 0b111, 0b011, 0b110)[index % 4]
        before = await env.read_reg(reg.name)
        await env.write_reg(reg.name, (before ^ 0xFFFFFFFF) | 1, expect_error=True)
        dut.pprot.value = (0b000, 0b101)[index % 2]
        after = await env.read_reg(reg.name)
        if after != before:
            env.scoreboard.error(f"{reg.name} reads {after:#x} after a refused non-secure write, {before:#x} before")
    dut.pprot.value = 0

    # Check that a non-secure register still takes a non-secure write
    weights = regmap.pack("PORT_WEIGHT", W0=3, W1=5, W2=7, W3=9)
    await env.write_reg("PORT_WEIGHT", weights, secure=False)
    expect(env, await env.read_reg("PORT_WEIGHT", secure=False) == weights, "a non-secure PORT_WEIGHT write was lost")
    env.finish()


@cocotb.test()
async def nonsecure_remap_attempt(dut):
    """Non-secure software tries to stop the block, change the mapping and reach a secure page another way."""
    env = await started(dut, "remap_attempt")
    regmap = env.regmap
    rng = random.Random(4203)
    port = 2
    page = 0x30200
    address = page * PAGE
    await program_window(env, port, 0, page, page, S_RD | S_WR)
    await commit(env)
    secret = random_bytes(rng, LINE)
    await env.write(port, address, secret, awid=1, prot=PROT_SECURE)

    # Try each step of the remap from non-secure software
    env.log.info("non-secure writes to CTRL, the mapping and the firewall")
    before = {name: await env.read_reg(name) for name in ("CTRL", "GEOMETRY", "FOLD_BG0", "REGION0_CFG")}
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1), expect_error=True, secure=False)
    await env.write_reg("GEOMETRY", regmap.pack("GEOMETRY", TWO_RANKS=0), expect_error=True, secure=False)
    await env.write_reg("FOLD_BG0", 0x3F, expect_error=True, secure=False)
    await env.write_reg("REGION0_SIZE", 64, expect_error=True, secure=False)
    await env.write_reg("REGION0_CFG", regmap.pack("REGION0_CFG", ENABLE=1), expect_error=True, secure=False)
    await env.write_reg(f"WINDOW{8 * port}_CFG", 0, expect_error=True, secure=False)
    await env.write_reg(f"FWPORT{port}_DEFAULT", ALL, expect_error=True, secure=False)
    await env.write_reg("FW_CTRL", regmap.pack("FW_CTRL", COMMIT=1), expect_error=True, secure=False)
    for name, value in before.items():
        after = await env.read_reg(name, secure=False)
        expect(env, after == value, f"{name} reads {after:#x} after a refused non-secure write, {value:#x} before")
    status = await env.read_reg("STATUS")
    expect(env, regmap.get_field("STATUS", "RUNNING", status), "the block stopped after a non-secure CTRL write")

    # Read the page and its would-be alias without the second rank
    alias = address + env.model.capacity // 2
    seen = await env.read(port, address, LINE, arid=2)
    expect(env, seen.data == bytes(LINE), "the secure page reached non-secure software")
    seen = await env.read(port, alias, LINE, arid=3)
    expect(env, seen.data != secret, "the secure line reached non-secure software through another address")
    await env.drain()
    await check_state(env)
    env.finish()


@cocotb.test()
async def reset_with_secure_only_default(dut):
    """Reset in mid-traffic with fw_default refusing non-secure access, and a non-secure AR right after it."""
    env = await started(dut, "reset_default")
    rng = random.Random(4204)
    mix = RandomMix(base=0x30000000, span=1 << 18, read_share=0.5, max_bytes=256, outstanding=6)
    tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 80, mix)) for port in range(4)]
    await env.cycles(400)

    # Reset with no access at first and the secure-only default from the middle of the reset on
    env.log.info("asserting reset with %d bursts outstanding", env.scoreboard.outstanding())
    env.fw_default = 0
    reset_task = cocotb.start_soon(env.apply_reset(hold_cycles=5))
    await env.cycles(3)
    dut.fw_default.value = SECURE_ONLY_DEFAULTS

    # Queue accesses so that they wait on the first cycle after the reset
    probes = [
        cocotb.start_soon(env.read(0, 0x30000000, LINE, arid=1)),
        cocotb.start_soon(env.write(1, 0x30001000, random_bytes(rng, LINE), awid=1)),
        cocotb.start_soon(env.read(2, 0x30002000, LINE, arid=1, prot=PROT_SECURE)),
        cocotb.start_soon(env.read(3, 0x30003000, LINE, arid=1, prot=PROT_NONSECURE)),
    ]
    await reset_task
    released = env.now()
    for task in tasks:
        await task
    await env.cycles(8)
    accepted = {(f.port, f.write): f.accepted - released for f in env.model.firewall.flights}
    env.log.info("probes accepted %s cycles after reset ended", accepted)
    first = accepted.get((0, False))
    expect(env, first == 1, f"the non-secure AR of port 0 was accepted {first} cycles after reset, expected 1")

    # Bring up, and check the refusals and the default registers
    await env.bring_up(reset=False)
    results = [await probe for probe in probes]
    expect(env, results[0].resp == 3 and results[1].resp == 3 and results[3].resp == 3,
           "a non-secure probe after reset was not refused")
    expect(env, results[2].resp == 0, "the secure probe after reset was not served")
    for port in range(4):
        await env.read_reg(f"FWPORT{port}_DEFAULT")
    await check_state(env)

    # Open the ports again with a window and check that non-secure traffic is served
    env.log.info("opening a window for non-secure software")
    for port in range(4):
        await program_window(env, port, 0, 0x30000, 0x30000 + 63, ALL)
    await commit(env)
    tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 20, mix)) for port in range(4)]
    for task in tasks:
        await task
    await env.drain()
    await check_state(env)
    env.finish()


@cocotb.test()
async def locks_record_and_secure_interrupt(dut):
    """Each window lock, the global lock, a record clear after it and the secure interrupt."""
    env = await started(dut, "locks")
    regmap = env.regmap
    rng = random.Random(4205)
    page = 0x30300

    # Lock each window after writing it, and check that its neighbours stay open
    env.log.info("locking the 32 windows one by one")
    for number in range(32):
        port, window = divmod(number, 8)
        await program_window(env, port, window, page + number, page + number, S_RD | S_WR)
        await env.write_reg("FW_LOCK", 1 << number)
        for part, value in (("BASE", 0), ("LIMIT", 0), ("CFG", ALL)):
            await env.write_reg(f"WINDOW{number}_{part}", value, expect_error=True)
        if number < 31:
            await env.write_reg(f"WINDOW{number + 1}_CFG", 0)
        await env.read_reg(f"WINDOW{number}_CFG")
    await commit(env)
    await env.read_reg("FW_LOCK")

    # Refuse a burst, then set the global lock
    await env.write_reg("FW_INT_ENABLE", 1)
    await env.read(1, (page + 9) * PAGE, LINE, arid=1)
    await check_state(env)
    expect(env, int(dut.fw_irq.value) == 1, "fw_irq is low after an enabled refusal")
    env.log.info("setting the global lock")
    await env.write_reg("FW_CTRL", regmap.pack("FW_CTRL", LOCK=1))
    await env.write_reg("FWPORT0_DEFAULT", 0, expect_error=True)
    for name in [name for name in regmap.registers if MAPPING_NAME.match(name)]:
        await env.write_reg(name, 0, expect_error=True)
    await env.stop_scheduling()
    await env.write_reg("GEOMETRY", regmap["GEOMETRY"].reset, expect_error=True)
    await env.write_reg("REGION1_CFG", 0, expect_error=True)
    await env.resume_scheduling()

    # Check what stays writable after the lock
    await commit(env)
    await env.write_reg("FW_LOCK", 0)
    await env.read(2, (page + 17) * PAGE, LINE, arid=2)
    await env.write(3, (page + 25) * PAGE, random_bytes(rng, LINE), awid=2)
    await check_state(env)
    env.log.info("clearing the record and the counts after the lock")
    await env.write_reg("FW_CLEAR", regmap.pack("FW_CLEAR", RECORD=1, COUNTS=1))
    values = await check_state(env)
    expect(env, values["FW_RECORD"] & 1 == 0, f"FW_RECORD {values['FW_RECORD']:#x} is valid after a clear")

    # Try to clear and mask the secure interrupt from non-secure software
    env.log.info("non-secure attempts on the secure interrupt")
    await env.write_reg("FW_INT_STATUS", 1, expect_error=True, secure=False)
    await env.write_reg("FW_INT_ENABLE", 0, expect_error=True, secure=False)
    await env.write_reg("INT_STATUS", 0xFFFFFFFF, secure=False)
    await env.write_reg("INT_ENABLE", 0, secure=False)
    await env.cycles(4)
    expect(env, int(dut.fw_irq.value) == 1, "fw_irq fell after non-secure clear and mask attempts")
    await check_state(env)

    # Clear it from secure software
    await env.write_reg("FW_INT_STATUS", 1)
    await env.cycles(2)
    expect(env, int(dut.fw_irq.value) == 0, "fw_irq stayed high after a secure clear")
    await check_state(env)

    # Check that a reset frees every lock
    env.log.info("resetting and writing the locked registers again")
    await env.apply_reset()
    for name in ("FW_CTRL", "FW_LOCK", "FW_INT_ENABLE", "WINDOW9_CFG"):
        await env.read_reg(name)
    await check_state(env)
    await program_window(env, 1, 1, page, page, ALL)
    await set_default(env, 0, S_RD)
    await env.write_reg("GEOMETRY", regmap["GEOMETRY"].reset)
    env.finish()


@cocotb.test()
async def firewall_register_strobes(dut):
    """Commit, lock, clear and interrupt writes act only through their strobed lanes."""
    env = await started(dut, "strobes")
    regmap = env.regmap
    page = 0x30600
    await program_window(env, 2, 0, page, page, S_RD | S_WR)
    await env.write_reg("FW_INT_ENABLE", 1)

    # Commit without lane 0, which applies nothing and leaves the page open
    env.log.info("writes with the lanes of their fields unstrobed")
    await env.write_reg("FW_CTRL", regmap.pack("FW_CTRL", COMMIT=1, LOCK=1), strobe=0b1110)
    await env.read(2, page * PAGE, LINE, arid=1)
    await commit(env)
    await env.read(2, page * PAGE, LINE, arid=2)
    await env.write_reg("FW_INT_STATUS", 0xFFFFFFFF, strobe=0b1110)
    await env.write_reg("FW_CLEAR", 0xFFFFFFFF, strobe=0b1110)
    await check_state(env)

    # Lock only the windows of one lane, and write the neighbours on both sides
    await env.write_reg("FW_LOCK", 0xFFFFFFFF, strobe=0b0100)
    for number, refused in ((15, False), (16, True), (23, True), (24, False)):
        await env.write_reg(f"WINDOW{number}_CFG", 0, expect_error=refused)
    await env.write_reg("WINDOW3_BASE", 0x0ABCDEF, strobe=0b0101)
    await env.write_reg("WINDOW3_LIMIT", 0xFFFFFFF, strobe=0b1000)
    for name in ("FW_CTRL", "FW_LOCK", "WINDOW3_BASE", "WINDOW3_LIMIT", "WINDOW16_CFG"):
        await env.read_reg(name)
    await check_state(env)
    env.finish()

"""Firewall windows, verdicts and refused bursts."""

import random

import cocotb

from mdc_tb.env import PROT_NONSECURE, PROT_SECURE, Env
from mdc_tb.firewall import (
    NS_RD,
    NS_WR,
    S_RD,
    S_WR,
    check_state,
    commit,
    program_window,
    set_default,
)
from mdc_tb.refmodel import BURST_INCR, BURST_WRAP
from mdc_tb.traffic import random_bytes

LINE = 64
PAGE = 4096
LAST_PAGE = (1 << 28) - 1
ALL = S_RD | S_WR | NS_RD | NS_WR
KINDS = ((False, PROT_SECURE), (True, PROT_SECURE), (False, PROT_NONSECURE), (True, PROT_NONSECURE))
PORT_DEFAULTS = (0, S_RD | S_WR, NS_RD | NS_WR, ALL)
FULL_STROBE = (1 << 32) - 1


async def started(dut, name, seed):
    env = Env(dut, name)
    await env.bring_up()
    return env, random.Random(seed)


async def secure_only(env, port, pages, first_window=0):
    """Cover each page with a secure-only window of its own on one port, then commit."""
    for window, page in enumerate(pages, first_window):
        await program_window(env, port, window, page, page, S_RD | S_WR)
    await commit(env)


async def drain_and_finish(env):
    """Let the traffic drain, compare the firewall registers with the model and end the test."""
    await env.drain()
    await check_state(env)
    env.finish()


def full_beats(rng, count):
    return [(rng.getrandbits(256), FULL_STROBE) for _ in range(count)]


def port_base(port):
    return 0x10000 + 0x100 * port


def issue(env, port, write, prot, address, length, ident, rng):
    master = env.masters[port]
    if write:
        return master.init_write(address, random_bytes(rng, length), awid=ident, prot=prot)
    return master.init_read(address, length, arid=ident, prot=prot)


async def wait_all(events):
    for event in events:
        await event.wait()


@cocotb.test()
async def window_rule_on_every_port(dut):
    """Overlapping, empty and disabled windows, the first and last page and each port's default."""
    env, rng = await started(dut, "window_rule", 4101)

    # Program the same window layout on every port, with a different default each
    env.log.info("programming eight windows and the default of each port")
    for port in range(4):
        base = port_base(port)
        await set_default(env, port, PORT_DEFAULTS[port])
        await program_window(env, port, 0, 0, 0, NS_RD | NS_WR | S_RD)
        await program_window(env, port, 1, base, base + 15, S_RD | S_WR)
        await program_window(env, port, 2, LAST_PAGE, LAST_PAGE, S_RD | NS_WR)
        await program_window(env, port, 3, base + 12, base + 20, NS_WR | S_RD)
        await program_window(env, port, 4, base, base + 40, ALL, enable=False)
        await program_window(env, port, 5, base + 8, base + 8, ALL)
        await program_window(env, port, 6, base + 4, base + 5, NS_RD)
        await program_window(env, port, 7, base + 30, base + 2, ALL)
    await commit(env)

    # Try every access kind at each probe page, the four ports at once, with random AxPROT bits 0 and 2
    env.log.info("probing ten pages with four access kinds on each port")
    events = []
    for port in range(4):
        base = port_base(port)
        pages = (0, base, base + 2, base + 4, base + 8, base + 12, base + 16, base + 25, base + 35, LAST_PAGE)
        for page in pages:
            for index, (write, prot) in enumerate(KINDS):
                offset = rng.randrange(0, PAGE, LINE)
                prot |= rng.choice((0b000, 0b001, 0b100, 0b101))
                events.append(issue(env, port, write, prot, page * PAGE + offset, LINE, index, rng))
    await wait_all(events)
    await drain_and_finish(env)


@cocotb.test()
async def refused_bursts_keep_id_order(dut):
    """Refused bursts of four IDs interleaved with allowed ones on one port."""
    env, rng = await started(dut, "id_order", 4102)
    port = 2
    secure_page = 0x20100
    open_page = 0x20101
    await secure_only(env, port, [secure_page])

    # Fill the open page so that its reads check data
    await env.write(port, open_page * PAGE, random_bytes(rng, PAGE), awid=9)

    # Interleave refused and allowed bursts of several lengths, all outstanding together
    env.log.info("sending 48 bursts that alternate between a refused and an allowed page")
    events = []
    for index in range(48):
        page = secure_page if index % 2 else open_page
        length = rng.choice((LINE, 2 * LINE, 256, 512))
        address = page * PAGE + rng.randrange(0, PAGE - length + 1, LINE)
        write = rng.random() < 0.3
        events.append(issue(env, port, write, PROT_NONSECURE, address, length, index % 4, rng))
    await wait_all(events)
    await env.drain()

    # Check that the refused writes left the page untouched
    await env.read(port, secure_page * PAGE, PAGE, arid=1, prot=PROT_SECURE)
    await drain_and_finish(env)


@cocotb.test()
async def refused_write_with_data_before_address(dut):
    """A refused write whose W beats come before its AW, then allowed traffic on the same port."""
    env, rng = await started(dut, "data_first", 4103)
    port = 3
    page = 0x20200
    await secure_only(env, port, [page], first_window=3)
    await env.write(port, page * PAGE, random_bytes(rng, 2 * LINE), awid=2, prot=PROT_SECURE)

    # Send the beats, wait, then the AW
    env.log.info("sending two W beats 24 cycles ahead of a refused AW")
    await env.send_w(port, full_beats(rng, 2))
    await env.cycles(24)
    await env.send_aw(port, page * PAGE, 1, awid=0x35, prot=PROT_NONSECURE)
    await env.drain()

    # Check the page and the port afterwards
    await env.read(port, page * PAGE, 2 * LINE, arid=3, prot=PROT_SECURE)
    await env.write(port, (page + 1) * PAGE, random_bytes(rng, LINE), awid=4)
    await env.read(port, (page + 1) * PAGE, LINE, arid=4)
    await drain_and_finish(env)


@cocotb.test()
async def exclusive_illegal_and_beyond_capacity(dut):
    """Exclusive accesses, illegal bursts and bursts beyond the capacity on refused and allowed pages."""
    env, rng = await started(dut, "precedence", 4104)
    port = 1
    refused_page = 0x20300
    high_page = env.model.capacity // PAGE + 5
    await secure_only(env, port, [refused_page, high_page])

    # Send exclusive accesses, allowed and refused
    env.log.info("exclusive accesses")
    await env.write(port, refused_page * PAGE, random_bytes(rng, LINE), awid=1, lock=1)
    await env.read(port, refused_page * PAGE, LINE, arid=1, lock=1)
    await env.write(port, (refused_page + 1) * PAGE, random_bytes(rng, LINE), awid=2, lock=1)
    await env.read(port, (refused_page + 1) * PAGE, LINE, arid=2, lock=1)

    # Send illegal bursts to the refused page, which get SLVERR and are not refusals
    env.log.info("illegal bursts to a refused page")
    beats = full_beats(rng, 4)
    await env.raw_read(port, refused_page * PAGE, 3, 5, BURST_WRAP, prot=PROT_NONSECURE)
    await env.raw_write(port, refused_page * PAGE, 3, 5, BURST_WRAP, beats, prot=PROT_NONSECURE)
    await env.raw_read(port, refused_page * PAGE + PAGE - LINE, 3, 5, BURST_INCR, arid=0xF1, prot=PROT_NONSECURE)
    await env.raw_read(port, refused_page * PAGE, 0, 6, BURST_INCR, arid=0xF2, prot=PROT_NONSECURE)
    await env.drain()

    # Send refused bursts of 256 beats
    env.log.info("refused bursts of 256 beats")
    await env.read(port, refused_page * PAGE, PAGE, arid=4, size=4)
    await env.write(port, refused_page * PAGE, random_bytes(rng, PAGE), awid=4, size=4)

    # Send bursts beyond the capacity, refused and allowed
    env.log.info("bursts beyond the capacity")
    await env.read(port, high_page * PAGE, LINE, arid=3, prot=PROT_NONSECURE)
    await env.write(port, high_page * PAGE, random_bytes(rng, LINE), awid=3, prot=PROT_NONSECURE)
    await env.read(port, high_page * PAGE, LINE, arid=3, prot=PROT_SECURE)
    await env.write(port, high_page * PAGE + LINE, random_bytes(rng, LINE), awid=3, prot=PROT_SECURE)
    await env.drain()
    await check_state(env)

    # Record a narrow refused read at an unaligned address after a clear
    env.log.info("recording an unaligned refusal after a clear")
    await env.write_reg("FW_CLEAR", env.regmap.pack("FW_CLEAR", RECORD=1))
    await env.read(port, refused_page * PAGE + 0x7A6, 3, arid=0x2C, size=0, prot=PROT_NONSECURE)
    await check_state(env)

    # Record a refused write above 4 GB
    await env.write_reg("FW_CLEAR", env.regmap.pack("FW_CLEAR", RECORD=1))
    await env.write(port, high_page * PAGE + 0x240, random_bytes(rng, 8), awid=0x6E, size=3)
    await drain_and_finish(env)


@cocotb.test()
async def partial_write_to_write_only_page(dut):
    """A partial write on a page that grants writes but not reads, whose read-modify-write is internal."""
    env, rng = await started(dut, "write_only", 4107)
    port = 0
    page = 0x20500
    address = page * PAGE
    await env.write(port, address, random_bytes(rng, 2 * LINE), awid=1)
    await program_window(env, port, 2, page, page, NS_WR | S_RD)
    await commit(env)

    # Write part of two lines, read them back from secure software and check the refusal of a non-secure read
    env.log.info("partial non-secure writes to a write-only page")
    await env.write(port, address + 5, random_bytes(rng, 20), awid=2)
    await env.write(port, address + LINE + 40, random_bytes(rng, 3), awid=3)
    await env.read(port, address, 2 * LINE, arid=4, prot=PROT_SECURE)
    await env.read(port, address, LINE, arid=5)
    await drain_and_finish(env)


@cocotb.test()
async def covering_window_adds_no_latency(dut):
    """Idle reads take the same cycles under the reset default and under eight enabled windows."""
    env = Env(dut, "latency")
    await env.bring_up(registers={"REFRESH": env.regmap.pack("REFRESH", ENABLE=0)})
    rng = random.Random(4105)
    page = 0x50000
    await env.write(0, page * PAGE, random_bytes(rng, LINE), awid=1)

    async def idle_latencies(count=4):
        found = []
        for _ in range(count):
            await env.cycles(64)
            before = len(env.scoreboard.read_latencies)
            await env.read(0, page * PAGE, LINE, arid=2)
            found.append(env.scoreboard.read_latencies[before])
        return found

    # Measure with the reset default, then with the highest of eight windows covering the page
    plain = await idle_latencies()
    for window in range(8):
        await program_window(env, 0, window, page - window, page + window, ALL if window == 7 else NS_WR)
    await commit(env)
    covered = await idle_latencies()
    env.log.info("idle read latency %s cycles without a window, %s with eight", plain, covered)
    if plain[1:] != covered[1:]:
        env.scoreboard.error(f"idle read latency {covered} under a covering window, {plain} without")
    env.finish()


@cocotb.test()
async def commit_edge_under_back_to_back_bursts(dut):
    """Single-line bursts on four ports, back to back, across commits that alternately refuse and allow them."""
    env, rng = await started(dut, "commit_edge", 4106)
    page = 0x20400
    for port in range(4):
        await program_window(env, port, 0, page, page, ALL)
    await commit(env)

    async def stream(port, count=160):
        events = []
        for index in range(count):
            write = index % 4 == 3
            address = page * PAGE + (index % 64) * LINE
            events.append(issue(env, port, write, PROT_NONSECURE, address, LINE, index % 8, rng))
        await wait_all(events)

    # Flip the windows between secure-only and open while the streams run
    tasks = [cocotb.start_soon(stream(port)) for port in range(4)]
    for turn in range(6):
        await env.cycles(rng.randint(10, 30))
        access = S_RD | S_WR if turn % 2 == 0 else ALL
        for port in range(4):
            await env.write_reg(f"WINDOW{8 * port}_CFG", access | 0x100)
        await commit(env)
    for task in tasks:
        await task
    await env.drain()

    # Count the bursts whose handshake fell on a commit edge or just after it
    firewall = env.model.firewall
    near = sum(1 for f in firewall.flights for edge in firewall.commits[1:] if f.accepted in (edge, edge + 1))
    env.log.info("%d bursts handshaken at a commit edge or the edge after it", near)
    if near < 6:
        env.scoreboard.error(f"only {near} bursts met a commit edge, the test does not reach its case")
    await drain_and_finish(env)


@cocotb.test()
async def refused_bursts_wait_behind_held_ones(dut):
    """Refused bursts queue behind an allowed read of their ID held in a stopped queue and a write with held beats."""
    env, rng = await started(dut, "behind_held", 4108)
    port = 2
    secure_page = 0x20600
    open_page = 0x20601
    await secure_only(env, port, [secure_page])
    await env.write(port, open_page * PAGE, random_bytes(rng, 2 * LINE), awid=1)

    # Hold an allowed read and an allowed write, then send refused ones of the same IDs
    env.log.info("refused bursts behind a held read of their ID and a write without its beats")
    await env.stop_scheduling()
    held_read = issue(env, port, False, PROT_NONSECURE, open_page * PAGE, 2 * LINE, 5, rng)
    await env.send_aw(port, open_page * PAGE + 2 * LINE, 1, awid=6)
    refused = [issue(env, port, False, PROT_NONSECURE, secure_page * PAGE + LINE * index, LINE, 5, rng)
               for index in range(3)]
    await env.send_aw(port, secure_page * PAGE, 0, awid=7)
    await env.cycles(200)
    done = sum(event.is_set() for event in refused)
    env.log.info("%d of 3 refused reads answered while the allowed read was held", done)

    # Release both, and let the scoreboard check the order of the answers
    await env.resume_scheduling()
    await env.send_w(port, full_beats(rng, 2))
    await env.send_w(port, full_beats(rng, 1))
    await wait_all([held_read] + refused)
    await drain_and_finish(env)

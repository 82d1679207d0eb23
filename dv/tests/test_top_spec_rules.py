"""Reset edges and shared lines at the top level."""

import itertools
import random

import cocotb
from cocotb.triggers import Combine, FallingEdge, RisingEdge

from mdc_tb import ecc, mapping
from mdc_tb.commands import line_address
from mdc_tb.ddr5 import Cmd, InitChecker, acknowledge_cycles, seq_done, seq_mrw, seq_reset, seq_wait
from mdc_tb.env import AXI_OUTPUTS, DFI_QUIET, NUM_PORTS, Env
from mdc_tb.phy import resolve
from mdc_tb.traffic import Outstanding, RandomMix, random_bytes, random_traffic

LINE = 64
WORD = 0xFFFFFFFF
COUNTER_WINDOW = range(0x0C00, 0x0E00)
REQUEST_CHANNELS = ("aw", "w", "ar")
RESPONSE_CHANNELS = ("b", "r")
HELD_PORTS = (2, 3)
COLUMN_STEP = 16
APB_LIMIT = 16
DRAM_RESET_OUTPUTS = ("dfi_reset_n", "dfi_init_start")

# A short RDIMM bring-up list with a long reset pulse, so that a reset can fall inside it
BRING_UP = [
    seq_reset(0),
    seq_wait(400),
    seq_reset(1),
    seq_wait(100),
    seq_mrw(0x00, 0x00, rcd=True),
    seq_mrw(0x01, 0x00, rcd=True),
    seq_wait(60),
    seq_mrw(0x00, 0x24),
    seq_mrw(0x02, 0x00),
    seq_mrw(0x08, 0x08, ranks=0b10),
    seq_mrw(0x0A, 0x2D, subch=0b01),
    seq_wait(16),
    seq_done(),
]

# Registers whose writes start an action
DIRECTED = {"CTRL", "INIT_CTRL", "MRW_CMD", "PERF_CTRL", "RETIRE"}

# Edges from the one that samples rst_n high to the first completed AXI and APB transfers
FIRST_TRANSFER_EDGE = 2
FIRST_APB_TRANSFER_EDGE = 3


def expected_reset(reg):
    """Reset value as read: wo fields and bits outside the fields read as 0."""
    value = 0
    for field in reg.fields:
        if field.access != "wo":
            value |= (field.reset << field.lsb) & field.mask
    return value


class EdgeLog:
    """Handshakes, APB completions, loud outputs and DFI activity, edge by edge, while started."""

    def __init__(self, env):
        self.env = env
        self.active = False
        self.handshakes = []
        self.loud = {}
        self.dfi = []
        cocotb.start_soon(self.run())

    def start(self):
        self.handshakes.clear()
        self.loud.clear()
        self.dfi.clear()
        self.active = True

    def stop(self):
        self.active = False

    async def run(self):
        # Sample between edges, because drivers change inputs right after a rising edge
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if self.active:
                self.sample(dut, self.env.now() + 1)

    def sample(self, dut, cycle):
        # Record every handshake
        for port in range(NUM_PORTS):
            for channel in REQUEST_CHANNELS + RESPONSE_CHANNELS:
                valid = resolve(getattr(dut, f"s{port}_axi_{channel}valid"))
                ready = resolve(getattr(dut, f"s{port}_axi_{channel}ready"))
                if valid == 1 and ready == 1:
                    self.handshakes.append((cycle, f"s{port}_{channel}"))
        if resolve(dut.psel) == 1 and resolve(dut.penable) == 1 and resolve(dut.pready) == 1:
            self.handshakes.append((cycle, "apb"))

        # Record outputs that are not low
        loud = []
        for port in range(NUM_PORTS):
            for name in AXI_OUTPUTS:
                if resolve(getattr(dut, f"s{port}_axi_{name}")) != 0:
                    loud.append(f"s{port}_axi_{name}")
        for name in DFI_QUIET:
            if resolve(getattr(dut, name)) != 0:
                loud.append(name)
        if resolve(dut.irq) != 0:
            loud.append("irq")
        self.loud[cycle] = loud

        # Record DFI commands and data enables
        for name in ("dfi_cmd_kind", "dfi_wrdata_en", "dfi_rddata_en"):
            if resolve(getattr(dut, name)) != 0:
                self.dfi.append((cycle, name))

    def first(self, name):
        return next((cycle for cycle, what in self.handshakes if what == name), None)


def hold_requests(dut, level):
    """Drive the request valids of the held ports, with ready on their responses."""
    for port in HELD_PORTS:
        for channel in REQUEST_CHANNELS:
            getattr(dut, f"s{port}_axi_{channel}valid").value = level
        for channel in RESPONSE_CHANNELS:
            getattr(dut, f"s{port}_axi_{channel}ready").value = level


def drive_apb(dut, select, enable, write=0, address=0, value=0):
    dut.psel.value = select
    dut.penable.value = enable
    dut.pwrite.value = write
    dut.paddr.value = address
    dut.pwdata.value = value
    dut.pstrb.value = 0xF if write else 0


async def pulse_reset(env, log, low_edges, after_release):
    """Hold rst_n low for low_edges edges with requests held on two ports and APB, then read ID first.

    after_release is called once rst_n is driven high, to queue AXI requests. Returns the edge that
    first samples rst_n low, the edge that samples it high, the edge that completes the ID read and
    the data it returned.
    """
    dut = env.dut
    edge = RisingEdge(dut.clk)
    id_offset = env.regmap.offset("ID")
    sched_offset = env.regmap.offset("SCHED")

    # Drop rst_n and clear the models with it
    await edge
    env.epoch += 1
    env.enabled = False
    log.start()
    dut.rst_n.value = 0
    env.phy.enter_reset()
    low = env.now() + 1
    await edge
    env.scoreboard.flush()
    env.model.clear()
    env.map_cfg = mapping.MapConfig()

    # Hold requests on every channel while in reset
    hold_requests(dut, 1)
    drive_apb(dut, 1, 1, write=1, address=sched_offset, value=WORD)
    for _ in range(low_edges - 1):
        await edge

    # Release rst_n and queue the first accesses
    dut.rst_n.value = 1
    drive_apb(dut, 0, 0)
    high = env.now() + 1
    after_release()
    await edge

    # Start the ID read so that it can complete at the second edge after the one that samples rst_n high
    drive_apb(dut, 1, 0, address=id_offset)
    await edge
    hold_requests(dut, 0)
    dut.penable.value = 1
    env.phy.leave_reset()
    done = None
    data = None
    for _ in range(APB_LIMIT):
        await edge
        if resolve(dut.pready) == 1:
            done = env.now()
            data = resolve(dut.prdata)
            break
    drive_apb(dut, 0, 0)
    return low, high, done, data


async def check_registers_at_reset(env, label):
    """Read every register outside the counter window and compare it with its reset value."""
    regmap = env.regmap
    status = regmap["STATUS"]
    checked = 0
    for name, reg in sorted(regmap.registers.items(), key=lambda item: item[1].offset):
        if reg.offset in COUNTER_WINDOW:
            continue
        data, error = await env.apb_access(reg.offset, False)
        expected = expected_reset(reg)
        mask = WORD
        # Skip the live status bits that follow the PHY and the held requests
        if name == "STATUS":
            mask &= ~(status.field("INIT_COMPLETE").mask | status.field("IDLE").mask)
        if error:
            env.scoreboard.error(f"{label}: read of {name} refused with PSLVERR")
        elif (data ^ expected) & mask:
            env.scoreboard.error(f"{label}: {name} reads {data:#010x}, expected the reset value {expected:#010x}")
        checked += 1
    env.log.info("%s: %d registers compared with their reset values", label, checked)


def check_reset_window(env, log, low, high, label):
    """Check the outputs and handshakes from the first edge in reset to the last one."""
    for cycle in range(low + 1, high + 2):
        if log.loud.get(cycle):
            env.scoreboard.error(f"{label}: at edge {cycle - low} after rst_n fell, in reset but not low: "
                                 f"{', '.join(log.loud[cycle][:8])}")
    early = [(cycle, what) for cycle, what in log.handshakes if low < cycle < high + FIRST_TRANSFER_EDGE]
    if early:
        env.scoreboard.error(f"{label}: transfers completed while in reset or too early: {early[:6]}")


@cocotb.test()
async def reset_edges_in_mid_traffic(dut):
    """Pulse rst_n for 1, 3 and 6 edges under four-port traffic; check the reset edges and the first transfers."""
    env = Env(dut, "reset_edges")
    log = EdgeLog(env)
    rng = random.Random(2207)
    mix = RandomMix(base=0x10000000, span=1 << 20, read_share=0.5, max_bytes=256, outstanding=8)
    expected_id = expected_reset(env.regmap["ID"])
    await env.bring_up()

    for low_edges in (1, 3, 6):
        label = f"pulse of {low_edges}"
        env.log.info("%s: running traffic on four ports", label)
        tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 400, mix))
                 for port in range(NUM_PORTS)]
        await env.cycles(300 + 37 * low_edges)

        # Pulse reset, then send a read and a write that may complete at the first possible edge
        read_address = 0x10200000 + low_edges * 0x1000
        write_address = read_address + 0x40
        data = random_bytes(rng, LINE)
        requests = []

        def send_first():
            requests.append(cocotb.start_soon(env.read(0, read_address, LINE, arid=9)))
            requests.append(cocotb.start_soon(env.write(1, write_address, data, awid=9)))

        env.log.info("%s: asserting reset with %d bursts outstanding", label, env.scoreboard.outstanding())
        low, high, done, value = await pulse_reset(env, log, low_edges, send_first)
        for task in tasks:
            await task

        # Check the edges of reset and the first transfers
        first = {name: log.first(name) for name in ("s0_ar", "s1_aw")}
        first["apb"] = done
        env.log.info("%s: rst_n sampled low at cycle %d and high at %d; first transfers at %s", label, low, high,
                     {name: None if cycle is None else f"edge {cycle - high}" for name, cycle in first.items()})
        check_reset_window(env, log, low, high, label)
        if done is None:
            env.scoreboard.error(f"{label}: the ID read after reset got no PREADY in {APB_LIMIT} cycles")
        elif value != expected_id:
            env.scoreboard.error(f"{label}: ID read in the first access after reset returned {value}, "
                                 f"expected {expected_id:#010x}")
        for name in ("s0_ar", "s1_aw"):
            if first[name] != high + FIRST_TRANSFER_EDGE:
                seen = "never" if first[name] is None else f"at edge {first[name] - high}"
                env.scoreboard.error(f"{label}: the first {name} transfer completed {seen} after the edge that "
                                     f"samples rst_n high, expected edge {FIRST_TRANSFER_EDGE}")

        # Check that nothing from before reset comes back and no DFI command leaves while disabled
        await check_registers_at_reset(env, label)
        await env.cycles(64)
        log.stop()
        responses = [(cycle, what) for cycle, what in log.handshakes if cycle > low and what.endswith(("_b", "_r"))]
        if responses:
            env.scoreboard.error(f"{label}: responses before the block was enabled again: {responses[:6]}")
        activity = [(cycle, what) for cycle, what in log.dfi if cycle > low]
        if activity:
            env.scoreboard.error(f"{label}: DFI activity before the block was enabled again: {activity[:6]}")
        raised = sorted({name for cycle, loud in log.loud.items() if cycle > low for name in loud
                         if name in DRAM_RESET_OUTPUTS})
        if raised:
            env.scoreboard.error(f"{label}: {', '.join(raised)} rose after reset before CTRL was written")

        # Enable again and check the first accesses and the ports
        await env.bring_up(reset=False)
        await Combine(*requests)
        result = await env.read(2, write_address, LINE, arid=4)
        if result.data != data:
            env.scoreboard.error(f"{label}: the write accepted right after reset did not land")
        env.log.info("%s: running traffic again after reset", label)
        tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 12, mix))
                 for port in range(NUM_PORTS)]
        await Combine(*tasks)
        await env.drain()
    env.finish()


@cocotb.test()
async def apb_access_at_second_edge_after_reset(dut):
    """An APB read whose access phase follows the last reset edge gets one wait state and completes at the third edge."""
    env = Env(dut, "apb_first_edge")
    log = EdgeLog(env)
    regmap = env.regmap
    expected_id = expected_reset(regmap["ID"])
    await env.apply_reset()

    # Pulse reset from an idle block for each length and time the first ID read
    for low_edges in (1, 2, 4):
        low, high, done, value = await pulse_reset(env, log, low_edges, lambda: None)
        log.stop()
        seen = "no PREADY" if done is None else f"PREADY at edge {done - high}"
        env.log.info("pulse of %d: ID read with its access phase after edge %d: %s, data %s", low_edges,
                     FIRST_TRANSFER_EDGE - 1, seen, None if value is None else f"{value:#010x}")
        if done != high + FIRST_APB_TRANSFER_EDGE or value != expected_id:
            env.scoreboard.error(f"pulse of {low_edges}: ID read set up after the edge that samples rst_n high: "
                                 f"{seen}, expected PREADY at edge {FIRST_APB_TRANSFER_EDGE} with {expected_id:#010x}")
        check_reset_window(env, log, low, high, f"pulse of {low_edges}")
        await env.cycles(8)
    env.finish()


def random_value(rng, reg):
    value = rng.getrandbits(32)
    if reg.name.startswith("REGION") and reg.name.endswith("_CFG"):
        # Keep the region disabled so that no region check starts
        value &= ~reg.field("ENABLE").mask
    return value


@cocotb.test()
async def reset_after_writes_and_during_region_check(dut):
    """Write every register, start a region check and reset in it; every register reads its reset value after."""
    env = Env(dut, "region_reset")
    regmap = env.regmap
    rng = random.Random(2213)
    await env.apply_reset()

    # Write random values into every writable register while disabled
    writable = [name for name, reg in regmap.registers.items() if reg.writable_mask and name not in DIRECTED]
    changed = 0
    for name in writable:
        reg = regmap[name]
        value = random_value(rng, reg)
        await env.apb_access(reg.offset, True, value)
        data, _ = await env.apb_access(reg.offset, False)
        changed += int((data ^ expected_reset(reg)) & reg.writable_mask != 0)
    env.log.info("%d of %d writable registers hold a value other than their reset value", changed, len(writable))

    # Start a region check that will be refused
    await env.write_reg("REGION1_BASE_LO", 0)
    await env.write_reg("REGION1_SIZE", 64 * 16)
    await env.write_reg("REGION1_CFG", regmap.pack("REGION1_CFG", ENABLE=1, TILED=1, TILE_W_LOG2=3,
                                                   TILE_H_LOG2=4, PITCH=0))
    status = await env.read_reg("STATUS")
    if not regmap.get_field("STATUS", "DIV_BUSY", status):
        env.scoreboard.error("STATUS.DIV_BUSY is 0 right after the REGION1_CFG write")
    env.log.info("resetting with the region check running")
    await env.apply_reset(hold_cycles=2)

    # Check every register, then the check's status again after it would have ended
    await check_registers_at_reset(env, "after reset")
    for name in ("STATUS", "REGION1_STATUS", "REGION1_CFG", "INT_STATUS"):
        data = await env.read_reg(name)
        expected = expected_reset(regmap[name])
        mask = WORD
        if name == "STATUS":
            mask &= ~regmap["STATUS"].field("INIT_COMPLETE").mask
        if (data ^ expected) & mask:
            env.scoreboard.error(f"after the check would have ended: {name} reads {data:#010x}, "
                                 f"expected {expected:#010x}")
    if resolve(dut.irq) != 0:
        env.scoreboard.error("irq is high after the reset")
    if env.reset_errors:
        env.log.error("outputs were not quiet during reset")

    # Enable at once and move a line
    await env.bring_up(reset=False)
    address = line_address(subch=1, rank=0, bg=2, bank=1, row=17, col=5)
    data = random_bytes(rng, LINE)
    await env.write(0, address, data, awid=1)
    result = await env.read(3, address, LINE, arid=1)
    if result.data != data:
        env.scoreboard.error(f"line {address:#x} read back other data after the reset")
    await env.drain()
    env.finish()


async def read_after_response(env, write_port, read_port, address, data, arid, gap):
    """Write a line and send a read of it from another port, accepted gap edges after the write's B."""
    dut = env.dut
    write_task = cocotb.start_soon(env.write(write_port, address, data, awid=1))

    # Find the edge that completes the B
    prefix = f"s{write_port}_axi_"
    while True:
        await FallingEdge(dut.clk)
        if resolve(getattr(dut, prefix + "bvalid")) == 1 and resolve(getattr(dut, prefix + "bready")) == 1:
            break
    await RisingEdge(dut.clk)
    response_edge = env.now()
    for _ in range(gap - 1):
        await RisingEdge(dut.clk)

    # Drive the AR by hand so that it is offered right after that edge
    prefix = f"s{read_port}_axi_"
    env.masters[read_port].read_if.active_id[arid] += 1
    for name, value in (("arid", arid), ("araddr", address), ("arlen", 1), ("arsize", 5), ("arburst", 1),
                        ("arlock", 0), ("arvalid", 1)):
        getattr(dut, prefix + name).value = value
    while True:
        await RisingEdge(dut.clk)
        if resolve(getattr(dut, prefix + "arready")) == 1:
            break
    accepted = env.now()
    getattr(dut, prefix + "arvalid").value = 0
    await write_task
    return accepted - response_edge


@cocotb.test()
async def read_accepted_right_after_write_response(dut):
    """A read of a line accepted one or two edges after the B of a write to it returns the written data."""
    env = Env(dut, "read_after_b")
    rng = random.Random(2231)
    await env.bring_up()
    gaps = []

    for round_index in range(24):
        write_port = round_index % NUM_PORTS
        read_port = (write_port + 1 + round_index // NUM_PORTS % 3) % NUM_PORTS
        address = line_address(subch=rng.randrange(2), rank=rng.randrange(2), bg=rng.randrange(8),
                               bank=rng.randrange(4), row=rng.randrange(128), col=rng.randrange(128))

        # Keep an older value in the line in half of the rounds, so a stale read would show
        if round_index % 2:
            await env.write(write_port, address, random_bytes(rng, LINE), awid=2)
        gap = 1 + round_index % 2
        gaps.append(await read_after_response(env, write_port, read_port, address, random_bytes(rng, LINE),
                                              0xE0 + round_index % 8, gap))
    await env.drain()
    env.log.info("reads accepted %s edges after the write's B; the scoreboard checked each against the write",
                 sorted(set(gaps)))
    if min(gaps) != 1:
        env.scoreboard.error(f"no read was accepted in the edge right after a B (gaps {sorted(set(gaps))})")
    env.finish()


def merged(line, offset, data):
    value = bytearray(line)
    value[offset:offset + len(data)] = data
    return bytes(value)


@cocotb.test()
async def four_ports_write_one_line_in_one_cycle(dut):
    """Four ports write one line in the same cycle; every later access sees one and the same last write."""
    env = Env(dut, "one_line")
    log = EdgeLog(env)
    rng = random.Random(2221)
    await env.bring_up()
    agreed = {}

    for round_index in range(12):
        address = line_address(subch=round_index % 2, rank=(round_index >> 1) % 2, bg=rng.randrange(8),
                               bank=rng.randrange(4), row=rng.randrange(64), col=rng.randrange(128))

        # Fill the line from one port
        old = random_bytes(rng, LINE)
        await env.write(0, address, old, awid=1)

        # Write it from all four ports at once, two of them partial in some rounds
        writes = []
        for port in range(NUM_PORTS):
            if port < 2 or rng.random() < 0.5:
                writes.append((port, 0, random_bytes(rng, LINE)))
            else:
                offset = rng.randrange(LINE - 1)
                writes.append((port, offset, random_bytes(rng, rng.randint(1, LINE - offset))))
        await RisingEdge(dut.clk)
        log.start()
        tasks = [cocotb.start_soon(env.write(port, address + offset, data, awid=2 + port))
                 for port, offset, data in writes]
        await Combine(*tasks)
        log.stop()
        edges = {log.first(f"s{port}_aw") for port in range(NUM_PORTS)}
        if len(edges) != 1:
            env.scoreboard.error(f"round {round_index}: the four AWs were accepted at edges {sorted(edges)}")

        # List the results of every admission order
        candidates = set()
        for order in itertools.permutations(writes):
            value = old
            for _, offset, data in order:
                value = merged(value, offset, data)
            candidates.add(value)

        # Read from all four ports at once, then from each again
        reads = [cocotb.start_soon(env.read(port, address, LINE, arid=5)) for port in range(NUM_PORTS)]
        seen = [(await task).data for task in reads]
        for port in range(NUM_PORTS):
            seen.append((await env.read(port, address, LINE, arid=6)).data)
        kept = seen[0]
        if kept not in candidates:
            env.scoreboard.error(f"round {round_index}: line {address:#x} holds a value of no admission order")
        if any(value != kept for value in seen):
            env.scoreboard.error(f"round {round_index}: reads of line {address:#x} after all four writes disagree")

        # Write part of the line once more and check it lands on the kept value
        offset = rng.randrange(LINE)
        data = random_bytes(rng, rng.randint(1, LINE - offset))
        await env.write(rng.randrange(NUM_PORTS), address + offset, data, awid=7)
        kept = merged(kept, offset, data)
        value = (await env.read(rng.randrange(NUM_PORTS), address, LINE, arid=7)).data
        if value != kept:
            env.scoreboard.error(f"round {round_index}: a later partial write of line {address:#x} did not "
                                 f"land on the kept value")
        agreed[address // LINE] = kept
        env.log.info("round %d: line %#x, AWs in one edge, %d possible values, all %d reads agree", round_index,
                     address, len(candidates), len(seen))

    # Check the device holds what the reads returned
    await env.drain()
    await env.wait_idle()
    for line, value in agreed.items():
        burst = env.device_burst(line)
        if burst is None:
            env.scoreboard.error(f"the device holds nothing for line {line * LINE:#x}")
            continue
        data, status, _, _ = ecc.decode_burst(burst)
        if status != ecc.CLEAN or bytes(data) != value:
            env.scoreboard.error(f"the device holds line {line * LINE:#x} decoded {status}, "
                                 f"not the value the reads returned")
    env.log.info("device contents of %d lines compared", len(agreed))
    env.finish()


def list_acknowledge(env):
    """K of the replay registers as programmed, which a RESET entry waits for after an MRW."""
    replay = env.reg_values.get("REPLAY_CFG", env.regmap["REPLAY_CFG"].reset)
    latency = env.regmap.get_field("REPLAY_CFG", "ALERT_LATENCY", replay)
    return acknowledge_cycles(latency, env.phy.dimm.timing.CWL)


async def watch_reset_level(env, on_change):
    """Report every change of dfi_reset_n as (cycle, level)."""
    level = resolve(env.dut.dfi_reset_n)
    while True:
        await RisingEdge(env.dut.clk)
        now = resolve(env.dut.dfi_reset_n)
        if now != level:
            on_change(env.now(), now)
            level = now


async def run_list(env, entries, limit=20000):
    """Load and start a command list and return INIT_STATUS once BUSY clears."""
    regmap = env.regmap
    for index, entry in enumerate(entries):
        await env.write_reg(f"SEQ{index}_ENTRY", entry)
    await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", START=1))
    start = env.now()
    while env.now() - start < limit:
        status = regmap.unpack("INIT_STATUS", await env.read_reg("INIT_STATUS"))
        if not status["BUSY"]:
            return status
    env.scoreboard.error(f"INIT_STATUS.BUSY still 1 after {limit} cycles")
    return status


@cocotb.test()
async def reset_inside_command_list(dut):
    """A reset in the reset pulse and in the MRWs of the command list stops it; the list then runs again whole."""
    env = Env(dut, "list_reset")
    log = EdgeLog(env)
    regmap = env.regmap
    rng = random.Random(2237)

    # Reset inside the WAIT after RESET 0, then inside the MRWs
    for label, delay in (("in the reset pulse", 200), ("among the MRWs", 560)):
        await env.bring_up(skip_init=False)
        for index, entry in enumerate(BRING_UP):
            await env.write_reg(f"SEQ{index}_ENTRY", entry)
        await env.write_reg("INIT_CTRL", regmap.pack("INIT_CTRL", START=1))
        await env.cycles(delay)
        status = regmap.unpack("INIT_STATUS", await env.read_reg("INIT_STATUS"))
        env.log.info("%s: INIT_STATUS %s, resetting", label, status)
        if not status["BUSY"]:
            env.scoreboard.error(f"{label}: the list was not running when reset was applied")
        low, high, done, _ = await pulse_reset(env, log, 2, lambda: None)

        # Check the list left nothing behind
        await check_registers_at_reset(env, label)
        await env.cycles(500)
        log.stop()
        activity = [(cycle, what) for cycle, what in log.dfi if cycle > low]
        if activity:
            env.scoreboard.error(f"{label}: DFI activity after reset before the list was started again: "
                                 f"{activity[:6]}")
        raised = sorted({name for cycle, loud in log.loud.items() if cycle > low for name in loud
                         if name in DRAM_RESET_OUTPUTS})
        if raised:
            env.scoreboard.error(f"{label}: {', '.join(raised)} rose after reset before CTRL was written")

        # Bring up again and run the whole list under the checker
        await env.bring_up(reset=False, skip_init=False)
        checker = InitChecker(BRING_UP, log=env.log, acknowledge=list_acknowledge(env))
        env.phy.command_listeners.append(checker.command)
        watcher = cocotb.start_soon(watch_reset_level(env, checker.reset_level))
        status = await run_list(env, BRING_UP)
        watcher.cancel()
        env.phy.command_listeners.remove(checker.command)
        env.phy.dimm.set_enabled(env.now())
        expected = {"BUSY": 0, "DONE": 1, "ERR": 0, "POINTER": BRING_UP.index(seq_done())}
        if status != expected:
            env.scoreboard.error(f"{label}: INIT_STATUS {status} after the list ran again, expected {expected}")
        for text in checker.finish():
            env.scoreboard.error(f"{label}: command list: {text}")

        # Move a line
        address = line_address(subch=rng.randrange(2), rank=rng.randrange(2), bg=rng.randrange(8), row=9, col=3)
        data = random_bytes(rng, LINE)
        await env.write(0, address, data, awid=1)
        result = await env.read(1, address, LINE, arid=1)
        if result.data != data:
            env.scoreboard.error(f"{label}: line {address:#x} read back other data after the list ran again")
        await env.drain()
    env.finish()


STOP_MIX = RandomMix(base=0x08000000, span=1 << 18, read_share=0.5, max_bytes=256, outstanding=8)


async def settle_after_reset(env, log, label, low, rng):
    """Check the registers, the DFI and a static write after reset, then bring the block up and run traffic."""
    regmap = env.regmap
    timing = next(name for name in regmap.registers if name.startswith("T_") and regmap[name].static)
    await check_registers_at_reset(env, label)
    await env.write_reg(timing, expected_reset(regmap[timing]))
    await env.cycles(200)
    log.stop()
    activity = [(cycle, what) for cycle, what in log.dfi if cycle > low]
    if activity:
        env.scoreboard.error(f"{label}: DFI activity after reset before the block was enabled: {activity[:6]}")
    await env.bring_up(reset=False)
    tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 12, STOP_MIX))
             for port in range(NUM_PORTS)]
    await Combine(*tasks)
    await env.drain()


async def mode_write_then_reset(env, log, low_edges, rng):
    """Reset while an MRW_CMD is busy; no MRW may issue after it until MRW_CMD is written again, which issues all."""
    regmap = env.regmap
    label = f"reset of {low_edges} edges after an MRW_CMD write"
    value = regmap.pack("MRW_CMD", ADDR=0x0D, DATA=0x5A, RANKS=3, SUBCH=3)
    await env.write_reg("MRW_CMD", value)
    status = regmap.unpack("MRW_STATUS", await env.read_reg("MRW_STATUS"))
    if not status["BUSY"]:
        env.scoreboard.error(f"{label}: MRW_STATUS.BUSY is 0 before the reset")
    low, _, _, _ = await pulse_reset(env, log, low_edges, lambda: None)
    await settle_after_reset(env, log, label, low, rng)

    # Check no MRW came after the reset, then that a new MRW_CMD issues exactly its four MRWs
    seen = [len(sub.mode_writes) for sub in env.phy.dimm.subch]
    if any(seen):
        env.scoreboard.error(f"{label}: {seen} MRWs issued after the reset before MRW_CMD was written again")
    await env.write_reg("MRW_CMD", value)
    await env.poll_field("MRW_STATUS", "BUSY", 0)
    for subch, sub in enumerate(env.phy.dimm.subch):
        got = [(rank, int(rcd), address, data) for _, rank, rcd, address, data in sub.mode_writes[seen[subch]:]]
        wanted = [(0, 0, 0x0D, 0x5A), (1, 0, 0x0D, 0x5A)]
        if got != wanted:
            env.scoreboard.error(f"{label}: a new MRW_CMD issued {got} on sub-channel {subch}, expected {wanted}")
    env.log.info("%s: no MRW after the reset, and a new MRW_CMD issued its MRWs on both sub-channels", label)


@cocotb.test()
async def reset_while_stopping_and_after_mode_write(dut):
    """A reset while the block stops, and one while an MRW_CMD is busy, leave no stop and no MRW behind."""
    env = Env(dut, "stop_reset")
    log = EdgeLog(env)
    regmap = env.regmap
    rng = random.Random(2239)
    await env.bring_up()

    # Clear ENABLE under traffic and reset while the block stops
    label = "reset while stopping"
    tasks = [cocotb.start_soon(random_traffic(env, port, random.Random(rng.random()), 200, STOP_MIX))
             for port in range(NUM_PORTS)]
    await env.cycles(300)
    await env.write_reg("CTRL", regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1))
    env.phy.dimm.stop_scheduling(env.now())
    env.enabled = False
    status = regmap.unpack("STATUS", await env.read_reg("STATUS"))
    env.log.info("%s: STATUS %s after ENABLE was cleared with %d bursts outstanding", label, status,
                 env.scoreboard.outstanding())
    if not status["STOPPING"]:
        env.scoreboard.error(f"{label}: STATUS.STOPPING is 0 right after ENABLE was cleared under traffic")
    low, _, _, _ = await pulse_reset(env, log, 2, lambda: None)
    for task in tasks:
        await task
    await settle_after_reset(env, log, label, low, rng)

    # Write MRW_CMD and reset while it is busy
    await mode_write_then_reset(env, log, 2, rng)
    env.finish()


@cocotb.test()
async def one_edge_reset_while_mode_write_busy(dut):
    """A reset pulse of one edge while an MRW_CMD is busy leaves no MRW behind."""
    env = Env(dut, "mrw_one_edge")
    log = EdgeLog(env)
    await env.bring_up()
    await mode_write_then_reset(env, log, 1, random.Random(2243))
    env.finish()


def cycles_of(tck):
    return -(-tck // 4)


def dependency_bound(timing, batch_min):
    """Cycles from a younger read's AR to the WR of the write it waits on, from the starved-request rules.

    The read is admitted and the write is starved, the rules act from the fourth cycle after, the read
    batch ends after BATCH_MIN column commands, turns, and the bank is closed and opened for the write.
    """
    close = cycles_of(max(timing["RAS"], timing["RTP"], timing["CWL"] + 8 + timing["WR"]))
    turn = cycles_of(max(timing["RDWR"], timing["CWL"] + 8 + timing["WTR_L"]))
    column = cycles_of(max(timing["CCD_L"], timing["CCD_L_WR"]))
    admission = 16
    return admission + 4 + batch_min * column + turn + close + cycles_of(timing["RP"]) + cycles_of(timing["RCD"]) + 8


async def read_row_stream(env, port, rng, bank, row, stop):
    """Keep eight reads of one row in flight on one port until stop is set."""
    window = Outstanding(8)
    while not stop["now"]:
        await window.admit()
        address = line_address(**bank, row=row, col=rng.randrange(64, 128))
        window.add(env.masters[port].init_read(address, LINE, arid=rng.randrange(8)))
    await window.finish()


@cocotb.test()
async def write_starved_by_a_younger_read_of_its_line(dut):
    """A write behind a row-hit read stream issues within the starved bound once a read of its line waits on it."""
    env = Env(dut, "starved_by_read")
    regmap = env.regmap
    batch_min = 4
    await env.bring_up(registers={
        "REFRESH": regmap.pack("REFRESH", ENABLE=0, POSTPONE_MAX=4, PULLIN_MAX=4),
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=8000),
        "BATCH": regmap.pack("BATCH", WR_HIGH=24, WR_LOW=4, BATCH_MIN=batch_min),
        "BATCH_LIMIT": regmap.pack("BATCH_LIMIT", RD_MAX=255, WR_MAX=32, CYCLES_MAX=4095),
    })
    rng = random.Random(2251)
    bank = {"subch": 0, "rank": 0, "bg": 3, "bank": 2}
    bound = dependency_bound(regmap.timing_tck(), batch_min)
    writes = {}

    def on_command(subch, t, command):
        if command.kind == Cmd.WR and (subch, command.rank, command.bg, command.bank) == tuple(bank.values()):
            writes.setdefault(command.col // COLUMN_STEP, t // 4)

    env.phy.command_listeners.append(on_command)
    stop = {"now": False}
    streams = [cocotb.start_soon(read_row_stream(env, port, random.Random(rng.random()), bank, 40, stop))
               for port in (1, 2, 3)]
    await env.cycles(300)

    # Alternate a lone write with a write that a read of its line follows at once
    lone = []
    followed = []
    for round_index in range(6):
        column = 2 * round_index
        address = line_address(**bank, row=41 + round_index, col=column)
        data = random_bytes(rng, LINE)
        await env.write(0, address, data, awid=1)
        answered = env.now()
        if round_index % 2:
            result = await env.read(0, address, LINE, arid=2)
            if result.data != data:
                env.scoreboard.error(f"round {round_index}: line {address:#x} read back other data")
        while column not in writes and env.now() - answered < 4 * bound:
            await env.cycles(8)
        latency = writes[column] - answered if column in writes else None
        (followed if round_index % 2 else lone).append(latency)
        env.log.info("round %d: %s, WR of line %#x %s", round_index,
                     "a read of the line sent at the B" if round_index % 2 else "the write alone", address,
                     "not seen" if latency is None else f"{latency} cycles after its B")
    stop["now"] = True
    await Combine(*streams)
    await env.drain()

    # Compare with the bound, and check that the stream held a lone write back past it
    env.log.info("lone writes waited %s cycles, followed writes %s, bound %d", lone, followed, bound)
    late = [latency for latency in followed if latency is None or latency > bound]
    if late:
        env.scoreboard.error(f"writes that a read of their line waited on issued {late} cycles after their B, "
                             f"beyond the bound of {bound}")
    if all(latency is not None and latency <= bound for latency in lone):
        env.scoreboard.error(f"every lone write issued within the bound ({lone}), so the case does not show the rule")
    env.finish()

"""Read data after a failed replay."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.faults import fault_mask
from mdc_tb.phy import resolve
from mdc_tb.rcd import fit
from mdc_tb.traffic import Outstanding, random_bytes
from test_top_replay import FailedResponses, bring_up, line_address, tck, wait_for
from test_top_replay_drain import check_drained, preload

# A failed assertion of the design ends the simulator with an error, which fails its whole module,
# so this case has a module of its own

LINE = 64
LATENCY = 16
IN_FLIGHT = 8
FAULT_AFTER_CYCLES = 1000
TRAFFIC_CYCLES = 1600
URGENT_PORT = 3
RANK_1_CYCLES = 100
ROUNDS = ((16, 0), (1, 0), (16, 2), (4, 1))
CORRECTED_SHARE = 0.2
REREAD_SHARE = 0.3
COUNTERS = ("CORRECTED", "RETRY_GOOD", "SCRUB_CORRECTED", "UNCORR")


def registers(regmap):
    """Power-down after 24 idle cycles, a scrub line every 12 cycles over rows 0 and 1, and no device marking."""
    return {
        "PD_IDLE": 24,
        "SCRUB_CTRL": regmap.pack("SCRUB_CTRL", INTERVAL=12, PROMOTE=4),
        "SCRUB_ROWS": regmap.pack("SCRUB_ROWS", LAST=1),
        "ERR_CTRL": regmap.pack("ERR_CTRL", MARK_COUNT=0),
    }


def line_pool():
    """Lines of rows 0 and 1 of bank 0 in every bank group, both ranks and both sub-channels."""
    pool = {0: [], 1: []}
    for rank in range(2):
        for subch in range(2):
            for bg in range(8):
                for row in range(2):
                    for col in range(4):
                        pool[rank].append(line_address(subch=subch, rank=rank, bg=bg, row=row, col=col))
    return pool


class Faults:
    """Persistent correctable faults on some lines, and an uncorrectable first read on others."""

    def __init__(self, env, rng, addresses):
        self.env = env
        self.rng = rng
        self.corrected = set(rng.sample(addresses, int(CORRECTED_SHARE * len(addresses))))
        self.planted = set()
        for address in self.corrected:
            device, key = self.where(address)
            device.add_line_fault(key, fault_mask(rng, [rng.randrange(10)], "corrected", range(4)))

    def where(self, address):
        subch, key = self.env.device_key(address // LINE)
        return self.env.phy.dimm.subch[subch], key

    def before_read(self, address):
        """Make the next read of a line uncorrectable now and then, so that the block reads it again."""
        # Plant a line only once, because a second fault could meet the re-read of the first
        if address in self.corrected or address in self.planted or self.rng.random() >= REREAD_SHARE:
            return
        device, key = self.where(address)
        device.add_line_fault(key, fault_mask(self.rng, self.rng.sample(range(10), 2), "uncorrectable"),
                              transient=True)
        self.planted.add(address)


async def mixed_port(env, port, rng, pool, faults, until):
    """Reads of one or two lines, partial writes and full writes over the pool until a cycle."""
    master = env.masters[port]
    window = Outstanding(IN_FLIGHT)
    while env.now() < until:
        await window.admit()

        # Use rank 1 in one stretch of every four, so that it can refresh and power down between them
        lines = pool[1] if (env.now() // RANK_1_CYCLES) % 4 == 1 and rng.random() < 0.5 else pool[0]
        address = rng.choice(lines)
        identifier = rng.randrange(4)
        choice = rng.random()
        if choice < 0.4:
            faults.before_read(address)
            window.add(master.init_read(address, LINE * rng.randint(1, 2), arid=identifier))
        elif choice < 0.75:
            faults.before_read(address)
            size = rng.randrange(6)
            offset = rng.randrange(LINE - 8)
            length = rng.randint(1, LINE - offset - 1)
            window.add(master.init_write(address + offset, random_bytes(rng, length), awid=identifier, size=size))
        else:
            window.add(master.init_write(address, random_bytes(rng, LINE), awid=identifier))
    await window.finish()


async def toggle_urgent(env, rng, until):
    """Raise and drop the urgency of one port in runs of 20 to 80 cycles."""
    dut = env.dut
    while env.now() < until:
        dut.urgent.value = (1 << URGENT_PORT) if rng.random() < 0.5 else 0
        await env.cycles(rng.randint(20, 80))
    dut.urgent.value = 0


def read_then_command(start, cycles):
    """Picker for the first command after a delivered RD of sub-channel B, in its cycle or up to cycles later."""
    state = {"read": None}

    def pick(seen):
        if seen.t < start:
            return False
        read = state["read"]
        if read is not None and 0 < seen.t - read and seen.t // PHASES - read // PHASES <= cycles:
            return True
        if seen.subch == 1 and seen.command.kind == Cmd.RD:
            state["read"] = seen.t
        return False

    return pick


async def count_late_data(env, rcd, counts):
    """Count the cycles in which the PHY returns read data from cycle A + 1 of the failed replay on."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        valid = resolve(dut.dfi_rddata_valid) or 0
        if rcd.failed and valid and env.now() > rcd.failed_at:
            counts.append(env.now() - rcd.failed_at)


@cocotb.test()
async def data_returned_after_failure(dut):
    """Data of reads delivered just before a failing ALERT returns after it, beside ECC, scrub and power."""
    env = Env(dut, "late_data")
    rcd = fit(env, LATENCY, limit=1)
    failed = FailedResponses(env, rcd)
    rng = random.Random(3301)
    late = []
    cocotb.start_soon(count_late_data(env, rcd, late))
    for number, (latency, cycles) in enumerate(ROUNDS):
        await bring_up(env, rcd, latency=latency, limit=1, registers=registers(env.regmap))
        failed.beats = failed.responses = 0
        late.clear()

        # Fill the lines and plant the faults
        pool = line_pool()
        preload(env, rng, pool[0] + pool[1])
        faults = Faults(env, rng, pool[0] + pool[1])
        env.log.info("round %d: L %d, bad command up to %d cycles after an RD of sub-channel B, %d lines, %d with "
                     "a correctable fault on every read", number, latency, cycles, len(pool[0]) + len(pool[1]),
                     len(faults.corrected))

        # Run the traffic and fail the replay after an RD of sub-channel B
        until = env.now() + TRAFFIC_CYCLES
        tasks = [cocotb.start_soon(mixed_port(env, port, random.Random(rng.random()), pool, faults, until))
                 for port in range(4)]
        tasks.append(cocotb.start_soon(toggle_urgent(env, random.Random(rng.random()), until)))
        rcd.add_fault(read_then_command(tck(env) + PHASES * FAULT_AFTER_CYCLES, cycles))
        await wait_for(env, lambda: rcd.failed, 2 * FAULT_AFTER_CYCLES, "the failed replay")
        for event in rcd.epoch():
            env.log.info("round %d: bad %s %s in cycle %d phase %d, replay fails at cycle %d with %d bursts "
                         "outstanding", number, "AB"[event.bad_subch], event.bad_kind, event.bad_cycle,
                         event.bad % PHASES, rcd.failed_at, env.scoreboard.outstanding())

        # Stop the scrubber once the traffic ends, so that the block can go idle
        await wait_for(env, lambda: env.now() >= until, TRAFFIC_CYCLES, "the end of the traffic")
        await env.write_reg("SCRUB_CTRL", env.regmap.pack("SCRUB_CTRL", INTERVAL=0))

        # Wait for the traffic and check what came after the failure
        await check_drained(env, rcd, failed, tasks)
        env.log.info("round %d: read data from cycle A + 1 on in cycles A + %s", number, late)
        if not late:
            env.scoreboard.error(f"round {number}: the PHY returned no read data after cycle A")

        # Check that the round reached every kind of access, and that the failure counted no error
        counts = {name: 0 for name in COUNTERS}
        for subch in range(2):
            for name in COUNTERS:
                counts[name] += await env.read_reg(f"ERRCNT{subch}_{name}")
        entries = sum(sub.stats.get("PDE", 0) for sub in env.phy.dimm.subch)
        env.log.info("round %d: %d lines given an uncorrectable next read, error counts %s, %d power-down entries",
                     number, len(faults.planted), counts, entries)
        if counts["UNCORR"]:
            env.scoreboard.error(f"round {number}: ERRCNT_UNCORR counts {counts['UNCORR']}, but only the failed "
                                 f"replay ended reads with an error")
        if not (counts["CORRECTED"] and counts["RETRY_GOOD"] and counts["SCRUB_CORRECTED"] and entries):
            env.scoreboard.error(f"round {number}: the traffic missed a corrected line, a re-read, a corrected "
                                 f"scrub line or a power-down entry")
        env.finish()

"""Draining after a failed replay."""

import random

import cocotb
from cocotb.triggers import RisingEdge

from mdc_tb import ecc
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.phy import resolve
from mdc_tb.rcd import fit, on_command
from mdc_tb.refmodel import LINE_MASK_ALL, RESP_NAMES, RESP_SLVERR
from mdc_tb.scoreboard import COMPLETION_LIMIT
from mdc_tb.traffic import Outstanding, random_bytes
from test_top_replay import bring_up, check_registers, complete_all, line_address, log_events, nth_column, seed, \
    tck, wait_all, wait_for

LINE = 64
PAGE = 4096
LATENCY = 16
BASE = 0x0100_0000
LINES = 4096
IN_FLIGHT = 6
IDS = (0, 1, 2, 3)
FAULT_AFTER_CYCLES = 300
TRAFFIC_CYCLES = 1500
STREAM_FAULTS = (4, 6, 8, 10, 12, 14)
FAILED_AFTER = 2


class Presented:
    """First cycle and payload of the beat on one VALID and READY channel."""

    def __init__(self, name, valid, ready, fields, error):
        self.name = name
        self.valid = valid
        self.ready = ready
        self.fields = fields
        self.error = error
        self.last = None
        self.waiting = None
        self.taken = None
        self.held = 0

    def clear(self):
        self.last = None
        self.waiting = None
        self.taken = None

    def sample(self, now):
        valid = resolve(self.valid)
        ready = resolve(self.ready)
        payload = tuple(resolve(handle) for handle in self.fields)
        self.last = now
        if not valid:
            if self.waiting is not None:
                self.error(f"{self.name}: VALID fell in cycle {now} before READY took the beat presented in cycle "
                           f"{self.waiting[0]}")
            self.waiting = None
            return

        # Keep the first cycle of a beat that waits for READY
        if self.waiting is None:
            first = now
        else:
            first, before = self.waiting
            if payload != before:
                self.error(f"{self.name}: beat presented in cycle {first} changed in cycle {now} before READY, "
                           f"{before} then {payload}")
        if ready:
            self.taken = (now, first)
            self.waiting = None
            if first < now:
                self.held += 1
        else:
            self.waiting = (first, payload)

    def first_cycle(self, now):
        """First cycle of the beat taken in cycle now, or None if the watch missed it."""
        if self.last == now:
            if self.taken is not None and self.taken[0] == now:
                return self.taken[1]
            return None
        if self.last == now - 1:
            return now if self.waiting is None else self.waiting[0]
        return None


class ResponsesAfterFailure:
    """Response rules after a failed replay, judged in the cycle in which each beat or B is first presented.

    The ALERT edge is taken from dfi_alert_n, so A is the cycle after it. A beat or B first presented in
    cycle A + 2 or later, when REPLAY_STATUS.FAILED reads 1, must carry SLVERR with R data 0. One presented
    earlier and still waiting for READY then must complete unchanged, so the scoreboard checks it as usual.
    """

    def __init__(self, env, rcd):
        self.env = env
        self.rcd = rcd
        self.beats = 0
        self.responses = 0
        self.crossed = 0
        self.edges = []
        self.irq_rise = None
        self.alert_before = 1
        dut = env.dut
        self.r_watch = []
        self.b_watch = []
        for port in env.scoreboard.ports:
            prefix = f"s{port.index}_axi_"
            self.r_watch.append(Presented(
                f"port {port.index} R", getattr(dut, prefix + "rvalid"), getattr(dut, prefix + "rready"),
                [getattr(dut, prefix + name) for name in ("rid", "rresp", "rdata", "rlast")], port.error))
            self.b_watch.append(Presented(
                f"port {port.index} B", getattr(dut, prefix + "bvalid"), getattr(dut, prefix + "bready"),
                [getattr(dut, prefix + name) for name in ("bid", "bresp")], port.error))
            port.check_beat = self.wrap_beat(port, port.check_beat)
            for monitor in env.scoreboard.monitors:
                if monitor.queue.callback == port.on_b:
                    monitor.queue.callback = self.wrap_b(port, port.on_b)
        cocotb.start_soon(self.watch())

    @property
    def alert_cycle(self):
        """Cycle A of the first ALERT edge since reset, as dfi_alert_n shows it."""
        return self.edges[0][0] + 1 if self.edges else None

    @property
    def first_checked(self):
        if not self.rcd.failed or self.alert_cycle is None:
            return None
        return self.alert_cycle + FAILED_AFTER

    async def watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            now = self.env.now()
            if resolve(dut.rst_n) != 1:
                for channel in self.r_watch + self.b_watch:
                    channel.clear()
                self.edges = []
                self.irq_rise = None
                self.alert_before = 1
                continue

            # Record the ALERT falling edges and the first cycle of irq
            alert = resolve(dut.dfi_alert_n)
            for phase in range(PHASES):
                level = 1 if alert is None else (alert >> phase) & 1
                if not level and self.alert_before:
                    self.edges.append((now, phase))
                self.alert_before = level
            if self.irq_rise is None and resolve(dut.irq) == 1:
                self.irq_rise = now

            for channel in self.r_watch + self.b_watch:
                channel.sample(now)

    def judged(self, first):
        checked = self.first_checked
        return checked is not None and first >= checked

    def wrap_beat(self, port, original):
        watch = self.r_watch[port.index]

        def check_beat(burst, index, data, resp, now):
            first = watch.first_cycle(now)
            if first is None:
                port.error(f"R beat {index} of AR {burst.address:#x} id {burst.arid:#x} taken in cycle {now} "
                           f"with no cycle of presentation seen")
                return
            if self.judged(first):
                self.beats += 1
                if resp != RESP_SLVERR or data:
                    port.error(f"R beat {index} of AR {burst.address:#x} id {burst.arid:#x} presented in cycle "
                               f"{first} (A + {first - self.alert_cycle}) and taken in cycle {now}: "
                               f"{RESP_NAMES.get(resp, resp)} with data {data:#x}, expected SLVERR and 0")
                return
            if self.first_checked is not None and now >= self.first_checked:
                self.crossed += 1
            original(burst, index, data, resp, now)

        return check_beat

    def wrap_b(self, port, original):
        watch = self.b_watch[port.index]

        def on_b(transfer):
            now = self.env.now()
            first = watch.first_cycle(now)
            if first is None:
                port.error(f"B taken in cycle {now} with no cycle of presentation seen")
            elif self.judged(first) and port.writes:
                burst = port.writes[0]
                burst.expected_resp = RESP_SLVERR
                self.responses += 1

                # Report a wrong BRESP here with its cycles, and let the scoreboard take the burst as it came
                resp = int(transfer.bresp) if transfer.bresp.is_resolvable else None
                if resp != RESP_SLVERR:
                    port.error(f"B id {burst.awid:#x} for AW {burst.address:#x} presented in cycle {first} "
                               f"(A + {first - self.alert_cycle}) and taken in cycle {now}: "
                               f"{RESP_NAMES.get(resp, resp)}, expected SLVERR")
                    if resp is not None:
                        burst.expected_resp = resp
            elif self.first_checked is not None and now >= self.first_checked:
                self.crossed += 1
            original(transfer)

        return on_b

    def check_flag(self):
        """Check A against the RCD model and that irq, enabled for REPLAY_FAIL only, rises in cycle A + 2."""
        env = self.env
        held = sum(channel.held for channel in self.r_watch + self.b_watch)
        env.log.info("ALERT edges %s, A %s, irq from cycle %s, first judged cycle %s, %d beats and B held for "
                     "READY, %d presented before and taken after", self.edges, self.alert_cycle, self.irq_rise,
                     self.first_checked, held, self.crossed)
        if self.alert_cycle is None:
            env.scoreboard.error("no ALERT falling edge was seen on dfi_alert_n, so A is unknown and nothing "
                                 "after the failure was judged")
            return
        if not self.rcd.failed or self.rcd.failed_at != self.alert_cycle:
            env.scoreboard.error(f"A is cycle {self.alert_cycle} on dfi_alert_n, the RCD model failed the replay "
                                 f"at cycle {self.rcd.failed_at}")
        expected = self.alert_cycle + FAILED_AFTER
        if self.irq_rise != expected:
            env.scoreboard.error(f"irq with INT_ENABLE.REPLAY_FAIL rose in cycle {self.irq_rise}, expected "
                                 f"A + {FAILED_AFTER} = {expected}")


def random_incr(rng, base=BASE, lines=LINES):
    """An INCR burst of 1 to 16 beats of any size and alignment that stays inside its 4 KB page."""
    size = rng.randrange(6)
    beat = 1 << size
    address = base + rng.randrange(lines * LINE)
    length = rng.randint(1, 16) * beat - address % beat
    length = min(length, PAGE - address % PAGE)
    return address, length, size


async def random_port(env, port, rng, until):
    """Keep six random bursts in flight on a port, half of them reads, until a cycle."""
    master = env.masters[port]
    window = Outstanding(IN_FLIGHT)
    while env.now() < until:
        await window.admit()
        address, length, size = random_incr(rng)
        identifier = rng.choice(IDS)
        if rng.random() < 0.5:
            window.add(master.init_read(address, length, arid=identifier, size=size))
        else:
            window.add(master.init_write(address, random_bytes(rng, length), awid=identifier, size=size))
    await window.finish()


def preload(env, rng, addresses):
    """Place random clean lines in the device model and the reference model, as if written long ago."""
    lines = {address // LINE: random_bytes(rng, LINE) for address in addresses}
    for line, data in lines.items():
        subch, key = env.device_key(line)
        env.phy.dimm.subch[subch].memory[key] = ecc.encode_line(data)
    records = env.model.start_write(-1, 0, {line: (LINE_MASK_ALL, ecc.line_to_int(data))
                                            for line, data in lines.items()})
    env.model.end_write(records, 0)


async def check_drained(env, rcd, failed, tasks, writes=True):
    """Wait for every burst to complete and check the failure as the ports and registers show it."""
    ended = await wait_for(env, lambda: all(task.done() for task in tasks), COMPLETION_LIMIT,
                           "the completion of every burst sent")
    env.log.info("every burst sent has completed by cycle %d", env.now())
    if ended and await complete_all(env, COMPLETION_LIMIT, "after the traffic stopped"):
        await env.drain()
        await env.wait_idle()
        env.log.info("idle at cycle %d", env.now())
    else:
        await complete_all(env, 16, "after the traffic stopped")

    # Check the failure and the responses after it
    log_events(env, rcd, rcd.epoch())
    env.log.info("after the failure at cycle %s: %d R beats and %d B checked for SLVERR", rcd.failed_at,
                 failed.beats, failed.responses)
    if len(rcd.epoch()) != 1 or not rcd.failed:
        env.scoreboard.error(f"expected the first ALERT to fail the replay, got {len(rcd.epoch())} ALERTs, "
                             f"failed {rcd.failed}")
    if not failed.beats or (writes and not failed.responses):
        env.scoreboard.error(f"only {failed.beats} R beats and {failed.responses} B came after the failure")
    await check_registers(env, rcd)


async def random_case(dut, name, default_seed):
    """Random bursts on four ports, with bad parity on the first command after 300 cycles of traffic."""
    env = Env(dut, name)
    rcd = fit(env, LATENCY, limit=1)
    await bring_up(env, rcd, latency=LATENCY, limit=1)
    failed = ResponsesAfterFailure(env, rcd)
    await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", REPLAY_FAIL=1))
    run_seed = seed(default_seed)
    env.log.info("seed %d", run_seed)
    rng = random.Random(run_seed)

    # Start the traffic and fail the replay at the first ALERT
    start = env.now()
    until = start + TRAFFIC_CYCLES
    tasks = [cocotb.start_soon(random_port(env, port, random.Random(rng.random()), until)) for port in range(4)]
    rcd.add_fault(on_command(after=tck(env) + PHASES * FAULT_AFTER_CYCLES))
    await wait_for(env, lambda: rcd.failed, 2 * FAULT_AFTER_CYCLES, "the failed replay")
    env.log.info("replay fails at cycle %s with %d bursts outstanding", rcd.failed_at, env.scoreboard.outstanding())

    # Let the traffic run on, then wait for every burst
    await wait_for(env, lambda: env.now() >= until, TRAFFIC_CYCLES, "the end of the traffic")
    env.log.info("traffic stopped at cycle %d with %d bursts outstanding", env.now(), env.scoreboard.outstanding())
    await check_drained(env, rcd, failed, tasks)
    failed.check_flag()
    env.finish()


@cocotb.test()
async def random_bursts_seed_1(dut):
    """Random bursts of 1 to 16 beats on four ports, and the first ALERT fails the replay (seed 1)."""
    await random_case(dut, "drain_seed_1", 1)


@cocotb.test()
async def random_bursts_seed_2(dut):
    """The same on seed 2."""
    await random_case(dut, "drain_seed_2", 2)


@cocotb.test()
async def random_bursts_seed_3(dut):
    """The same on seed 3."""
    await random_case(dut, "drain_seed_3", 3)


@cocotb.test()
async def random_bursts_seed_13(dut):
    """The same on seed 13."""
    await random_case(dut, "drain_seed_13", 13)


@cocotb.test()
async def streamed_reads_of_one_port(dut):
    """Port 1 streams reads from open rows of sub-channel B, and an RD among them fails the replay."""
    env = Env(dut, "drain_one_port")
    rcd = fit(env, LATENCY, limit=1)
    rng = random.Random(3201)
    master = env.masters[1]
    failed = ResponsesAfterFailure(env, rcd)
    for number, position in enumerate(STREAM_FAULTS):
        await bring_up(env, rcd, latency=LATENCY, limit=1)
        await env.write_reg("INT_ENABLE", env.regmap.pack("INT_ENABLE", REPLAY_FAIL=1))
        failed.beats = failed.responses = failed.crossed = 0

        # Fill one row of every bank group of sub-channel B
        row = 100 + number
        addresses = [line_address(subch=1, bg=bg, row=row, col=col) for bg in range(8) for col in range(8)]
        preload(env, rng, addresses)
        rng.shuffle(addresses)

        # Stream the reads and fail the replay on one RD of the stream
        rcd.add_fault(nth_column(Cmd.RD, position, subch=1, start=tck(env)))
        env.log.info("round %d: %d reads of port 1 from row %d, parity error on RD %d of sub-channel B", number,
                     len(addresses), row, position)
        reads = [master.init_read(address, LINE, arid=index % 8) for index, address in enumerate(addresses)]
        await wait_for(env, lambda: rcd.failed, 1000, "the failed replay")
        env.log.info("round %d: replay fails at cycle %s with %d reads of port 1 accepted and not complete", number,
                     rcd.failed_at, env.scoreboard.ports[1].outstanding())
        await check_drained(env, rcd, failed, [cocotb.start_soon(wait_all(reads))], writes=False)
        failed.check_flag()
        env.finish()

"""Starved request issue bound unit tests."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_PS = 1666

# With every timing term at 0, W is the 10 cycles of the command pipeline and CYCLES_MAX
CYCLES_MAX = 30
PIPELINE = 10
W = PIPELINE + CYCLES_MAX

AGE_CAP = 6
ENTRY = 7
ADMITTED = 2
PASSED = ADMITTED + AGE_CAP + 1
ACTION_FREE = 0

INPUTS = ("enable", "freeze", "pd_idle", "sr_idle", "adm_valid", "adm_idx", "col_valid", "col_idx", "dec_valid",
          "dec_idx", "dec_action_code")


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.over = []

    async def start(self, checks_on):
        dut = self.dut
        dut.rst_n.value = 0
        dut.checks_on.value = int(checks_on)
        dut.age_cap.value = AGE_CAP
        dut.cycles_max.value = CYCLES_MAX
        dut.watch_idx.value = ENTRY
        self.drive({})
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle = 0

    def drive(self, signals):
        for name in INPUTS:
            getattr(self.dut, name).value = signals.get(name, 1 if name == "enable" else 0)

    async def play(self, plan, cycles):
        for _ in range(cycles):
            waited, bound = int(self.dut.waited.value), int(self.dut.bound.value)
            assert bound == W, f"checker bound {bound}, expected {W}"
            if waited > bound:
                self.over.append((self.cycle, waited))
            self.drive(plan.get(self.cycle, {}))
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            self.cycle += 1


def counted(signals):
    return signals.get("enable", 1) and not (signals.get("freeze") or signals.get("pd_idle")
                                             or signals.get("sr_idle"))


def build(pauses, waits):
    """Admit ENTRY, then after it passes the cap give it counted runs of the lengths in waits with the
    uncounted pauses between them. Return the plan and the cycle after the last counted run."""
    plan = {ADMITTED: {"adm_valid": 1, "adm_idx": ENTRY}}
    cycle = PASSED
    for index, length in enumerate(waits):
        cycle += length
        if index < len(pauses):
            name, value, span = pauses[index]
            for pause_cycle in range(cycle, cycle + span):
                plan[pause_cycle] = {name: value}
            cycle += span
    return plan, cycle


def describe(dut, pauses, waits):
    text = ", ".join(f"{name} {value} for {span} cycles" for name, value, span in pauses)
    dut._log.info("entry %d admitted in cycle %d, past the age cap %d from cycle %d, W %d", ENTRY, ADMITTED, AGE_CAP,
                  PASSED, W)
    dut._log.info("counted runs of %s cycles with %s between them", waits, text)


PAUSES = (
    [("freeze", 1, 20)],
    [("enable", 0, 35)],
    [("pd_idle", 16, 25), ("freeze", 1, 12), ("sr_idle", 100, 18)],
)


@cocotb.test()
async def test_long_wait_across_pauses_fires(dut):
    """A wait of more than W counted cycles with uncounted cycles in the middle must be flagged."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    failures = []
    for pauses in PAUSES:
        first = W - 5
        waits = [first] + [10] * (len(pauses) - 1) + [W]
        describe(dut, pauses, waits)
        plan, _ = build(pauses, waits)
        bench = Bench(dut)
        await bench.start(checks_on=False)
        await bench.play(plan, max(plan) + W + 10)

        # The count passes W after the counted cycle W + 1, whatever lies between
        expected, total = None, 0
        for cycle in range(PASSED, bench.cycle):
            total += bool(counted(plan.get(cycle, {})))
            if total == W + 1:
                expected = cycle + 1
                break
        flagged = bench.over[0][0] if bench.over else None
        dut._log.info("wait past W first seen in cycle %s, expected in cycle %s", flagged, expected)
        if flagged != expected:
            failures.append(f"{pauses}: wait past W seen in cycle {flagged}, expected in cycle {expected}")
    for failure in failures:
        dut._log.error("%s", failure)
    assert not failures, f"{len(failures)} of {len(PAUSES)} cases failed"


@cocotb.test()
async def test_wait_of_w_with_pauses_kept(dut):
    """A wait of exactly W counted cycles, with many uncounted cycles in it, ends in the column command
    unflagged."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    pauses = [("freeze", 1, 30), ("enable", 0, 40), ("pd_idle", 16, 25), ("sr_idle", 100, 25)]
    waits = [8, 8, 8, 8]
    waits.append(W - sum(waits))
    describe(dut, pauses, waits)
    plan, end = build(pauses, waits)

    # Issue in the last counted cycle, then free the read
    plan[end - 1] = {"col_valid": 1, "col_idx": ENTRY}
    plan[end + 20] = {"dec_valid": 1, "dec_idx": ENTRY, "dec_action_code": ACTION_FREE}
    total = sum(bool(counted(plan.get(cycle, {}))) for cycle in range(PASSED, end))
    assert total == W, f"the plan counts {total} cycles, not {W}"
    dut._log.info("column command in cycle %d after %d counted and %d uncounted cycles", end - 1, total,
                  end - PASSED - total)
    bench = Bench(dut)
    await bench.start(checks_on=True)
    await bench.play(plan, end + 30)
    dut._log.info("largest count seen %s", bench.over or "within W")
    assert not bench.over, f"wait past W seen {bench.over}"

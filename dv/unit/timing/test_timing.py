"""Unit tests of the timing engine against its own Python rule model."""

import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from timing_model import (
    ACT,
    COLUMN_KINDS,
    MRW,
    NUM_BANK,
    NUM_BG,
    NUM_RANKS,
    OUTPUT_RULES,
    PDE,
    PDX,
    PRE,
    PREAB,
    PRESB,
    RD,
    REFAB,
    REFSB,
    RFMAB,
    RFMSB,
    SRE,
    SRX,
    WR,
    Cmd,
    TimingModel,
)

ROOT = Path(__file__).resolve().parents[3]
CLOCK_PS = 1666


ROW_WEIGHTS = {
    ACT: 30,
    PRE: 20,
    PRESB: 3,
    PREAB: 3,
    REFAB: 3,
    REFSB: 3,
    RFMAB: 2,
    RFMSB: 2,
    MRW: 2,
    PDE: 2,
    PDX: 2,
    SRE: 1,
    SRX: 1,
}


def timing_layout():
    """Field names and widths of timing_cyc_t, most significant first."""
    text = (ROOT / "rtl" / "mdc_pkg.sv").read_text()
    widths = {name: int(value) for name, value in re.findall(r"localparam int (\w+_W) = (\d+);", text)}
    body = re.search(r"typedef struct packed \{([^{}]*)\}\s*timing_cyc_t;", text, re.S).group(1)
    return [(name, widths[width]) for width, name in re.findall(r"logic \[(\w+)-1:0\] (\w+);", body)]


def pack_timing(layout, values):
    bits = 0
    for name, width in layout:
        bits = (bits << width) | (values.get(name, 0) & ((1 << width) - 1))
    return bits


def rule_names():
    """Order of the rule-fault bits of the issue-point checker."""
    text = (ROOT / "rtl" / "sva" / "mdc_timing_sva.sv").read_text()
    body = re.search(r"typedef enum int \{(.*?)\}\s*rule_e;", text, re.S).group(1)
    names = re.findall(r"RULE_(\w+)", body)
    return [name.lower() for name in names]


def random_timing(rng, layout, top=14):
    values = {name: rng.randint(0, top) for name, width in layout if width == 10}
    values["faw"] = rng.randint(0, 2 * top)
    values["refab_to_any"] = rng.randint(0, 2 * top)
    values["sr_exit"] = rng.randint(0, 2 * top)
    return values


class Bench:
    def __init__(self, dut, timing, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.layout = timing_layout()
        self.model = TimingModel(timing)
        self.timing = timing
        self.cycle = 0
        self.checked = 0
        self.rules = rule_names()
        self.checker = None
        self.outputs = {}

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.tcyc_bits.value = pack_timing(self.layout, self.timing)
        dut.freeze.value = 0
        self.drive(None, None)
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        await self.reset(4)

    async def retime(self):
        """Load new rule lengths, as software does, with the engine idle and in reset."""
        await FallingEdge(self.dut.clk)
        self.drive(None, None)
        self.dut.tcyc_bits.value = pack_timing(self.layout, self.timing)
        await self.reset(3)

    async def reset(self, cycles):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.drive(None, None)
        self.dut.freeze.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        self.model.reset()

    def drive(self, col, row):
        dut = self.dut
        dut.col_valid.value = int(col is not None)
        col = col or Cmd(RD)
        dut.col_kind.value = col.kind
        dut.col_rank.value = col.rank
        dut.col_bg.value = col.bg
        dut.col_bank.value = col.bank
        dut.col_ap.value = int(col.ap)
        dut.row_valid.value = int(row is not None)
        row = row or Cmd(ACT)
        dut.row_kind.value = row.kind
        dut.row_rank.value = row.rank
        dut.row_bg.value = row.bg
        dut.row_bank.value = row.bank

    def compare_outputs(self):
        expected = self.model.expected_outputs()
        self.outputs = {}
        for name in expected:
            got = int(getattr(self.dut, name).value)
            self.outputs[name] = got
            if got != expected[name]:
                diff = got ^ expected[name]
                raise AssertionError(
                    f"cycle {self.cycle}: {name} is {got:#x}, model says {expected[name]:#x} (differ {diff:#x})"
                )
        self.checked += 1

    def compare_checker(self, col, row):
        expected = self.model.issue_faults(col, row)
        bits = int(self.checker.rule_fail.value)
        got = {name for index, name in enumerate(self.rules) if name != "num_rules" and bits >> index & 1}
        if got != expected:
            raise AssertionError(f"cycle {self.cycle}: checker flags {sorted(got)}, model says {sorted(expected)}")
        return expected

    async def step(self, col=None, row=None, freeze=False):
        """Run one cycle: check the outputs, then issue col and row."""
        await FallingEdge(self.dut.clk)
        self.compare_outputs()
        self.dut.freeze.value = int(freeze)
        self.drive(col, row)
        faults = set()
        if self.checker is not None:
            await ReadOnly()
            faults = self.compare_checker(col, row)
        if col is not None:
            self.model.record(col)
        if row is not None:
            self.model.record(row)
        self.model.advance(freeze)
        self.cycle += 1
        return faults

    def random_place(self, ranks, bgs, banks):
        return self.rng.choice(ranks), self.rng.choice(bgs), self.rng.choice(banks)

    def random_col(self, places):
        r, g, b = self.random_place(*places)
        return Cmd(self.rng.choice(COLUMN_KINDS), r, g, b, self.rng.random() < 0.25)

    def random_row(self, places, weights=None):
        weights = weights or ROW_WEIGHTS
        kinds = list(weights)
        kind = self.rng.choices(kinds, weights=[weights[k] for k in kinds])[0]
        r, g, b = self.random_place(*places)
        return Cmd(kind, r, g, b)

    async def traffic(self, cycles, legal, col_rate=0.6, row_rate=0.7, freeze_rate=0.02, places=None,
                      row_weights=None):
        """Random commands; legal traffic issues only what the model allows."""
        places = places or ([0, 1], [0, 1, 2], [0, 1])
        frozen = 0
        counts = {"col": 0, "row": 0, "frozen": 0, "faults": 0}
        for index in range(cycles):
            if frozen == 0 and self.rng.random() < freeze_rate:
                frozen = self.rng.randint(1, 12)
            if frozen:
                frozen -= 1
                counts["frozen"] += 1
                await self.step(freeze=True)
                continue
            col = row = None
            for _ in range(6):
                if self.rng.random() >= col_rate:
                    break
                candidate = self.random_col(places)
                if not legal or self.model.legal(candidate):
                    col = candidate
                    break
            for _ in range(6):
                if self.rng.random() >= row_rate:
                    break
                candidate = self.random_row(places, row_weights)
                if not legal or (self.model.legal(candidate, beside=col)
                                 and (col is None or self.model.legal(col, beside=candidate))):
                    row = candidate
                    break
            counts["col"] += col is not None
            counts["row"] += row is not None
            faults = await self.step(col, row)
            counts["faults"] += bool(faults)
            if index % 1000 == 999:
                self.dut._log.info("cycle %d: %s", self.cycle, counts)
        return counts


@cocotb.test()
async def test_directed_bank_rules(dut):
    """Activate, read and precharge one bank and watch each window close on time."""
    layout = timing_layout()
    timing = {name: 0 for name, _ in layout}
    timing.update(act_to_col=8, act_to_pre=20, act_to_act_bank=30, pre_to_act=9, rd_to_pre=6)
    bench = Bench(dut, timing, seed=1)
    await bench.start()
    dut._log.info("activate bank r0 bg1 b2")
    await bench.step(row=Cmd(ACT, 0, 1, 2))
    index = 0 * 32 + 1 * 4 + 2
    # A read issued d cycles after the activate needs d >= 8; the bit for cycle t
    # looks two cycles ahead, so it rises in the cycle six after the activate.
    seen = []
    for _ in range(24):
        await bench.step()
        seen.append((bench.outputs["bank_rd_ok"] >> index & 1, bench.outputs["bank_pre_ok"] >> index & 1))
    rd_rise = next(i for i, (rd, _) in enumerate(seen) if rd) + 1
    pre_rise = next(i for i, (_, pre) in enumerate(seen) if pre) + 1
    dut._log.info("read ready %d cycles after the activate, precharge ready %d", rd_rise, pre_rise)
    assert rd_rise == 8 - 2, rd_rise
    assert pre_rise == 20 - 2, pre_rise
    dut._log.info("checked %d cycles against the model", bench.checked)


@cocotb.test()
async def test_directed_freeze(dut):
    """A freeze in the middle of a window delays its end by exactly the frozen cycles."""
    layout = timing_layout()
    timing = {name: 0 for name, _ in layout}
    timing.update(act_to_act_bank=16, act_to_act_s=6, faw=40, pre_to_act=5)
    bench = Bench(dut, timing, seed=2)
    await bench.start()
    index = 1 * 32 + 3 * 4 + 1
    dut._log.info("activate bank r1 bg3 b1, freeze five cycles after four")
    await bench.step(row=Cmd(ACT, 1, 3, 1))
    rises = []
    for cycle in range(1, 30):
        await bench.step(freeze=(4 <= cycle < 9))
        rises.append(bench.outputs["bank_act_ok"] >> index & 1)
    rise = rises.index(1) + 1
    dut._log.info("activate ready %d cycles after the activate", rise)
    assert rise == 16 - 2 + 5, rise

    dut._log.info("four activates to rank 0, then the window")
    for g in range(4):
        await bench.step(row=Cmd(ACT, 0, g, 0))
        for _ in range(5):
            await bench.step()
    for cycle in range(30):
        await bench.step(freeze=(cycle % 7 == 3))
    dut._log.info("checked %d cycles against the model", bench.checked)


@cocotb.test()
async def test_directed_faw(dut):
    """Four activates in four cycles hold the fifth until the window has passed."""
    layout = timing_layout()
    timing = {name: 0 for name, _ in layout}
    timing.update(act_to_act_s=1, faw=12)
    bench = Bench(dut, timing, seed=3)
    await bench.start()
    dut._log.info("activate four bank groups of rank 1 in consecutive cycles")
    for g in range(4):
        await bench.step(row=Cmd(ACT, 1, g, 0))
    ready = []
    for _ in range(12):
        await bench.step()
        ready.append(bench.outputs["rank_act_ok"] >> 1 & 1)
    # Steps after the fourth activate are cycles 4, 5, ...; a fifth activate at
    # cycle c needs c >= 12, and the bit of cycle c - 2 announces it.
    rise = ready.index(1) + 4
    dut._log.info("fifth activate announced in cycle %d", rise)
    assert rise == 12 - 2, rise
    assert all(ready[rise - 4 :]), ready
    dut._log.info("checked %d cycles against the model", bench.checked)


@cocotb.test()
async def test_random_activate_storm(dut):
    """Activate-heavy traffic with short gaps so the four-activate window decides."""
    rng = random.Random(14)
    for round_index in range(3):
        timing = random_timing(rng, timing_layout(), 10)
        timing.update(act_to_act_s=rng.randint(0, 2), act_to_act_l=rng.randint(0, 3), faw=rng.randint(6, 24))
        bench = Bench(dut, timing, seed=500 + round_index)
        if round_index == 0:
            await bench.start()
        else:
            await bench.retime()
        places = (list(range(NUM_RANKS)), list(range(NUM_BG)), list(range(NUM_BANK)))
        weights = {ACT: 10, PRE: 6, PREAB: 1, MRW: 1}
        counts = await bench.traffic(1200, legal=True, places=places, row_rate=0.9, row_weights=weights)
        dut._log.info("round %d done (faw %d): %s", round_index, timing["faw"], counts)


@cocotb.test()
async def test_random_legal(dut):
    """Legal random traffic with freezes; every readiness bit matches the model."""
    rng = random.Random(11)
    for round_index, top in enumerate((6, 14, 40)):
        timing = random_timing(rng, timing_layout(), top)
        bench = Bench(dut, timing, seed=100 + round_index)
        if round_index == 0:
            await bench.start()
        else:
            await bench.retime()
        dut._log.info("round %d: rule lengths up to %d", round_index, top)
        counts = await bench.traffic(2000, legal=True)
        dut._log.info("round %d done: %s, %d cycles checked", round_index, counts, bench.checked)


@cocotb.test()
async def test_random_legal_wide(dut):
    """Legal traffic over every bank of both ranks."""
    timing = random_timing(random.Random(12), timing_layout(), 20)
    bench = Bench(dut, timing, seed=200)
    await bench.start()
    places = (list(range(NUM_RANKS)), list(range(NUM_BG)), list(range(NUM_BANK)))
    counts = await bench.traffic(3000, legal=True, places=places)
    dut._log.info("done: %s, %d cycles checked", counts, bench.checked)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears every window, and a command right after it counts."""
    timing = random_timing(random.Random(13), timing_layout(), 20)
    bench = Bench(dut, timing, seed=300)
    await bench.start()
    await bench.traffic(500, legal=True)
    dut._log.info("reset in mid-traffic")
    await bench.reset(2)
    await bench.step(col=Cmd(WR, 1, 2, 3), row=Cmd(ACT, 0, 5, 1))
    await bench.traffic(500, legal=True)
    dut._log.info("done, %d cycles checked", bench.checked)


@cocotb.test()
async def test_random_illegal(dut):
    """Unchecked random traffic; the readiness bits and the checker's faults match the model."""
    rng = random.Random(21)
    total = 0
    checker = dut.u_timing.u_timing_sva
    for round_index, top in enumerate((8, 24)):
        timing = random_timing(rng, timing_layout(), top)
        bench = Bench(dut, timing, seed=400 + round_index)
        bench.checker = checker
        if round_index == 0:
            await bench.start()
        else:
            await bench.retime()
        if round_index == 0:
            # Keep the checker counting but silence its assertions.
            checker.checks_off.value = 1
        counts = await bench.traffic(2500, legal=False, col_rate=0.5, row_rate=0.5)
        dut._log.info("round %d done: %s, %d cycles checked", round_index, counts, bench.checked)
        total += counts["faults"]
    assert total > 100, f"only {total} cycles with broken rules"
    await bench.reset(2)
    checker.checks_off.value = 0


@cocotb.test()
async def test_directed_same_bank(dut):
    """A same-bank refresh holds its own index for tRFCsb and the rank for tREFSBRD."""
    layout = timing_layout()
    timing = {name: 0 for name, _ in layout}
    timing.update(refsb_to_any=20, refsb_to_other=9, rfmsb_to_any=14, pre_to_act=4)
    bench = Bench(dut, timing, seed=5)
    await bench.start()
    dut._log.info("refresh bank index 1 of rank 0")
    await bench.step(row=Cmd(REFSB, 0, 0, 1))
    seen = []
    for _ in range(24):
        await bench.step()
        out = bench.outputs
        seen.append((out["rank_act_ok"] & 1, out["rank_refsb_ok"] & 1, out["bank_act_ok"] >> 1 & 1,
                     out["rank_ref_ok"] & 1))
    rises = [next(i for i, bits in enumerate(seen) if bits[k]) + 1 for k in range(4)]
    dut._log.info("rank activate, same-bank refresh, own index and all-bank refresh ready after %s", rises)
    assert rises == [9 - 2, 9 - 2, 20 - 2, 20 - 2], rises

    dut._log.info("refresh management of bank index 3 of rank 1, then an activate beside it")
    await bench.step(row=Cmd(RFMSB, 1, 0, 3))
    for _ in range(8):
        await bench.step()
    await bench.step(row=Cmd(ACT, 1, 2, 0))
    for _ in range(16):
        await bench.step()
    dut._log.info("checked %d cycles against the model", bench.checked)


@cocotb.test()
async def test_directed_spaced_activates(dut):
    """The spaced-activate bit follows tRRD_S and the four-activate window."""
    layout = timing_layout()
    timing = {name: 0 for name, _ in layout}
    timing.update(act_to_act_s=2, act_to_act_l=3, faw=8)
    bench = Bench(dut, timing, seed=6)
    await bench.start()
    spaced = []
    for g in range(6):
        spaced.append(bench.outputs.get("rank_act_spaced_ok", 0) & 1)
        await bench.step(row=Cmd(ACT, 0, g, 0))
        await bench.step()
    dut._log.info("spaced bit before each activate two cycles apart: %s", spaced)
    for _ in range(12):
        await bench.step()
    dut._log.info("tRRD_S of three cycles turns the spaced bit off")
    timing["act_to_act_s"] = 3
    bench.model.timing["act_to_act_s"] = 3
    await bench.retime()
    for _ in range(4):
        await bench.step()
    assert bench.outputs["rank_act_spaced_ok"] == 0, bench.outputs
    dut._log.info("checked %d cycles against the model", bench.checked)


@cocotb.test()
async def test_directed_same_bank_to_power(dut):
    """PDE, SRE and MRW wait tRFCsb after REFSB and tRFMsb after RFMSB, and the checker flags them earlier."""
    layout = timing_layout()
    timing = {name: 0 for name, _ in layout}
    timing.update(refsb_to_any=20, refsb_to_other=6, rfmsb_to_any=14)
    bench = Bench(dut, timing, seed=7)
    bench.checker = dut.u_timing.u_timing_sva
    await bench.start()
    bench.checker.checks_off.value = 1
    for kind, length in ((REFSB, 20), (RFMSB, 14)):
        dut._log.info("%s to bank index 2 of rank 1, then watch the rank's entry readiness",
                      "REFSB" if kind == REFSB else "RFMSB")
        await bench.step(row=Cmd(kind, 1, 0, 2))
        seen = []
        for _ in range(length + 4):
            await bench.step()
            seen.append(bench.outputs["rank_ref_ok"] >> 1 & 1)
        rise = seen.index(1) + 1
        dut._log.info("PDE, SRE and MRW ready %d cycles after it", rise)
        assert rise == length - 2, rise

    # Issue each early on purpose and expect the checker to name the rule
    for kind in (PDE, SRE, MRW):
        await bench.step(row=Cmd(REFSB, 0, 0, 3))
        for _ in range(3):
            await bench.step()
        faults = await bench.step(row=Cmd(kind, 0))
        dut._log.info("command %d four cycles after REFSB: checker flags %s", kind, sorted(faults))
        assert "ref_after_refsb" in faults, faults
        for _ in range(24):
            await bench.step()
    dut._log.info("checked %d cycles against the model", bench.checked)
    await bench.reset(2)
    bench.checker.checks_off.value = 0

"""Starved request checker unit tests."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_PS = 1666
COL_SHIFT = 4

# An age cap that no entry reaches in a case
AGE_CAP_HIGH = 1000

# Command, line and verdict codes of the package
ACT = 1
RD = 2
WR = 3
PRE = 4
LINE_READ = 0
LINE_WRITE = 1
ACTION_FREE = 0

# The checker's fault codes, each named after the assertion that fails on it
FAULTS = {1: "a_starved_row_kept", 2: "a_starved_row_not_auto_closed", 3: "a_starved_bank_kept"}

# One bank, the row of the held command and the other row that the starved read waits for
RANK, BG, BANK = 0, 2, 1
BANK_ID = (RANK << 5) | (BG << 2) | BANK
ROW_HELD = 0x123
ROW_OTHER = 0x2C7

# Queue entries of the held write (W1) and of the request that becomes starved (E)
W1 = 3
E = 9
W1_COL = 8
E_COL = 24

# ALERT cycle, shifts, the 4-cycle grace and the least lead of E's admission on the end of the freeze
ALERT_CYCLE = 20
SHIFTS = (8, 13, 20)
GRACE = 4
MIN_LEAD = 5

INPUTS = ("freeze", "adm_valid", "adm_idx", "adm_kind", "adm_rank", "adm_bg", "adm_bank", "adm_row", "adm_col",
          "adm_first_class", "col_valid", "col_idx", "col_kind", "col_rank", "col_bg", "col_bank", "col_col",
          "col_ap", "row_valid", "row_kind", "row_rank", "row_bg", "row_bank", "row_row", "dec_valid", "dec_idx",
          "dec_action_code", "ack_valid", "ack_idx", "out_valid", "out_idx")


class Plan:
    """Inputs of the queue and scheduler per cycle, with a line of log for each event."""

    def __init__(self):
        self.cycles = {}
        self.notes = {}

    def add(self, cycle, note, **signals):
        drive = self.cycles.setdefault(cycle, {})
        for name in signals:
            assert name not in drive, f"cycle {cycle}: {name} driven twice"
        drive.update(signals)
        if note:
            self.notes.setdefault(cycle, []).append(note)

    def admit(self, cycle, entry, kind, row, col, first_class, name):
        self.add(cycle, f"admit entry {entry} ({name}) to row {row:#x}, col {col}"
                 + (", first class" if first_class else ""),
                 adm_valid=1, adm_idx=entry, adm_kind=kind, adm_rank=RANK, adm_bg=BG, adm_bank=BANK, adm_row=row,
                 adm_col=col, adm_first_class=int(first_class))

    def activate(self, cycle, row, note):
        self.add(cycle, f"ACT row {row:#x} {note}", row_valid=1, row_kind=ACT, row_rank=RANK, row_bg=BG,
                 row_bank=BANK, row_row=row)

    def precharge(self, cycle, note):
        self.add(cycle, f"PRE {note}", row_valid=1, row_kind=PRE, row_rank=RANK, row_bg=BG, row_bank=BANK)

    def column(self, cycle, entry, kind, col, ap, note=""):
        self.add(cycle, f"{'WR' if kind == WR else 'RD'}{' with ap' if ap else ''} of entry {entry} {note}".rstrip(),
                 col_valid=1, col_idx=entry, col_kind=kind, col_rank=RANK, col_bg=BG, col_bank=BANK,
                 col_col=col << COL_SHIFT, col_ap=int(ap))

    def free_read(self, cycle, entry):
        self.add(cycle, f"verdict frees read entry {entry}", dec_valid=1, dec_idx=entry,
                 dec_action_code=ACTION_FREE)

    def read_out(self, cycle, entry):
        self.add(cycle, f"write data of entry {entry} read out", out_valid=1, out_idx=entry)

    def acknowledge(self, cycle, entry):
        self.add(cycle, f"write of entry {entry} acknowledged", ack_valid=1, ack_idx=entry)

    def freeze(self, first, last):
        for cycle in range(first, last + 1):
            self.add(cycle, None, freeze=1)

    def end(self):
        return max(self.cycles) + 3


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.verdicts = []
        self.starved = {}
        self.held_starved = {}
        self.open = {}
        self.vectors = {}

    async def start(self, age_cap, checks_on):
        dut = self.dut
        dut.rst_n.value = 0
        dut.checks_on.value = int(checks_on)
        dut.age_cap.value = age_cap
        dut.merge_free_next.value = 1
        self.drive({})
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.cycle = 0

    def drive(self, signals):
        for name in INPUTS:
            getattr(self.dut, name).value = signals.get(name, 0)

    def sample(self):
        """Read the verdict on the previous cycle's commands and the checker's view of entry E."""
        fault = int(self.dut.fault.value)
        if fault:
            self.verdicts.append((self.cycle - 1, FAULTS[fault], int(self.dut.fault_idx.value)))
            self.dut._log.info("cycle %d: checker flags %s on entry %d for the command of cycle %d", self.cycle,
                               FAULTS[fault], int(self.dut.fault_idx.value), self.cycle - 1)
        starved = int(self.dut.starved.value)
        self.vectors[self.cycle] = starved
        self.starved[self.cycle] = bool(starved >> E & 1)
        self.held_starved[self.cycle] = bool(starved >> W1 & 1)
        self.open[self.cycle] = bool(int(self.dut.bank_open.value) >> BANK_ID & 1)

    async def play(self, plan):
        for _ in range(plan.end()):
            self.sample()
            for note in plan.notes.get(self.cycle, []):
                self.dut._log.info("cycle %d: %s", self.cycle, note)
            self.drive(plan.cycles.get(self.cycle, {}))
            await RisingEdge(self.dut.clk)
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.sample()


def admission_cycles(shift):
    """Admit E in the first frozen cycle and again MIN_LEAD cycles before the freeze ends."""
    first = ALERT_CYCLE + 2
    last = ALERT_CYCLE + 1 + shift
    return sorted({first, last - MIN_LEAD})


def build_plan(kind, shift, admitted, first_class, held):
    """Lay out one case: W1's row or bank, the ALERT, the freeze, E's admission and the command held."""
    plan = Plan()
    shown = ALERT_CYCLE + 2 + shift
    plan.admit(2, W1, LINE_WRITE, ROW_HELD, W1_COL, False, "W1")
    if kind == "auto_precharge":
        plan.activate(4, ROW_HELD, "for W1")
        plan.admit(admitted, E, LINE_READ, ROW_HELD, E_COL, first_class, "E, a hit of W1's row")
        plan.column(shown, W1, WR, W1_COL, True, "held from the ALERT" if held else "issued late")

        # Reopen the row for E once the write has closed it
        plan.read_out(shown + 2, W1)
        plan.acknowledge(shown + 12, W1)
        plan.activate(shown + 30, ROW_HELD, "for E")
        plan.column(shown + 40, E, RD, E_COL, False)
        plan.free_read(shown + 55, E)
    else:
        plan.admit(admitted, E, LINE_READ, ROW_OTHER, E_COL, first_class, "E, to another row of W1's closed bank")
        plan.activate(shown, ROW_HELD, "for W1, " + ("held from the ALERT" if held else "issued late"))

        # Serve E, then W1
        plan.precharge(shown + 20, "for E")
        plan.activate(shown + 30, ROW_OTHER, "for E")
        plan.column(shown + 40, E, RD, E_COL, False)
        plan.free_read(shown + 55, E)
        plan.precharge(shown + 60, "for W1")
        plan.activate(shown + 70, ROW_HELD, "for W1")
        plan.column(shown + 80, W1, WR, W1_COL, True)
        plan.read_out(shown + 82, W1)
        plan.acknowledge(shown + 92, W1)
    if held:
        plan.freeze(ALERT_CYCLE + 2, ALERT_CYCLE + 1 + shift)
    return plan


async def run_case(dut, kind, shift, admitted, age_cap, first_class, held):
    shown = ALERT_CYCLE + 2 + shift
    last_frozen = ALERT_CYCLE + 1 + shift
    assert ALERT_CYCLE + 2 <= admitted <= last_frozen - MIN_LEAD, "E must be admitted inside the freeze"
    class_text = ", E first class" if first_class else ""
    if held:
        dut._log.info("case %s, S %d, age cap %d%s: ALERT in cycle %d, freeze in cycles %d to %d, held command "
                      "shown in cycle %d", kind, shift, age_cap, class_text, ALERT_CYCLE, ALERT_CYCLE + 2,
                      last_frozen, shown)
    else:
        dut._log.info("case %s, S %d, age cap %d%s: no freeze, command issued late in cycle %d", kind, shift,
                      age_cap, class_text, shown)

    bench = Bench(dut)
    await bench.start(age_cap, checks_on=held)
    await bench.play(build_plan(kind, shift, admitted, first_class, held))

    # Check that E became starved inside the freeze and was still waiting at the shown command
    starved_from = next((cycle for cycle in sorted(bench.starved) if bench.starved[cycle]), None)
    assert starved_from is not None, "E never became starved"
    dut._log.info("E admitted in cycle %d, starved from cycle %d, %d cycles before the command", admitted,
                  starved_from, shown - starved_from)
    assert admitted < starved_from <= last_frozen, f"E starved from cycle {starved_from}, outside the freeze"
    assert shown - starved_from >= GRACE, "E was not starved for the length of its grace at the shown command"
    assert all(bench.starved[cycle] for cycle in range(starved_from, shown + 1)), "E stopped being starved"
    if kind == "auto_precharge":
        assert bench.open[shown], "W1's row was not open in the checker at the write with auto-precharge"
    else:
        assert not bench.open[shown], "W1's bank was not closed in the checker at the activate"
        assert not bench.held_starved[shown], "W1 was starved at its activate, which then needs no check"
    return bench, shown


async def sweep(dut, kind, age_cap, first_class, held):
    expected = "a_starved_row_not_auto_closed" if kind == "auto_precharge" else "a_starved_bank_kept"
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    cases = [(shift, admitted) for shift in SHIFTS for admitted in admission_cycles(shift)]
    failures = []
    for shift, admitted in cases:
        bench, shown = await run_case(dut, kind, shift, admitted, age_cap, first_class, held)
        case = f"S {shift}, E admitted in {admitted}"
        if held and bench.verdicts:
            failures.append(f"{case}: checker flagged {bench.verdicts} across the freeze")
        elif not held and bench.verdicts != [(shown, expected, E)]:
            failures.append(f"{case}: expected {expected} on entry {E} for cycle {shown}, checker gave "
                            f"{bench.verdicts or 'nothing'}")
        else:
            dut._log.info("%s: %s, as required", case,
                          "no verdict" if held else f"{expected} on entry {E} for cycle {shown}")

    # Report every case before failing
    for failure in failures:
        dut._log.error("%s", failure)
    assert not failures, f"{len(failures)} of {len(cases)} cases failed, first: {failures[0] if failures else ''}"
    dut._log.info("%d cases passed", len(cases))


@cocotb.test()
async def test_held_auto_precharge_first_class(dut):
    """A write with ap held through a freeze closes the row of a first-class hit admitted in the freeze."""
    await sweep(dut, "auto_precharge", AGE_CAP_HIGH, True, held=True)


@cocotb.test()
async def test_held_auto_precharge_age_cap_zero(dut):
    """As above with age cap 0, so E becomes starved by its age in the freeze and W1 is starved too."""
    await sweep(dut, "auto_precharge", 0, False, held=True)


@cocotb.test()
async def test_held_activate_first_class(dut):
    """An ACT held through a freeze opens another row of a bank that a first-class read admitted in the freeze
    waits for."""
    await sweep(dut, "activate", AGE_CAP_HIGH, True, held=True)


# The late cases break the rule on purpose. Their assertions are turned off, so that the simulator
# does not end the run, and each case passes only when the checker's fault register, which those
# assertions test, holds the expected fault exactly once.


@cocotb.test()
async def test_late_auto_precharge_first_class_fires(dut):
    """The same write with ap issued late without a freeze must be flagged."""
    await sweep(dut, "auto_precharge", AGE_CAP_HIGH, True, held=False)


@cocotb.test()
async def test_late_auto_precharge_age_cap_zero_fires(dut):
    """The same write with ap at age cap 0 issued late without a freeze must be flagged."""
    await sweep(dut, "auto_precharge", 0, False, held=False)


@cocotb.test()
async def test_late_activate_first_class_fires(dut):
    """The same ACT issued late without a freeze must be flagged."""
    await sweep(dut, "activate", AGE_CAP_HIGH, True, held=False)


# Entries of a request that passes the age cap inside the freeze (G), of a first-class read to another row of
# its bank (V) and of a young request that is not starved (U)
G = 5
V = 11
U = 14
G_COL = 40
V_COL = 44
U_COL = 48

# A later ALERT, so that G can be admitted a full age cap before it
AGE_CAP = 40
AGED_ALERT_CYCLE = 60


def starved_since(bench, entry, cycle):
    """First cycle of the run of starved cycles of an entry that reaches the given cycle."""
    if not bench.vectors[cycle] >> entry & 1:
        return None
    while cycle - 1 in bench.vectors and bench.vectors[cycle - 1] >> entry & 1:
        cycle -= 1
    return cycle


def aged_plan(kind, shift, activate):
    """G passes the cap two cycles before the freeze ends. In the kept case V waits for another row of G's bank
    and G's row is opened. In the broken case U's row is opened while G waits for another row."""
    plan = Plan()
    crossed = AGED_ALERT_CYCLE + shift - 1
    admitted = crossed - AGE_CAP - 1
    if kind == "kept":
        plan.admit(admitted, G, LINE_READ, ROW_HELD, G_COL, False, "G, to the row that is opened")
        plan.admit(admitted + 2, V, LINE_READ, ROW_OTHER, V_COL, True, "V, to another row of G's bank")
        plan.activate(activate, ROW_HELD, "for G, the oldest starved request")
    else:
        plan.admit(admitted, G, LINE_READ, ROW_OTHER, G_COL, False, "G, to another row than U")
        plan.admit(AGED_ALERT_CYCLE + shift - 2, U, LINE_READ, ROW_HELD, U_COL, False, "U, a young request")
        plan.activate(activate, ROW_HELD, "for U, which is not starved")
    plan.freeze(AGED_ALERT_CYCLE + 2, AGED_ALERT_CYCLE + 1 + shift)
    return plan, crossed


async def aged_case(dut, kind, shift, delay, checks_on):
    """Run one case with the ACT in cycle A + 2 + S + delay and return the checker's verdicts."""
    thaw = AGED_ALERT_CYCLE + 2 + shift
    activate = thaw + delay
    dut._log.info("case %s, S %d, age cap %d: ALERT in cycle %d, freeze in cycles %d to %d, ACT in cycle %d",
                  kind, shift, AGE_CAP, AGED_ALERT_CYCLE, AGED_ALERT_CYCLE + 2, thaw - 1, activate)
    bench = Bench(dut)
    await bench.start(AGE_CAP, checks_on=checks_on)
    plan, crossed = aged_plan(kind, shift, activate)
    await bench.play(plan)

    # Check that G passed the cap inside the freeze, as the queue counts its age
    starved_from = starved_since(bench, G, activate)
    dut._log.info("G starved from cycle %s, the cap passed in cycle %d", starved_from, crossed)
    problems = []
    if starved_from != crossed:
        problems.append(f"the checker took G as starved from cycle {starved_from}, not from cycle {crossed}")
    assert not bench.open[activate], "G's bank was not closed in the checker at the ACT"
    if kind == "kept":
        assert bench.vectors[activate] >> V & 1, "V was not starved at the ACT"
    else:
        assert not bench.vectors[activate] >> U & 1, "U was starved at the ACT, which then needs no check"
    return bench.verdicts, problems


@cocotb.test()
async def test_aged_in_freeze_row_opened(dut):
    """G passes the age cap in the freeze and its row is opened at the first ACT after it, while V, starved by
    its class, waits for another row of the bank. The oldest starved request keeps its bank, so nothing fires."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    failures = []
    for shift in SHIFTS:
        verdicts, problems = await aged_case(dut, "kept", shift, 3, checks_on=True)
        if verdicts:
            failures.append(f"S {shift}: checker flagged {verdicts}")
        else:
            dut._log.info("S %d: no verdict, as required", shift)
        failures += [f"S {shift}: {problem}" for problem in problems]
    for failure in failures:
        dut._log.error("%s", failure)
    assert not failures, f"{len(failures)} failures in {len(SHIFTS)} cases"


@cocotb.test()
async def test_aged_in_freeze_bank_taken_fires(dut):
    """G passes the age cap in the freeze. Its rules hold from the fourth counted cycle after, A + 5 + S, so an
    ACT there of another row of its bank for U must be flagged, and the same ACT one cycle earlier must not."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    failures = []
    for shift in SHIFTS:
        for delay in (2, 3):
            activate = AGED_ALERT_CYCLE + 2 + shift + delay
            expected = [(activate, "a_starved_bank_kept", G)] if delay == 3 else []
            verdicts, problems = await aged_case(dut, "broken", shift, delay, checks_on=False)
            case = f"S {shift}, ACT in cycle {activate}"
            if verdicts != expected:
                failures.append(f"{case}: expected {expected or 'nothing'}, checker gave {verdicts or 'nothing'}")
            else:
                dut._log.info("%s: %s, as required", case, expected or "no verdict")
            failures += [f"{case}: {problem}" for problem in problems]
    for failure in failures:
        dut._log.error("%s", failure)
    assert not failures, f"{len(failures)} failures in {2 * len(SHIFTS)} cases, first: {failures[0] if failures else ''}"

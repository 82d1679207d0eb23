"""DDR5 sub-channel device model with timing checks."""

from collections import defaultdict, deque
from dataclasses import dataclass, field
from enum import IntEnum

from .regs import RegisterMap

PHASES = 4
BURST_PHASES = 8
BEAT_BITS = 40
BEATS = 16
PHASE_BITS = 2 * BEAT_BITS
DEVICES = 10
NUM_BG = 8
NUM_BANK = 4


class Cmd(IntEnum):
    NOP = 0
    ACT = 1
    RD = 2
    WR = 3
    PRE = 4
    PRESB = 5
    PREAB = 6
    REFAB = 7
    REFSB = 8
    RFMAB = 9
    RFMSB = 10
    MRW = 11
    PDE = 12
    PDX = 13
    SRE = 14
    SRX = 15


USED_FIELDS = {
    Cmd.NOP: (),
    Cmd.ACT: ("bg", "bank", "row"),
    Cmd.RD: ("bg", "bank", "col", "ap"),
    Cmd.WR: ("bg", "bank", "col", "ap"),
    Cmd.PRE: ("bg", "bank"),
    Cmd.PRESB: ("bank",),
    Cmd.PREAB: (),
    Cmd.REFAB: (),
    Cmd.REFSB: ("bank",),
    Cmd.RFMAB: (),
    Cmd.RFMSB: ("bank",),
    Cmd.MRW: ("mr_rcd", "mr_addr", "mr_data"),
    Cmd.PDE: (),
    Cmd.PDX: (),
    Cmd.SRE: (),
    Cmd.SRX: (),
}


@dataclass
class Command:
    kind: Cmd
    rank: int = 0
    bg: int = 0
    bank: int = 0
    row: int = 0
    col: int = 0
    ap: bool = False
    mr_rcd: bool = False
    mr_addr: int = 0
    mr_data: int = 0


class Timing:
    """Timing parameters in tCK, named as the registers without the T_ prefix."""

    def __init__(self, values):
        self.values = dict(values)
        for name, value in self.values.items():
            setattr(self, name, value)

    def rd_to_rd_rank(self):
        return BURST_PHASES + self.RTRS

    def wr_to_rd_same(self, same_bg):
        return self.CWL + BURST_PHASES + (self.WTR_L if same_bg else self.WTR_S)

    def wr_to_rd_rank(self):
        return self.CWL + BURST_PHASES + self.RTRS - self.CL

    def wr_to_pre(self):
        return self.CWL + BURST_PHASES + self.WR


NEVER = -(1 << 40)

# Allow for the APB write that sets CTRL.ENABLE to reach STATUS.RUNNING
REFRESH_SLACK_CYCLES = 4

# An interval that ends within 2 cycles of SRE or SRX may count on either side
SELFREFRESH_SLACK_CYCLES = 4

# DDR5 allows 4 refreshes pulled in and 4 postponed, so no bank may go longer than
# 9 x tREFI without one, counted in every cycle outside self-refresh
DDR5_REFRESH_INTERVALS = 9


@dataclass
class Bank:
    open_row: object = None
    act_time: int = NEVER
    closed_at: int = NEVER
    last_rd: int = NEVER
    last_wr: int = NEVER
    busy_until: int = NEVER
    activates_since_rfm: dict = field(default_factory=lambda: defaultdict(int))


@dataclass
class Rank:
    acts: deque = field(default_factory=lambda: deque(maxlen=4))
    last_act_bg: list = field(default_factory=lambda: [NEVER] * NUM_BG)
    last_rd_bg: list = field(default_factory=lambda: [NEVER] * NUM_BG)
    last_wr_bg: list = field(default_factory=lambda: [NEVER] * NUM_BG)
    last_rd: int = NEVER
    last_wr: int = NEVER
    busy_until: int = NEVER
    busy_reason: str = ""
    power: str = "active"
    power_entry: int = NEVER
    exit_ready: int = NEVER
    last_mrw: int = NEVER
    refreshes: int = 0
    # Same-bank refresh, power states and mode-register writes
    last_same_bank: list = field(default_factory=lambda: [NEVER] * NUM_BANK)
    bank_refreshes: list = field(default_factory=lambda: [0] * NUM_BANK)
    bank_credit: list = field(default_factory=lambda: [0] * NUM_BANK)
    refresh_set: set = field(default_factory=set)
    last_exit: int = NEVER
    selfrefresh_tck: int = 0
    selfrefresh_entries: int = 0
    bg_window: list = field(default_factory=lambda: [deque() for _ in range(NUM_BG)])
    bg_history: list = field(default_factory=lambda: [deque() for _ in range(NUM_BG)])
    # Elapsed-time refresh check: last refresh per bank index and time asleep since reset
    refreshed_at: list = field(default_factory=lambda: [None] * NUM_BANK)
    asleep_tck: int = 0
    overdue: list = field(default_factory=lambda: [False] * NUM_BANK)
    same_bank_kind: list = field(default_factory=lambda: [None] * NUM_BANK)


class SubchannelModel:
    """One sub-channel: two ranks of x4 devices behind one command and data bus."""

    def __init__(self, index, timing, ranks=2, log=None):
        self.index = index
        self.name = "AB"[index]
        self.timing = timing
        self.num_ranks = ranks
        self.log = log
        self.banks = {
            (r, g, b): Bank() for r in range(ranks) for g in range(NUM_BG) for b in range(NUM_BANK)
        }
        self.ranks = [Rank() for _ in range(ranks)]
        self.memory = {}
        self.device_faults = {}
        self.read_faults = {}
        self.transient_faults = {}
        self.read_listeners = []
        self.write_listeners = []
        self.errors = []
        self.last_rd = (NEVER, None, None)
        self.last_wr = (NEVER, None, None)
        self.data_phases = {}
        self.write_bursts = {}
        self.read_returns = {}
        self.stats = defaultdict(int)
        self.last_column = None
        self.max_row_activates = 0
        self.max_row_where = None
        self.max_bg_window = 0
        self.bg_window_tck = 0
        self.bg_window_limit = 0
        self.row_activate_limit = 0
        self.refresh_sets = True
        self.mode_writes = []
        self.powerdown_cycles = [0] * ranks
        self.selfrefresh_cycles = [0] * ranks
        self.replay_shift = None
        self.limiter_virtual_acts = []
        self.limiter_phases = None

    # Error reporting
    def error(self, t, message):
        text = f"subch {self.name} tCK {t}: {message}"
        self.errors.append(text)
        if self.log is not None and len(self.errors) <= 20:
            self.log.error(text)

    def require(self, t, earlier, gap, rule, where):
        if earlier != NEVER and t - earlier < gap:
            self.error(t, f"{rule} violated at {where}: {t - earlier} tCK after the earlier command, needs {gap}")

    # Command decode
    def command(self, t, cmd):
        """Apply one command issued at absolute time t in tCK."""
        self.stats[cmd.kind.name] += 1
        if cmd.kind == Cmd.NOP:
            return
        if cmd.rank >= self.num_ranks:
            self.error(t, f"{cmd.kind.name} to rank {cmd.rank}, which is not populated")
            return
        rank = self.ranks[cmd.rank]
        self.check_unused_fields(t, cmd)
        self.check_rank_ready(t, cmd, rank)
        self.require(t, rank.last_mrw, self.timing.MRD, "tMRD", f"{cmd.kind.name} rank {cmd.rank}")
        handler = getattr(self, "do_" + cmd.kind.name.lower())
        handler(t, cmd, rank)

    def check_unused_fields(self, t, cmd):
        used = USED_FIELDS[cmd.kind]
        for name in ("bg", "bank", "row", "col", "ap", "mr_rcd", "mr_addr", "mr_data"):
            if name not in used and getattr(cmd, name):
                self.error(t, f"{cmd.kind.name} with unused field {name} = {int(getattr(cmd, name)):#x}, must be 0")

    def check_rank_ready(self, t, cmd, rank):
        where = f"{cmd.kind.name} rank {cmd.rank}"
        if rank.power == "powerdown" and cmd.kind != Cmd.PDX:
            self.error(t, f"{where} while the rank is in power-down")
        if rank.power == "selfrefresh" and cmd.kind != Cmd.SRX:
            self.error(t, f"{where} while the rank is in self-refresh")
        if t < rank.exit_ready:
            self.error(t, f"{where} {rank.exit_ready - t} tCK before the power exit time ends")
        if t < rank.busy_until:
            self.error(t, f"{where} {rank.busy_until - t} tCK before {rank.busy_reason} of the rank ends")

    def bank_where(self, cmd, bank_index=None):
        bank = cmd.bank if bank_index is None else bank_index
        return f"rank {cmd.rank} bg {cmd.bg} bank {bank}"

    # Row commands
    def do_act(self, t, cmd, rank):
        timing = self.timing
        where = "ACT " + self.bank_where(cmd)
        bank = self.banks[(cmd.rank, cmd.bg, cmd.bank)]
        if bank.open_row is not None:
            self.error(t, f"{where} to a bank with row {bank.open_row} open")
        if t < bank.busy_until:
            self.error(t, f"{where} {bank.busy_until - t} tCK before the bank's refresh ends")
        for index in range(NUM_BANK):
            if index != cmd.bank:
                self.require(t, rank.last_same_bank[index], timing.REFSBRD, "tREFSBRD", where)
        self.require(t, bank.act_time, timing.RC, "tRC", where)
        self.require(t, bank.closed_at, timing.RP, "tRP", where)
        for bg in range(NUM_BG):
            if bg == cmd.bg:
                continue
            self.require(t, rank.last_act_bg[bg], timing.RRD_S, "tRRD_S", where)
        for b in range(NUM_BANK):
            if b != cmd.bank:
                other = self.banks[(cmd.rank, cmd.bg, b)]
                self.require(t, other.act_time, timing.RRD_L, "tRRD_L", where)
        if len(rank.acts) == 4:
            self.require(t, rank.acts[0], timing.FAW, "tFAW", where)
        rank.acts.append(t)
        rank.last_act_bg[cmd.bg] = t
        bank.open_row = cmd.row
        bank.act_time = t
        self.count_activate(t, cmd, rank, bank)

    def count_activate(self, t, cmd, rank, bank):
        count = bank.activates_since_rfm[cmd.row] + 1
        bank.activates_since_rfm[cmd.row] = count
        if count > self.max_row_activates:
            self.max_row_activates = count
            self.max_row_where = (cmd.rank, cmd.bg, cmd.bank, cmd.row)
        if self.row_activate_limit and count == self.row_activate_limit + 1:
            self.error(t, f"row {cmd.row} of {self.bank_where(cmd)} got {count} activates since the last "
                          f"refresh management of its bank, limit {self.row_activate_limit}")
        if self.bg_window_tck:
            self.check_limiter(t, cmd, rank)

    def check_limiter(self, t, cmd, rank):
        """At most HAMMER_LIMIT.ACTS activates to a bank group in its current and last eight sub-windows.

        The sub-windows start in the cycle scheduling begins or resumes, which the testbench knows only
        as the cycle of its own APB write. So every alignment of the sub-windows is kept while the
        activates so far obey the rule under it, and an error is reported once none is left.
        """
        sub_cycles = self.bg_window_tck // (8 * PHASES)
        # The sub-window timer stops for the replay freeze, so count in DFI time minus the replay
        # shift, where a copy lands on its original
        shift = self.replay_shift() if self.replay_shift is not None else 0
        virtual = (t - shift) // PHASES
        window = rank.bg_window[cmd.bg]
        window.append(virtual)
        while window and window[0] <= virtual - 8 * sub_cycles:
            window.popleft()
        self.max_bg_window = max(self.max_bg_window, len(window))

        # Drop the alignments under which the activate limit-plus-one back shares the window
        history = rank.bg_history[cmd.bg]
        if self.limiter_phases is None:
            self.limiter_phases = set(range(sub_cycles))
        if self.bg_window_limit and len(history) >= self.bg_window_limit and self.limiter_phases:
            gap = virtual - history[-self.bg_window_limit]
            for offset in range(max(gap - 8 * sub_cycles, 0), sub_cycles):
                self.limiter_phases.discard((virtual - offset) % sub_cycles)
            if not self.limiter_phases:
                shifted = "" if shift == 0 else f" (cycle {virtual} without the replay shift)"
                self.error(t, f"{self.bg_window_limit + 1} activates to rank {cmd.rank} bg {cmd.bg} within "
                              f"{gap + 1} cycles{shifted}, more than {self.bg_window_limit} in nine sub-windows "
                              f"of {sub_cycles} cycles under every alignment of the sub-windows")
        history.append(virtual)
        while len(history) > self.bg_window_limit:
            history.popleft()

    def restart_limiter(self):
        """Scheduling begins or resumes, and with it the first sub-window."""
        self.limiter_phases = None
        for rank in self.ranks:
            for bg in range(NUM_BG):
                rank.bg_history[bg].clear()

    def close_bank(self, t, rank_index, bg, bank_index, closing_time, where, explicit):
        bank = self.banks[(rank_index, bg, bank_index)]
        timing = self.timing
        if bank.open_row is None:
            if explicit:
                self.error(t, f"{where} to a closed bank")
            elif t < bank.closed_at:
                # The row of an auto-precharge stays open until its internal precharge, so a PRESB or
                # PREAB before then cuts its write recovery or read-to-precharge time short
                self.require(t, bank.last_rd, timing.RTP, "tRTP", f"{where} during an auto-precharge")
                self.require(t, bank.last_wr, timing.wr_to_pre(), "tWR", f"{where} during an auto-precharge")
            return
        self.require(t, bank.act_time, timing.RAS, "tRAS", where)
        self.require(t, bank.last_rd, timing.RTP, "tRTP", where)
        self.require(t, bank.last_wr, timing.wr_to_pre(), "tWR", where)
        bank.open_row = None
        bank.closed_at = closing_time
        self.stats["closes"] += 1

    def do_pre(self, t, cmd, rank):
        where = "PRE " + self.bank_where(cmd)
        self.close_bank(t, cmd.rank, cmd.bg, cmd.bank, t, where, explicit=True)

    def do_presb(self, t, cmd, rank):
        for bg in range(NUM_BG):
            where = "PRESB " + self.bank_where(cmd) + f" (bg {bg})"
            self.close_bank(t, cmd.rank, bg, cmd.bank, t, where, explicit=False)

    def do_preab(self, t, cmd, rank):
        for bg in range(NUM_BG):
            for b in range(NUM_BANK):
                where = f"PREAB rank {cmd.rank} (bg {bg} bank {b})"
                self.close_bank(t, cmd.rank, bg, b, t, where, explicit=False)

    def banks_idle(self, t, cmd, banks, what):
        for key in banks:
            bank = self.banks[key]
            where = f"{what} rank {key[0]} (bg {key[1]} bank {key[2]})"
            if bank.open_row is not None:
                self.error(t, f"{where} with the bank open")
            self.require(t, bank.closed_at, self.timing.RP, "tRP", where)
            if t < bank.busy_until:
                self.error(t, f"{where} {bank.busy_until - t} tCK before the bank's refresh ends")

    def banks_closed(self, t, cmd):
        for key in self.rank_banks(cmd.rank):
            bank = self.banks[key]
            where = f"{cmd.kind.name} rank {cmd.rank} (bg {key[1]} bank {key[2]})"
            if bank.open_row is not None:
                self.error(t, f"{where} with the bank open")
            self.require(t, bank.closed_at, self.timing.RP, "tRP", where)

    def rank_banks(self, rank_index):
        return [(rank_index, g, b) for g in range(NUM_BG) for b in range(NUM_BANK)]

    def same_banks(self, rank_index, bank_index):
        return [(rank_index, g, bank_index) for g in range(NUM_BG)]

    def do_refab(self, t, cmd, rank):
        self.banks_idle(t, cmd, self.rank_banks(cmd.rank), "REFAB")
        rank.busy_until = t + self.timing.RFC
        rank.busy_reason = "tRFC"
        rank.refreshes += 1
        for bank in range(NUM_BANK):
            self.mark_refreshed(t, rank, bank)

    def mark_refreshed(self, t, rank, bank):
        rank.refreshed_at[bank] = (t // PHASES, rank.asleep_tck)
        rank.overdue[bank] = False

    def same_bank_command(self, t, cmd, rank, cycle_time):
        """Bank-index state and spacing shared by REFSB and RFMSB."""
        banks = self.same_banks(cmd.rank, cmd.bank)
        self.banks_idle(t, cmd, banks, cmd.kind.name)
        where = f"{cmd.kind.name} rank {cmd.rank} bank {cmd.bank}"
        for index in range(NUM_BANK):
            if index != cmd.bank:
                self.require(t, rank.last_same_bank[index], self.timing.REFSBRD, "tREFSBRD", where)
        for key in banks:
            self.banks[key].busy_until = t + cycle_time
        rank.last_same_bank[cmd.bank] = t
        rank.same_bank_kind[cmd.bank] = cmd.kind.name
        return banks

    def same_bank_settled(self, t, cmd, rank):
        """A rank-wide command waits until every REFSB and RFMSB of the rank has ended."""
        timing = self.timing
        for index in range(NUM_BANK):
            kind = rank.same_bank_kind[index]
            if kind is None:
                continue
            gap, rule = (timing.RFCSB, "tRFCSB") if kind == "REFSB" else (timing.RFMSB, "tRFMSB")
            self.require(t, rank.last_same_bank[index], gap, f"{kind} to {cmd.kind.name} ({rule})",
                         f"{cmd.kind.name} rank {cmd.rank} after {kind} bank {index}")

    def do_refsb(self, t, cmd, rank):
        self.same_bank_command(t, cmd, rank, self.timing.RFCSB)
        self.stats[f"REFSB_bank{cmd.bank}_rank{cmd.rank}"] += 1
        rank.bank_refreshes[cmd.bank] += 1
        self.mark_refreshed(t, rank, cmd.bank)

        # Check that every bank index is refreshed once before any is refreshed again
        if self.refresh_sets:
            if cmd.bank in rank.refresh_set:
                self.error(t, f"REFSB rank {cmd.rank} bank {cmd.bank} again before bank indexes "
                              f"{sorted(set(range(NUM_BANK)) - rank.refresh_set)} were refreshed")
            rank.refresh_set.add(cmd.bank)
            if len(rank.refresh_set) == NUM_BANK:
                rank.refresh_set.clear()

    def do_rfmab(self, t, cmd, rank):
        banks = self.rank_banks(cmd.rank)
        self.banks_idle(t, cmd, banks, "RFMAB")
        rank.busy_until = t + self.timing.RFM
        rank.busy_reason = "tRFM"
        for key in banks:
            self.banks[key].activates_since_rfm.clear()

    def do_rfmsb(self, t, cmd, rank):
        for key in self.same_bank_command(t, cmd, rank, self.timing.RFMSB):
            self.banks[key].activates_since_rfm.clear()

    def do_mrw(self, t, cmd, rank):
        self.require(t, rank.last_mrw, self.timing.MRW, "tMRW", f"MRW rank {cmd.rank}")
        self.banks_closed(t, cmd)
        self.same_bank_settled(t, cmd, rank)
        rank.last_mrw = t
        self.mode_writes.append((t, cmd.rank, bool(cmd.mr_rcd), cmd.mr_addr, cmd.mr_data))

    # Power commands
    def power_entry(self, t, cmd, rank):
        """PDE and SRE keep the rules of a refresh, and the data of the rank has left the bus."""
        timing = self.timing
        where = f"{cmd.kind.name} rank {cmd.rank}"
        self.same_bank_settled(t, cmd, rank)
        self.banks_idle(t, cmd, self.rank_banks(cmd.rank), cmd.kind.name)
        self.require(t, rank.last_rd, timing.CL + BURST_PHASES + 1, "RD to power-down entry (CL + 8 + 1)", where)
        self.require(t, rank.last_wr, timing.wr_to_pre(), "WR to power-down entry (CWL + 8 + tWR)", where)
        rank.power_entry = t

    def power_exit(self, t, cmd, rank, state, minimum, rule):
        where = f"{cmd.kind.name} rank {cmd.rank}"
        if rank.power != state:
            self.error(t, f"{where} while not in {state}")
            return False
        self.require(t, rank.power_entry, minimum, rule, where)
        self.require(t, rank.power_entry, self.timing.CPDED, "tCPDED", where)
        rank.power = "active"
        rank.last_exit = t
        return True

    def do_pde(self, t, cmd, rank):
        self.power_entry(t, cmd, rank)
        rank.power = "powerdown"
        self.stats[f"PDE_rank{cmd.rank}"] += 1

    def do_pdx(self, t, cmd, rank):
        if self.power_exit(t, cmd, rank, "powerdown", self.timing.PD, "tPD"):
            self.powerdown_cycles[cmd.rank] += t // PHASES - rank.power_entry // PHASES
        rank.exit_ready = t + self.timing.XP

    def do_sre(self, t, cmd, rank):
        self.power_entry(t, cmd, rank)
        rank.power = "selfrefresh"
        rank.selfrefresh_entries += 1
        self.stats[f"SRE_rank{cmd.rank}"] += 1

    def do_srx(self, t, cmd, rank):
        minimum = self.timing.CKSRE + self.timing.CKSRX
        if self.power_exit(t, cmd, rank, "selfrefresh", minimum, "tCKSRE + tCKSRX"):
            rank.selfrefresh_tck += t - rank.power_entry
            rank.asleep_tck += t - rank.power_entry
            self.selfrefresh_cycles[cmd.rank] += t // PHASES - rank.power_entry // PHASES
        rank.exit_ready = t + self.timing.XS

    # Column commands
    def column_bank(self, t, cmd, kind):
        where = f"{kind} " + self.bank_where(cmd)
        bank = self.banks[(cmd.rank, cmd.bg, cmd.bank)]
        if bank.open_row is None:
            self.error(t, f"{where} to a closed bank")
            return None, where
        self.require(t, bank.act_time, self.timing.RCD, "tRCD", where)
        if cmd.col & 0xF:
            self.error(t, f"{where} with column {cmd.col:#x}, low four bits not zero")
        return bank, where

    def claim_data(self, t, start, what):
        for phase in range(start, start + BURST_PHASES):
            if phase in self.data_phases:
                self.error(t, f"{what} data at tCK {phase} collides with {self.data_phases[phase]}")
            self.data_phases[phase] = what

    def count_turnaround(self, kind):
        if self.last_column is not None and self.last_column != kind:
            self.stats["turnarounds"] += 1
        self.last_column = kind

    def do_rd(self, t, cmd, rank):
        timing = self.timing
        bank, where = self.column_bank(t, cmd, "RD")
        for bg in range(NUM_BG):
            gap = timing.CCD_L if bg == cmd.bg else timing.CCD_S
            self.require(t, rank.last_rd_bg[bg], gap, "tCCD_L" if bg == cmd.bg else "tCCD_S", where)
            gap = timing.wr_to_rd_same(bg == cmd.bg)
            self.require(t, rank.last_wr_bg[bg], gap, "tWTR_L" if bg == cmd.bg else "tWTR_S", where)
        for other_index, other in enumerate(self.ranks):
            if other_index != cmd.rank:
                self.require(t, other.last_rd, timing.rd_to_rd_rank(), "RD-RD rank switch", where)
                self.require(t, other.last_wr, timing.wr_to_rd_rank(), "WR-RD rank switch", where)
        rank.last_rd = t
        rank.last_rd_bg[cmd.bg] = t
        self.last_rd = (t, cmd.rank, cmd.bg)
        self.count_turnaround("RD")
        self.stats["data_bursts"] += 1
        if bank is None:
            return
        bank.last_rd = t
        key = (cmd.rank, cmd.bg, cmd.bank, bank.open_row, cmd.col >> 4)
        burst = self.read_burst(key)
        for listener in self.read_listeners:
            listener(self.index, t, key, burst)
        self.claim_data(t, t + timing.CL, f"RD at tCK {t}")
        self.read_returns[t + timing.CL] = (burst, t)
        if cmd.ap:
            self.auto_close(t, cmd, bank, t + timing.RTP, where)

    def do_wr(self, t, cmd, rank):
        timing = self.timing
        bank, where = self.column_bank(t, cmd, "WR")
        for bg in range(NUM_BG):
            gap = timing.CCD_L_WR if bg == cmd.bg else timing.CCD_S
            self.require(t, rank.last_wr_bg[bg], gap, "tCCD_L_WR" if bg == cmd.bg else "tCCD_S", where)
        self.require(t, self.last_rd[0], timing.RDWR, "tRDWR", where)
        for other_index, other in enumerate(self.ranks):
            if other_index != cmd.rank:
                self.require(t, other.last_wr, timing.rd_to_rd_rank(), "WR-WR rank switch", where)
        rank.last_wr = t
        rank.last_wr_bg[cmd.bg] = t
        self.last_wr = (t, cmd.rank, cmd.bg)
        self.count_turnaround("WR")
        self.stats["data_bursts"] += 1
        if bank is None:
            return
        bank.last_wr = t
        key = (cmd.rank, cmd.bg, cmd.bank, bank.open_row, cmd.col >> 4)
        self.claim_data(t, t + timing.CWL, f"WR at tCK {t}")
        self.write_bursts[t + timing.CWL] = [key, 0, 0, t]
        if cmd.ap:
            self.auto_close(t, cmd, bank, t + timing.wr_to_pre(), where)

    def auto_close(self, t, cmd, bank, closing_time, where):
        # The implied precharge must meet write recovery like an explicit PRE does
        if bank.last_wr != NEVER and closing_time - bank.last_wr < self.timing.wr_to_pre():
            self.error(
                t,
                f"{where} with ap closes the bank at tCK {closing_time}, {closing_time - bank.last_wr} tCK after "
                f"the WR at tCK {bank.last_wr}; WR to PRE needs CWL + 8 + tWR = {self.timing.wr_to_pre()}",
            )
        bank.open_row = None
        bank.closed_at = closing_time
        self.stats["auto_precharges"] += 1

    # Data storage and faults
    def read_burst(self, key):
        burst = self.memory.get(key, 0)
        rank = key[0]
        for device, (mode, value) in self.device_faults.get(rank, {}).items():
            burst = apply_device_fault(burst, device, mode, value)
        if key in self.read_faults:
            burst ^= self.read_faults[key]
        if key in self.transient_faults:
            burst ^= self.transient_faults.pop(key)
        return burst

    # Fault injection
    def set_device_fault(self, rank, device, mode="flip", value=0x5):
        """Corrupt one device of a rank on every read until cleared."""
        self.device_faults.setdefault(rank, {})[device] = (mode, value)

    def clear_device_faults(self, rank=None):
        if rank is None:
            self.device_faults = {}
        else:
            self.device_faults.pop(rank, None)

    def add_line_fault(self, key, mask, transient=False):
        """XOR a mask into every read of one burst, or into its next read only."""
        table = self.transient_faults if transient else self.read_faults
        table[key] = table.get(key, 0) ^ mask

    def corrupt_stored(self, key, mask):
        """XOR a mask into the stored burst, so the next write of the line repairs it."""
        self.memory[key] = self.memory.get(key, 0) ^ mask

    def write_phase(self, t, data80):
        """Collect one phase of write data at absolute time t; True if a burst expects it."""
        start = None
        for offset in range(BURST_PHASES):
            if t - offset in self.write_bursts:
                start = t - offset
                break
        if start is None:
            return False
        entry = self.write_bursts[start]
        entry[1] |= data80 << (PHASE_BITS * (t - start))
        entry[2] += 1
        if entry[2] == BURST_PHASES:
            self.memory[entry[0]] = entry[1]
            for listener in self.write_listeners:
                listener(self.index, entry[3], entry[0], entry[1])
            del self.write_bursts[start]
            self.stats["bursts_written"] += 1
        return True

    def expected_write_phases(self, first, count):
        mask = 0
        for index in range(count):
            if (first + index) in self.data_phases and self.data_phases[first + index].startswith("WR"):
                mask |= 1 << index
        return mask

    def expected_read_phases(self, first, count):
        mask = 0
        for index in range(count):
            if (first + index) in self.data_phases and self.data_phases[first + index].startswith("RD"):
                mask |= 1 << index
        return mask

    def read_phase_data(self, t):
        """Read data the DRAM drives at absolute time t, or None."""
        for offset in range(BURST_PHASES):
            entry = self.read_returns.get(t - offset)
            if entry is not None:
                return (entry[0] >> (PHASE_BITS * offset)) & ((1 << PHASE_BITS) - 1)
        return None

    def retire_before(self, t):
        """Forget data-bus bookkeeping older than t."""
        for table in (self.data_phases, self.read_returns):
            stale = [key for key in table if key < t - BURST_PHASES]
            for key in stale:
                del table[key]
        for start, entry in list(self.write_bursts.items()):
            if start + BURST_PHASES <= t - PHASES:
                self.error(start, f"write burst of WR at tCK {entry[3]} got {entry[2]} of 8 data phases")
                del self.write_bursts[start]

    def clear_storage(self):
        self.memory.clear()
        self.read_faults.clear()
        self.transient_faults.clear()


def apply_device_fault(burst, device, mode, value):
    """Stick or flip one device's nibble in every beat of a burst.

    Mode "symbol" XORs an 8-bit error into the device's symbol of every codeword, the low
    nibble in even beats and the high nibble in odd beats.
    """
    shift_base = 4 * device
    for beat in range(BEATS):
        shift = BEAT_BITS * beat + shift_base
        nibble = (burst >> shift) & 0xF
        if mode == "stuck":
            new = value & 0xF
        elif mode == "symbol":
            new = nibble ^ ((value >> (4 * (beat % 2))) & 0xF)
        else:
            new = nibble ^ (value & 0xF)
        burst ^= (nibble ^ new) << shift
    return burst


def device_mask(devices, codewords=range(8), nibble=0xF):
    """XOR mask over a burst that corrupts the given devices in the given codewords."""
    mask = 0
    for k in codewords:
        for beat in (2 * k, 2 * k + 1):
            for device in devices:
                mask |= nibble << (BEAT_BITS * beat + 4 * device)
    return mask


class DimmModel:
    """Both sub-channels of one RDIMM, with refresh and enable bookkeeping."""

    def __init__(self, timing_tck, ranks=2, log=None):
        self.timing = Timing(timing_tck)
        self.subch = [SubchannelModel(index, self.timing, ranks, log) for index in range(2)]
        self.log = log
        self.enable_cycle = None
        self.refresh_enable = True
        self.postpone_max = 4
        self.pullin_max = 4
        self.extra_errors = []
        self.delivered_listeners = []
        self.stopped_at = None
        self.stops = 0
        self.refresh_clock = None
        self.refreshed_since_reset = False

    @property
    def errors(self):
        found = list(self.extra_errors)
        for sub in self.subch:
            found.extend(sub.errors)
        return found

    def error(self, text):
        self.extra_errors.append(text)
        if self.log is not None and len(self.extra_errors) <= 20:
            self.log.error(text)

    def set_enabled(self, cycle):
        """Scheduling begins: the debt count starts, and so does the DRAM's refresh clock."""
        self.enable_cycle = cycle
        self.stopped_at = None
        self.stops = 0
        if not self.refreshed_since_reset:
            self.refresh_clock = cycle
        for sub in self.subch:
            sub.restart_limiter()
            for rank in sub.ranks:
                rank.refreshes = 0
                rank.bank_refreshes = [0] * NUM_BANK
                rank.bank_credit = [0] * NUM_BANK
                rank.selfrefresh_tck = 0
                rank.selfrefresh_entries = 0

    def stop_scheduling(self, cycle):
        """CTRL.ENABLE went to 0 after scheduling had begun.

        The interval count runs on while the block is stopped, and every rank is put in
        self-refresh, so both refresh checks go on as usual.
        """
        if self.stopped_at is None and self.enable_cycle is not None:
            self.stopped_at = cycle

    def resume_scheduling(self, cycle):
        if self.stopped_at is not None:
            self.stops += 1
            self.stopped_at = None
            for sub in self.subch:
                sub.restart_limiter()

    def command(self, subch, t, cmd):
        if self.enable_cycle is None:
            self.error(f"subch {'AB'[subch]} tCK {t}: {cmd.kind.name} before the controller was enabled")
        if cmd.kind in (Cmd.REFAB, Cmd.REFSB):
            self.refreshed_since_reset = True
        self.subch[subch].command(t, cmd)
        for listener in self.delivered_listeners:
            listener(subch, t, cmd)

    def check_refresh(self, cycle):
        """Every rank and bank index keeps its refresh count within the debt limits.

        By cycle T after scheduling began, counting every cycle outside self-refresh (cycles
        with CTRL.ENABLE at 0 included), each bank index of a rank has
        at least floor(T / floor(tREFI / 4)) - POSTPONE_MAX refreshes (a REFAB counts for all four)
        and at most PULLIN_MAX more than it owes.
        """
        if not self.refresh_enable or self.enable_cycle is None:
            return
        self.check_refresh_age(cycle)
        interval = self.timing.REFI // PHASES
        for sub in self.subch:
            for index, rank in enumerate(sub.ranks):
                if rank.power == "selfrefresh":
                    continue
                paused = rank.selfrefresh_tck // PHASES
                running = cycle - self.enable_cycle - paused
                slack = (rank.selfrefresh_entries + self.stops) * SELFREFRESH_SLACK_CYCLES
                elapsed = running - REFRESH_SLACK_CYCLES - slack
                due = elapsed // interval - self.postpone_max
                if self.pullin_max is not None:
                    ahead = (running + REFRESH_SLACK_CYCLES + slack) // interval + self.pullin_max + 1
                for bank in range(NUM_BANK):
                    where = f"rank {index} bank index {bank}"
                    done = rank.refreshes + rank.bank_refreshes[bank]
                    owed = done + rank.bank_credit[bank]
                    if owed < due:
                        sub.error(PHASES * cycle, f"{where} has {owed} refreshes, {due} are due "
                                                  f"{running} cycles after enable outside self-refresh")
                        rank.bank_credit[bank] += due - owed
                    if self.pullin_max is not None and done > ahead:
                        sub.error(PHASES * cycle, f"{where} has {done} refreshes {running} cycles after enable "
                                                  f"outside self-refresh, more than {ahead} allowed with pull-in")
                        self.pullin_max = None

    def check_refresh_age(self, cycle):
        """No bank index goes longer than the DDR5 limit without a refresh, whether or not the block schedules.

        Cycles in self-refresh do not count, because the DRAM refreshes itself there.
        """
        if self.refresh_clock is None:
            return
        limit = DDR5_REFRESH_INTERVALS * self.timing.REFI // PHASES + REFRESH_SLACK_CYCLES
        for sub in self.subch:
            for index, rank in enumerate(sub.ranks):
                if rank.power == "selfrefresh":
                    continue
                for bank in range(NUM_BANK):
                    if rank.overdue[bank]:
                        continue
                    mark = rank.refreshed_at[bank] or (self.refresh_clock, 0)
                    age = cycle - mark[0] - (rank.asleep_tck - mark[1]) // PHASES
                    if age > limit:
                        since = "its last refresh" if rank.refreshed_at[bank] else "scheduling began"
                        sub.error(PHASES * cycle, f"rank {index} bank index {bank} has gone {age} cycles outside "
                                                  f"self-refresh since {since} at cycle {mark[0]}, more than "
                                                  f"{DDR5_REFRESH_INTERVALS} x tREFI ({limit} cycles)")
                        rank.overdue[bank] = True

    def reset(self):
        """DRAM reset: storage, bank state and bookkeeping are lost."""
        ranks = len(self.subch[0].ranks)
        log = self.log
        old = self.subch
        self.subch = [SubchannelModel(index, self.timing, ranks, log) for index in range(2)]
        for new, previous in zip(self.subch, old):
            new.errors = previous.errors
            new.device_faults = previous.device_faults
            new.bg_window_tck = previous.bg_window_tck
            new.bg_window_limit = previous.bg_window_limit
            new.row_activate_limit = previous.row_activate_limit
            new.read_listeners = previous.read_listeners
            new.write_listeners = previous.write_listeners
            new.refresh_sets = previous.refresh_sets
            new.replay_shift = previous.replay_shift
        self.enable_cycle = None
        self.stopped_at = None
        self.stops = 0
        self.refresh_clock = None
        self.refreshed_since_reset = False


# Initialization command list, built from the described entry layouts
SEQ_ENTRY = RegisterMap().formats["SEQ_ENTRY"]


def seq_mrw(address, data, ranks=0b11, subch=0b11, rcd=False):
    return SEQ_ENTRY.pack("MRW", DATA=data, ADDR=address, RANKS=ranks, SUBCH=subch, RCD=int(rcd))


def seq_wait(cycles):
    return SEQ_ENTRY.pack("WAIT", CYCLES=cycles)


def seq_reset(level):
    return SEQ_ENTRY.pack("RESET", LEVEL=level)


def seq_done():
    return SEQ_ENTRY.pack("DONE")


def seq_illegal(opcode):
    """An entry with an opcode that no layout uses."""
    if SEQ_ENTRY.by_opcode(opcode) is not None:
        raise ValueError(f"opcode {opcode} is a described command")
    return SEQ_ENTRY.word(opcode)


def acknowledge_cycles(latency, cwl):
    """K of the ALERT replay: cycles from a command's last appearance to its acknowledgement."""
    latency = min(64, max(1, latency))
    return max((latency + 3) // PHASES + 2, cwl // PHASES)


class InitChecker:
    """Checks the commands against a loaded command list: order, waits, reset level and nothing else before done.

    Times are controller cycles. Fed with the commands that reach the device, a WAIT counts from the
    copy of a replayed command. A RESET entry waits for the acknowledgement of the MRWs before it,
    K cycles after the last one appeared, and changes dfi_reset_n by the later of K + RESET_DELAY
    after that MRW and RESET_DELAY after the last reset level change, plus n + ENTRY_SLACK for each
    WAIT of n cycles in between and S for each replay freeze.
    """

    RESET_DELAY = 4
    ENTRY_SLACK = 2

    def __init__(self, entries, two_ranks=True, log=None, acknowledge=0, freezes=None):
        self.log = log
        self.acknowledge = acknowledge
        self.freezes = freezes
        self.last_mrw = None
        self.last_reset = None
        self.errors = []
        self.steps = []
        for entry in entries:
            layout, fields = SEQ_ENTRY.unpack(entry)
            if layout is None:
                raise ValueError(f"entry {entry:#010x} has an illegal opcode")
            if layout.name == "DONE":
                break
            if layout.name == "WAIT":
                self.steps.append(("wait", fields["CYCLES"]))
            elif layout.name == "RESET":
                self.steps.append(("reset", fields["LEVEL"]))
            elif layout.name == "MRW":
                command = (fields["RCD"], fields["ADDR"], fields["DATA"])
                subch = [s for s in range(2) if (fields["SUBCH"] >> s) & 1]
                for rank in range(2 if two_ranks else 1):
                    if (fields["RANKS"] >> rank) & 1 and subch:
                        self.steps.append(("mrw", rank, {s: command for s in subch}))
        self.index = 0
        self.pending = None
        self.last_event = None
        self.waited = 0
        self.skipped = 0

    def error(self, text):
        self.errors.append(text)
        if self.log is not None and len(self.errors) <= 10:
            self.log.error(text)

    def consume_waits(self):
        while self.index < len(self.steps) and self.steps[self.index][0] == "wait":
            self.waited += self.steps[self.index][1]
            self.skipped += 1
            self.index += 1

    def check_wait(self, cycle, what):
        if self.last_event is not None and cycle - self.last_event < self.waited:
            self.error(f"cycle {cycle}: {what} {cycle - self.last_event} cycles after the previous list "
                       f"command, the WAIT entries before it need {self.waited}")

    def event_done(self, cycle):
        self.last_event = cycle
        self.waited = 0
        self.skipped = 0

    @property
    def done(self):
        return all(step[0] == "wait" for step in self.steps[self.index:]) and not self.pending

    def schedule_from(self):
        """First cycle in which the list allows a scheduled command."""
        remaining = sum(step[1] for step in self.steps[self.index:] if step[0] == "wait")
        return (self.last_event or 0) + self.waited + remaining

    def command(self, subch, t, cmd):
        cycle = t // PHASES
        what = f"{cmd.kind.name} rank {cmd.rank} on sub-channel {'AB'[subch]}"
        if cmd.kind != Cmd.MRW:
            if not self.done or cycle < self.schedule_from():
                self.error(f"cycle {cycle}: {what} before the command list was done")
            return
        if self.done:
            return
        if not self.pending:
            self.consume_waits()
            step = self.steps[self.index] if self.index < len(self.steps) else ("end",)
            if step[0] != "mrw":
                self.error(f"cycle {cycle}: {what} where the list expects {step[0]} {step[1:]}")
                return
            self.check_wait(cycle, what)
            self.pending = dict(step[2])
            self.pending_rank = step[1]
            self.index += 1
        expected = self.pending.pop(subch, None)
        seen = (int(cmd.mr_rcd), cmd.mr_addr, cmd.mr_data)
        if expected is None or cmd.rank != self.pending_rank or seen != expected:
            self.error(f"cycle {cycle}: {what} rcd {seen[0]} address {seen[1]:#04x} data {seen[2]:#04x}, "
                       f"the list expects rank {self.pending_rank} {expected}")
        self.event_done(cycle)
        self.last_mrw = cycle

    def frozen_cycles(self, first, last):
        """Cycles of replay freezes whose ALERT falls from cycle first to cycle last."""
        if self.freezes is None:
            return 0
        return sum(shift for alert, shift in self.freezes() if first <= alert <= last)

    def reset_level(self, cycle, level):
        """dfi_reset_n changed to level in cycle."""
        if self.pending:
            self.error(f"cycle {cycle}: dfi_reset_n went {level} before the MRWs of entry were issued")
            self.pending = None
        self.consume_waits()
        step = self.steps[self.index] if self.index < len(self.steps) else ("end",)
        if step[0] != "reset" or step[1] != level:
            self.error(f"cycle {cycle}: dfi_reset_n went {level} where the list expects {step}")
            return
        self.check_wait(cycle, f"dfi_reset_n {level}")
        if self.last_mrw is not None and cycle < self.last_mrw + self.acknowledge:
            self.error(f"cycle {cycle}: dfi_reset_n went {level} {cycle - self.last_mrw} cycles after the last MRW "
                       f"reached the device, before its acknowledgement K = {self.acknowledge} cycles later")
        if self.last_event is not None:
            limits = [self.last_reset + self.RESET_DELAY] if self.last_reset is not None else []
            if self.last_mrw is not None:
                limits.append(self.last_mrw + self.acknowledge + self.RESET_DELAY)
            reference = max(limits)
            latest = reference + self.waited + self.ENTRY_SLACK * self.skipped + \
                self.frozen_cycles(self.last_event, cycle)
            if cycle > latest:
                self.error(f"cycle {cycle}: dfi_reset_n went {level} {cycle - latest} cycles later than the entry "
                           f"before it allows")
        self.index += 1
        self.event_done(cycle)
        self.last_reset = cycle

    def finish(self):
        if not self.done:
            self.error(f"the list stopped at step {self.index} of {len(self.steps)}: "
                       f"{self.steps[self.index] if self.index < len(self.steps) else self.pending}")
        return self.errors

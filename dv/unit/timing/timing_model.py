"""DDR5 command timing rules of one sub-channel, kept as last-command times."""

from dataclasses import dataclass

NUM_RANKS = 2
NUM_BG = 8
NUM_BANK = 4
BANKS_PER_RANK = NUM_BG * NUM_BANK
LOOKAHEAD = 2

# Command kinds as coded on the DFI command interface
NOP, ACT, RD, WR, PRE, PRESB, PREAB, REFAB, REFSB, RFMAB, RFMSB, MRW, PDE, PDX, SRE, SRX = range(16)
COLUMN_KINDS = (RD, WR)
ROW_KINDS = (ACT, PRE, PRESB, PREAB, REFAB, REFSB, RFMAB, RFMSB, MRW, PDE, PDX, SRE, SRX)
PRECHARGE_KINDS = (PRE, PRESB, PREAB)

# Rules that any command of the rank obeys, with the command that starts them
ANY_RULES = {
    "refab_to_any": "refab",
    "rfmab_to_any": "rfmab",
    "mrw_to_any": "mrw",
    "pd_exit": "pdx",
    "sr_exit": "srx",
}

# Timing field of each rule, where the rule name differs from it
RULE_FIELD = {
    "refsb_to_act": "refsb_to_any",
    "rfmsb_to_act": "rfmsb_to_any",
    "ref_after_pre": "pre_to_act",
    "ref_after_rda": "rda_to_act",
    "ref_after_wra": "wra_to_act",
    "pd_after_rd": "rd_to_pre",
    "pd_after_wr": "wr_to_pre",
    "sb_after_pre": "pre_to_act",
    "sb_after_rda": "rda_to_act",
    "sb_after_wra": "wra_to_act",
    "refsb_to_sb": "refsb_to_any",
    "rfmsb_to_sb": "rfmsb_to_any",
    "sb_to_other": "refsb_to_other",
    "sb_gap_rank": "refsb_to_other",
    "ref_after_refsb": "refsb_to_any",
    "ref_after_rfmsb": "rfmsb_to_any",
}

# The engine keeps tREFSBRD before every activate and same-bank refresh of the rank, the
# bank index of the last one included. The issue-point checker has no such rule.
ENGINE_ONLY_RULES = {"sb_gap_rank"}

ANY = set(ANY_RULES)

# Rules that each readiness output covers, and the command it stands for
OUTPUT_RULES = {
    "bank_act_ok": {"act_to_act_bank", "pre_to_act", "rda_to_act", "wra_to_act", "refsb_to_act", "rfmsb_to_act"},
    "bank_pre_ok": {"act_to_pre", "rd_to_pre", "wr_to_pre"} | ANY,
    "bank_rd_ok": {"act_to_col"},
    "bank_wr_ok": {"act_to_col"},
    "bg_act_ok": {"act_to_act_l"},
    "bg_rd_ok": {"rd_to_rd_l", "wr_to_rd_l"},
    "bg_wr_ok": {"wr_to_wr_l"},
    "rank_act_ok": {"act_to_act_s", "faw", "sb_gap_rank"} | ANY,
    "rank_rd_ok": {"rd_to_rd_s", "wr_to_rd_s", "rd_to_rd_rank", "wr_to_rd_rank"} | ANY,
    "rank_wr_ok": {"wr_to_wr_s", "wr_to_wr_rank", "rd_to_wr"} | ANY,
    "rank_ref_ok": {"ref_after_pre", "ref_after_rda", "ref_after_wra", "ref_after_refsb",
                    "ref_after_rfmsb"} | ANY,
    "rank_mrw_ok": set(ANY),
    "rank_pd_ok": {"pd_after_rd", "pd_after_wr", "pd_min", "sr_min"} | ANY,
    "rank_refsb_ok": {"sb_gap_rank"} | ANY,
}

# Rules of an activate two cycles after one issuing now, checked by rank_act_spaced_ok
SPACED_RULES = {"act_to_act_s", "faw", "sb_gap_rank"} | ANY

OUTPUT_KINDS = {
    "bank_act_ok": (ACT,),
    "bank_pre_ok": (PRE,),
    "bank_rd_ok": (RD,),
    "bank_wr_ok": (WR,),
    "bg_act_ok": (ACT,),
    "bg_rd_ok": (RD,),
    "bg_wr_ok": (WR,),
    "rank_act_ok": (ACT,),
    "rank_rd_ok": (RD,),
    "rank_wr_ok": (WR,),
    "rank_ref_ok": (REFAB,),
    "rank_mrw_ok": (MRW,),
    "rank_pd_ok": (PDE, PDX, SRE, SRX),
    "rank_refsb_ok": (REFSB,),
}


@dataclass(frozen=True)
class Cmd:
    kind: int
    rank: int = 0
    bg: int = 0
    bank: int = 0
    ap: bool = False


def stamps_of(cmd):
    """Keys of the last-command table that a command sets."""
    r, g, b = cmd.rank, cmd.bg, cmd.bank
    keys = []
    if cmd.kind == ACT:
        keys += [("act", r, g, b), ("act_bg", r, g), ("act_rank", r)]
    elif cmd.kind in COLUMN_KINDS:
        name = "rd" if cmd.kind == RD else "wr"
        keys += [(name, r, g, b), (name + "_bg", r, g), (name + "_rank", r), (name + "_any",)]
        if cmd.ap:
            keys += [(name + "a", r, g, b), (name + "a_rank", r)]
    elif cmd.kind == PRE:
        keys += [("pre", r, g, b), ("pre_rank", r)]
    elif cmd.kind == PRESB:
        keys += [("pre", r, gg, b) for gg in range(NUM_BG)] + [("pre_rank", r)]
    elif cmd.kind == PREAB:
        keys += [("pre", r, gg, bb) for gg in range(NUM_BG) for bb in range(NUM_BANK)]
        keys += [("pre_rank", r)]
    elif cmd.kind in (REFSB, RFMSB):
        keys += [("refsb" if cmd.kind == REFSB else "rfmsb", r, b), ("sb_rank", r)]
    else:
        keys += [({REFAB: "refab", RFMAB: "rfmab", MRW: "mrw", PDE: "pde", PDX: "pdx", SRE: "sre", SRX: "srx"}[cmd.kind], r)]
    return keys


class TimingModel:
    """Times are counted in cycles that are not frozen, so a freeze stops every rule."""

    def __init__(self, timing):
        self.timing = dict(timing)
        self.reset()

    def reset(self):
        self.now = 0
        self.last = {}
        self.acts = [[] for _ in range(NUM_RANKS)]

    def need(self, rule):
        return self.timing[RULE_FIELD.get(rule, rule)]

    def record(self, cmd):
        for key in stamps_of(cmd):
            self.last[key] = self.now
        if cmd.kind == ACT:
            self.acts[cmd.rank] = (self.acts[cmd.rank] + [self.now])[-4:]

    def advance(self, frozen):
        if not frozen:
            self.now += 1

    def violations(self, cmd, at, rules=None, beside=None):
        """Rules broken by cmd at time at, against the history and a command beside it in its cycle."""
        near = set(stamps_of(beside)) if beside is not None else set()
        broken = set()

        def check(rule, key):
            if rules is not None and rule not in rules:
                return
            start = at if key in near else self.last.get(key)
            if start is not None and at - start < self.need(rule):
                broken.add(rule)

        r, g, b = cmd.rank, cmd.bg, cmd.bank
        other = 1 - r
        for rule, name in ANY_RULES.items():
            check(rule, (name, r))

        if cmd.kind == ACT:
            check("act_to_act_bank", ("act", r, g, b))
            check("pre_to_act", ("pre", r, g, b))
            check("rda_to_act", ("rda", r, g, b))
            check("wra_to_act", ("wra", r, g, b))
            check("refsb_to_act", ("refsb", r, b))
            check("rfmsb_to_act", ("rfmsb", r, b))
            check("act_to_act_l", ("act_bg", r, g))
            check("act_to_act_s", ("act_rank", r))
            check("sb_gap_rank", ("sb_rank", r))
            for other_index in range(NUM_BANK):
                if other_index != b:
                    check("sb_to_other", ("refsb", r, other_index))
                    check("sb_to_other", ("rfmsb", r, other_index))
            if rules is None or "faw" in rules:
                acts = list(self.acts[r])
                if beside is not None and beside.kind == ACT and beside.rank == r:
                    acts = (acts + [at])[-4:]
                if len(acts) == 4 and at - acts[0] < self.timing["faw"]:
                    broken.add("faw")
        elif cmd.kind == RD:
            check("act_to_col", ("act", r, g, b))
            check("rd_to_rd_l", ("rd_bg", r, g))
            check("wr_to_rd_l", ("wr_bg", r, g))
            check("rd_to_rd_s", ("rd_rank", r))
            check("wr_to_rd_s", ("wr_rank", r))
            check("rd_to_rd_rank", ("rd_rank", other))
            check("wr_to_rd_rank", ("wr_rank", other))
        elif cmd.kind == WR:
            check("act_to_col", ("act", r, g, b))
            check("wr_to_wr_l", ("wr_bg", r, g))
            check("wr_to_wr_s", ("wr_rank", r))
            check("wr_to_wr_rank", ("wr_rank", other))
            check("rd_to_wr", ("rd_any",))
        elif cmd.kind in PRECHARGE_KINDS:
            if cmd.kind == PRE:
                banks = [(g, b)]
            elif cmd.kind == PRESB:
                banks = [(gg, b) for gg in range(NUM_BG)]
            else:
                banks = [(gg, bb) for gg in range(NUM_BG) for bb in range(NUM_BANK)]
            for gg, bb in banks:
                check("act_to_pre", ("act", r, gg, bb))
                check("rd_to_pre", ("rd", r, gg, bb))
                check("wr_to_pre", ("wr", r, gg, bb))
        elif cmd.kind in (REFAB, RFMAB):
            check("ref_after_pre", ("pre_rank", r))
            check("ref_after_rda", ("rda_rank", r))
            check("ref_after_wra", ("wra_rank", r))
            for index in range(NUM_BANK):
                check("ref_after_refsb", ("refsb", r, index))
                check("ref_after_rfmsb", ("rfmsb", r, index))
        elif cmd.kind in (REFSB, RFMSB):
            for gg in range(NUM_BG):
                check("sb_after_pre", ("pre", r, gg, b))
                check("sb_after_rda", ("rda", r, gg, b))
                check("sb_after_wra", ("wra", r, gg, b))
            check("refsb_to_sb", ("refsb", r, b))
            check("rfmsb_to_sb", ("rfmsb", r, b))
            check("sb_gap_rank", ("sb_rank", r))
            for other_index in range(NUM_BANK):
                if other_index != b:
                    check("sb_to_other", ("refsb", r, other_index))
                    check("sb_to_other", ("rfmsb", r, other_index))
        elif cmd.kind in (PDE, SRE):
            check("pd_after_rd", ("rd_rank", r))
            check("pd_after_wr", ("wr_rank", r))
        # Power entry and mode-register writes keep the rules of a refresh
        if cmd.kind in (PDE, SRE, MRW):
            check("ref_after_pre", ("pre_rank", r))
            check("ref_after_rda", ("rda_rank", r))
            check("ref_after_wra", ("wra_rank", r))
            for index in range(NUM_BANK):
                check("ref_after_refsb", ("refsb", r, index))
                check("ref_after_rfmsb", ("rfmsb", r, index))
        elif cmd.kind == PDX:
            check("pd_min", ("pde", r))
        elif cmd.kind == SRX:
            check("sr_min", ("sre", r))
        return broken

    def legal(self, cmd, beside=None):
        return not self.violations(cmd, self.now, beside=beside)

    def issue_faults(self, col, row):
        """Rules broken by the commands of this cycle, as the issue-point checker reports them."""
        broken = set()
        if col is not None:
            broken |= self.violations(col, self.now, beside=row)
        if row is not None:
            broken |= self.violations(row, self.now, beside=col)
        return broken - ENGINE_ONLY_RULES

    def expected_outputs(self):
        """Readiness bits for commands LOOKAHEAD cycles after the current one."""
        at = self.now + LOOKAHEAD
        out = {}
        for name, rules in OUTPUT_RULES.items():
            kinds = OUTPUT_KINDS[name]
            if name.startswith("bank_"):
                places = [(r, g, b) for r in range(NUM_RANKS) for g in range(NUM_BG) for b in range(NUM_BANK)]
            elif name.startswith("bg_"):
                places = [(r, g, 0) for r in range(NUM_RANKS) for g in range(NUM_BG)]
            else:
                places = [(r, 0, 0) for r in range(NUM_RANKS)]
            value = 0
            for index, (r, g, b) in enumerate(places):
                if all(not self.violations(Cmd(kind, r, g, b), at, rules) for kind in kinds):
                    value |= 1 << index
            out[name] = value
        out["rank_act_spaced_ok"] = sum(self.spaced_ok(r) << r for r in range(NUM_RANKS))
        return out

    def spaced_ok(self, rank):
        """An activate LOOKAHEAD cycles after one issued to the rank now, in another bank group."""
        saved_last, saved_acts = dict(self.last), [list(acts) for acts in self.acts]
        self.record(Cmd(ACT, rank, 0, 0))
        ok = not self.violations(Cmd(ACT, rank, 1, 0), self.now + LOOKAHEAD, SPACED_RULES)
        self.last, self.acts = saved_last, saved_acts
        return int(ok)

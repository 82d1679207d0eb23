"""Unit tests of the refresh debt, in all-bank and same-bank mode, and the row-hammer management."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_PS = 1666
NUM_RANKS = 2

NUM_BG = 8
NUM_BANK = 4
BANKS_PER_RANK = NUM_BG * NUM_BANK
RAA_MAX = (1 << 10) - 1

# Command kinds as coded on the DFI command interface
ACT = 1
REFAB = 7
REFSB = 8
RFMAB = 9
RFMSB = 10
SRE = 14
SRX = 15


class HammerModel:
    """Activates per bank since management, less the decrement, and per bank group per sub-window."""

    def __init__(self):
        self.raa = [[0] * BANKS_PER_RANK for _ in range(NUM_RANKS)]
        self.active_cycles = 0
        self.window = 0
        self.acts = {}
        self.sums = (0, 0)
        self.outputs = (0, 0, 0, 0, 0)

    def cycle(self, config, kind, rank, bg, bank):
        manage, block, decrement = config["raa_manage"], config["raa_block"], config["raa_decrement"]
        sub, limit = config["hammer_sub_cycles"], config["hammer_limit"]
        active = bool(config["enable"] and sub and limit)
        # An activate counts in the sub-window of its cycle, also in the last cycle of one
        if kind == ACT:
            index = bg * NUM_BANK + bank
            self.raa[rank][index] = min(self.raa[rank][index] + 1, RAA_MAX)
            key = (rank, bg, self.window)
            self.acts[key] = self.acts.get(key, 0) + 1
        elif kind in (RFMAB, RFMSB):
            for index in range(BANKS_PER_RANK):
                if kind == RFMAB or index % NUM_BANK == bank:
                    self.raa[rank][index] = max(self.raa[rank][index] - max(decrement, 1), 0)
        # A replay freeze stops the sub-window timer
        if active:
            if not config["freeze"]:
                if (self.active_cycles + 1) % sub == 0:
                    self.window += 1
                self.active_cycles += 1
        else:
            self.active_cycles = 0
        request = blocked = group_blocked = rank_blocked = index_blocked = 0
        for r in range(NUM_RANKS):
            for index in range(BANKS_PER_RANK):
                bit = r * BANKS_PER_RANK + index
                hit = block != 0 and self.raa[r][index] >= block
                request |= (manage != 0 and self.raa[r][index] >= manage) << bit
                blocked |= hit << bit
                rank_blocked |= hit << r
                index_blocked |= hit << (r * NUM_BANK + index % NUM_BANK)
            for g in range(NUM_BG):
                recent = sum(self.acts.get((r, g, w), 0) for w in range(self.window - 8, self.window + 1))
                group_blocked |= (active and recent >= limit) << (r * NUM_BG + g)
        # The blocks summed per rank and bank index follow the blocks a cycle later
        self.outputs = (request, blocked, group_blocked) + self.sums
        self.sums = (rank_blocked, index_blocked)


class RefreshModel:
    """Debt per rank and bank index: one refresh owed per completed interval of running cycles.

    The interval count starts when scheduling first begins, keeps running while the block is
    disabled, and stops while the rank is in self-refresh.
    A REFAB pays one refresh of every bank index of its rank, a REFSB one of its own index.
    REFSB goes in rounds: only to an index with the fewest REFSB commands of its rank.
    """

    def __init__(self):
        self.debt = [[0] * NUM_BANK for _ in range(NUM_RANKS)]
        self.same_bank_count = [[0] * NUM_BANK for _ in range(NUM_RANKS)]
        self.self_refresh = [False] * NUM_RANKS
        self.remaining = [0] * NUM_RANKS
        self.outputs = (0, 0, 0, 0, 0)

    def in_round(self, rank, index):
        counts = self.same_bank_count[rank]
        return counts[index] == min(counts)

    def cycle(self, run, same_bank, refi, postpone, pullin, kind, rank, bank=0):
        # Count each interval down, so that a new interval length starts with the next interval
        ticks = []
        for r in range(NUM_RANKS):
            counting = run and not self.self_refresh[r]
            ticks.append(counting and self.remaining[r] == 1)
            if not run:
                self.remaining[r] = refi
            elif counting:
                self.remaining[r] = refi if self.remaining[r] <= 1 else self.remaining[r] - 1
        if kind == REFSB:
            assert self.in_round(rank, bank), f"REFSB to bank index {bank} of rank {rank} outside its round"
            self.same_bank_count[rank][bank] += 1
        for r in range(NUM_RANKS):
            for i in range(NUM_BANK):
                if ticks[r]:
                    self.debt[r][i] += 1
                if rank == r and (kind == REFAB or (kind == REFSB and bank == i)):
                    self.debt[r][i] -= 1
        if kind in (SRE, SRX):
            self.self_refresh[rank] = kind == SRE
        due = pull = force = sb_pull = sb_force = 0
        for r in range(NUM_RANKS):
            debts = self.debt[r]
            if run and not same_bank:
                due |= (max(debts) >= 1) << r
                pull |= (max(debts) >= 1 or min(debts) > -pullin) << r
                force |= (max(debts) >= postpone) << r
            for i in range(NUM_BANK):
                if run and same_bank and self.in_round(r, i):
                    bit = r * NUM_BANK + i
                    sb_pull |= (debts[i] > -pullin) << bit
                    sb_force |= (debts[i] >= postpone) << bit
        self.outputs = (due, pull, force, sb_pull, sb_force)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = RefreshModel()
        self.hammer = HammerModel()
        self.config = {
            "enable": 0,
            "started": 0,
            "freeze": 0,
            "refresh_enable": 1,
            "same_bank": 0,
            "postpone_max": 4,
            "pullin_max": 2,
            "refi": 10,
            "raa_manage": 0,
            "raa_block": 0,
            "raa_decrement": 0,
            "hammer_sub_cycles": 0,
            "hammer_limit": 0,
        }
        self.hammer_outputs = (0, 0, 0, 0, 0)
        self.last_act = {}
        self.cycle = 0
        self.refreshes = [0] * NUM_RANKS
        self.same_bank_refreshes = [[0] * NUM_BANK for _ in range(NUM_RANKS)]

    async def start(self):
        dut = self.dut
        dut.rst_n.value = 0
        self.apply()
        self.drive(None, 0)
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        # The cycle after reset is not started, so the interval count holds the reset value of refi
        self.model.remaining = [self.config["refi"]] * NUM_RANKS

    def apply(self):
        # Scheduling stays begun once enabled, as in the sub-channel
        self.config["started"] = int(self.config["started"] or self.config["enable"])
        for name, value in self.config.items():
            getattr(self.dut, name).value = value

    def drive(self, kind, rank, bg=0, bank=0):
        self.dut.row_valid.value = int(kind is not None)
        self.dut.row_kind.value = kind or 0
        self.dut.row_rank.value = rank
        self.dut.row_bg.value = bg
        self.dut.row_bank.value = bank

    def outputs(self):
        dut = self.dut
        return (int(dut.ref_due.value), int(dut.ref_pullin.value), int(dut.ref_force.value),
                int(dut.sb_pullin.value), int(dut.sb_force.value))

    def hammer_state(self):
        dut = self.dut
        return (int(dut.rfm_req.value), int(dut.bank_act_block.value), int(dut.bg_act_block.value),
                int(dut.rank_act_block.value), int(dut.index_act_block.value))

    async def step(self, kind=None, rank=0, bg=0, bank=0):
        await FallingEdge(self.dut.clk)
        got = self.outputs()
        if got != self.model.outputs:
            raise AssertionError(f"cycle {self.cycle}: due, pullin, force, same-bank pull-in and force {got}, "
                                 f"model says {self.model.outputs}")
        self.hammer_outputs = self.hammer_state()
        for name, value, expected in zip(("rfm_req", "bank_act_block", "bg_act_block", "rank_act_block",
                                          "index_act_block"),
                                         self.hammer_outputs, self.hammer.outputs):
            if value != expected:
                raise AssertionError(f"cycle {self.cycle}: {name} is {value:#x}, model says {expected:#x}")
        self.apply()
        self.drive(kind, rank, bg, bank)
        config = self.config
        run = config["started"] and config["refresh_enable"]
        self.model.cycle(run, config["same_bank"], config["refi"], config["postpone_max"], config["pullin_max"],
                         kind, rank, bank)
        self.hammer.cycle(config, kind, rank, bg, bank)
        if kind == REFAB:
            self.refreshes[rank] += 1
        if kind == REFSB:
            self.same_bank_refreshes[rank][bank] += 1
        self.cycle += 1
        return got


@cocotb.test()
async def test_directed_debt(dut):
    """Debt grows every interval, forces at the postponement limit and stops at the pull-in limit."""
    bench = Bench(dut, seed=1)
    await bench.start()
    bench.config.update(enable=1, refi=10, postpone_max=3, pullin_max=2)
    rises = {}
    for cycle in range(40):
        due, _, force, _, _ = await bench.step()
        for name, value in (("due", due), ("force", force)):
            if value & 1 and name not in rises:
                rises[name] = cycle
    dut._log.info("rank 0 due in cycle %s, forced in cycle %s", rises.get("due"), rises.get("force"))
    # The outputs of cycle c show the debt after cycle c - 1, so the first
    # interval (cycles 0 to 9) shows in cycle 10 and the third in cycle 30.
    assert rises == {"due": 10, "force": 30}, rises
    # Four intervals are owed by now, so six refreshes reach the pull-in limit of two.
    for _ in range(6):
        await bench.step(REFAB, 0)
    due, pullin, _, _, _ = await bench.step()
    dut._log.info("after six refreshes: due %d, pull-in %d", due, pullin)
    assert (due & 1, pullin & 1) == (0, 0), (due, pullin)
    assert bench.model.debt[0] == [-2] * NUM_BANK


@cocotb.test()
async def test_random_policy(dut):
    """A scheduler stand-in refreshes early, late and on force, with self-refresh and disables."""
    bench = Bench(dut, seed=2)
    await bench.start()
    rng = bench.rng
    for round_index, refi in enumerate((4, 7, 25)):
        # Change the interval only while disabled, as the registers allow.
        bench.config.update(enable=0, refi=refi, postpone_max=rng.randint(1, 8), pullin_max=rng.randint(0, 8))
        got = await bench.step()
        bench.config["enable"] = 1
        in_self_refresh = [False] * NUM_RANKS
        for _ in range(1500):
            if rng.random() < 0.005:
                bench.config["enable"] ^= 1
            kind, rank = None, rng.randrange(NUM_RANKS)
            due, pullin, force, _, _ = got
            # Serve a forced rank first, as the scheduler must.
            forced = [r for r in range(NUM_RANKS) if force >> r & 1 and not in_self_refresh[r]]
            if forced:
                rank = forced[0]
            if in_self_refresh[rank]:
                if rng.random() < 0.05:
                    kind, in_self_refresh[rank] = SRX, False
            elif force >> rank & 1 or (due >> rank & 1 and rng.random() < 0.1):
                kind = REFAB
            elif pullin >> rank & 1 and rng.random() < 0.05:
                kind = REFAB
            elif rng.random() < 0.003:
                kind, in_self_refresh[rank] = SRE, True
            got = await bench.step(kind, rank)
        dut._log.info(
            "round %d (refi %d): cycle %d, refreshes %s, debt %s",
            round_index,
            refi,
            bench.cycle,
            bench.refreshes,
            bench.model.debt,
        )


@cocotb.test()
async def test_directed_hammer(dut):
    """Activates raise the management request, then the block, and management lowers both."""
    bench = Bench(dut, seed=3)
    await bench.start()
    bench.config.update(enable=1, refresh_enable=0, raa_manage=4, raa_block=6, raa_decrement=3)
    bit = 1 * BANKS_PER_RANK + 5 * NUM_BANK + 2
    seen = []
    for _ in range(6):
        await bench.step(ACT, 1, 5, 2)
        for _ in range(3):
            await bench.step()
        request, blocked, _, _, _ = bench.hammer_outputs
        seen.append((request >> bit & 1, blocked >> bit & 1))
    dut._log.info("request and block after each activate: %s", seen)
    assert seen == [(0, 0), (0, 0), (0, 0), (1, 0), (1, 0), (1, 1)], seen
    dut._log.info("same-bank management of bank 2 in rank 1")
    await bench.step(RFMSB, 1, 0, 2)
    await bench.step()
    request, blocked, _, _, _ = bench.hammer_outputs
    assert (request >> bit & 1, blocked >> bit & 1) == (0, 0)
    assert bench.hammer.raa[1][5 * NUM_BANK + 2] == 3


@cocotb.test()
async def test_random_hammer(dut):
    """A stand-in scheduler hammers a few banks, honours the blocks and answers management requests."""
    bench = Bench(dut, seed=4)
    await bench.start()
    rng = bench.rng
    for round_index, (sub, limit) in enumerate(((6, 20), (16, 40), (3, 9), (4, 3))):
        bench.config.update(
            enable=0,
            refresh_enable=0,
            raa_manage=rng.randint(4, 12),
            raa_decrement=rng.randint(2, 8),
            hammer_sub_cycles=sub,
            hammer_limit=limit,
        )
        bench.config["raa_block"] = bench.config["raa_manage"] + rng.randint(1, 6)
        await bench.step()
        bench.config["enable"] = 1
        issued = {"act": 0, "rfm": 0, "bank_blocked": 0, "group_blocked": 0, "frozen": 0}
        frozen = 0
        for _ in range(2000):
            request, blocked, group_blocked, _, _ = bench.hammer_outputs
            kind, rank, bg, bank = None, rng.randrange(NUM_RANKS), rng.randrange(3), rng.randrange(2)
            index = bg * NUM_BANK + bank
            # Freeze now and then, as a replay does, with no command shown meanwhile
            if frozen == 0 and rng.random() < 0.01:
                frozen = rng.randint(1, 2 * sub)
            bench.config["freeze"] = int(frozen > 0)
            # Activates to one bank group come at least three cycles apart, as tRRD_L makes them.
            if frozen:
                frozen -= 1
                issued["frozen"] += 1
            elif request and rng.random() < 0.2:
                bit = request.bit_length() - 1
                rank, index = divmod(bit, BANKS_PER_RANK)
                kind = rng.choice((RFMAB, RFMSB))
                bg, bank = divmod(index, NUM_BANK)
                issued["rfm"] += 1
            elif rng.random() < 0.6:
                if blocked >> (rank * BANKS_PER_RANK + index) & 1:
                    issued["bank_blocked"] += 1
                elif group_blocked >> (rank * NUM_BG + bg) & 1:
                    issued["group_blocked"] += 1
                elif bench.cycle - bench.last_act.get((rank, bg), -10) >= 3:
                    kind = ACT
                    bench.last_act[(rank, bg)] = bench.cycle
                    issued["act"] += 1
            await bench.step(kind, rank, bg, bank)
        bench.config["freeze"] = 0
        dut._log.info("round %d (sub-window %d, limit %d): %s", round_index, sub, limit, issued)
        assert issued["act"] > 200 and issued["rfm"] > 10 and issued["frozen"] > 0, issued


@cocotb.test()
async def test_directed_same_bank(dut):
    """Same-bank debt per index: the round, the force at the limit and the pull-in limit."""
    bench = Bench(dut, seed=5)
    await bench.start()
    # Program the mode and the interval while disabled, as the registers require
    bench.config.update(same_bank=1, refi=30, postpone_max=3, pullin_max=1)
    await bench.step()
    bench.config["enable"] = 1
    rise = None
    for cycle in range(100):
        due, _, force, _, sb_force = await bench.step()
        assert due == 0 and force == 0, "all-bank requests in same-bank mode"
        if sb_force == 0xFF and rise is None:
            rise = cycle
    dut._log.info("every bank index forced in cycle %s", rise)
    assert rise == 90, rise

    dut._log.info("refresh bank index 2 of rank 0; it leaves the round")
    await bench.step(REFSB, 0, 0, 2)
    _, _, _, sb_pullin, sb_force = await bench.step()
    assert (sb_pullin >> 2 & 1, sb_force >> 2 & 1) == (0, 0), (sb_pullin, sb_force)
    assert sb_force & 0xF == 0b1011, sb_force

    dut._log.info("finish the round of rank 0; index 2 comes back")
    for index in (0, 3, 1):
        await bench.step(REFSB, 0, 0, index)
    _, _, _, sb_pullin, sb_force = await bench.step()
    assert sb_pullin & 0xF == 0xF, sb_pullin

    dut._log.info("pull rank 1 in to the limit, one round at a time")
    while bench.model.debt[1] != [-1] * NUM_BANK:
        _, _, _, sb_pullin, _ = bench.model.outputs
        index = next(i for i in range(NUM_BANK) if sb_pullin >> (NUM_BANK + i) & 1)
        await bench.step(REFSB, 1, 0, index)
        await bench.step()
    _, _, _, sb_pullin, _ = await bench.step()
    assert sb_pullin >> NUM_BANK == 0, sb_pullin
    dut._log.info("rank 1 refreshed %s times per index", bench.same_bank_refreshes[1])


@cocotb.test()
async def test_random_both_modes(dut):
    """A stand-in scheduler in both modes, switching only while disabled, keeps every debt bounded."""
    bench = Bench(dut, seed=6)
    await bench.start()
    rng = bench.rng
    # Keep the limits, because lowering them leaves a debt past the new limit
    postpone = rng.randint(1, 6)
    pullin = rng.randint(0, 4)
    for round_index in range(8):
        same_bank = round_index % 2
        bench.config.update(enable=0, same_bank=same_bank, refi=rng.choice((24, 37, 50)), postpone_max=postpone,
                            pullin_max=pullin)
        got = await bench.step()
        bench.config["enable"] = 1
        issued = {"refab": 0, "refsb": 0, "forced": 0}
        for _ in range(1200):
            kind, rank, bank = None, rng.randrange(NUM_RANKS), 0
            _, pull, force, sb_pull, sb_force = got
            if same_bank:
                forced = [bit for bit in range(NUM_RANKS * NUM_BANK) if sb_force >> bit & 1]
                offered = [bit for bit in range(NUM_RANKS * NUM_BANK) if sb_pull >> bit & 1]
                if forced and rng.random() < 0.7:
                    rank, bank = divmod(rng.choice(forced), NUM_BANK)
                    kind = REFSB
                    issued["forced"] += 1
                elif offered and rng.random() < 0.08:
                    rank, bank = divmod(rng.choice(offered), NUM_BANK)
                    kind = REFSB
            else:
                if force >> rank & 1 and rng.random() < 0.7:
                    kind = REFAB
                    issued["forced"] += 1
                elif pull >> rank & 1 and rng.random() < 0.04:
                    kind = REFAB
            if kind == REFAB:
                issued["refab"] += 1
            elif kind == REFSB:
                issued["refsb"] += 1
                # Leave room for the manager to lower the request it has just served.
                got = await bench.step(kind, rank, 0, bank)
                kind = None
            got = await bench.step(kind, rank, 0, bank)
            for r in range(NUM_RANKS):
                for i in range(NUM_BANK):
                    debt = bench.model.debt[r][i]
                    assert -pullin - 1 <= debt <= postpone + 1, (r, i, debt)
        dut._log.info("round %d (%s, postpone %d, pull-in %d): %s, debt %s", round_index,
                      "same-bank" if same_bank else "all-bank", postpone, pullin, issued, bench.model.debt)


@cocotb.test()
async def test_stop_lowers_postpone_limit(dut):
    """A stop parks both ranks with debt 6 under POSTPONE_MAX 8 and lowers the limit to 2. After the SRX two
    intervals end before the first forced REFAB, which waits for T_XS, so the debt reaches 8. The limit from
    before the stop allows that while the new limit still forces refreshes."""
    refi, refresh_cycles, exit_cycles = 177, 177, 183
    old_limit, new_limit, parked_debt = 8, 2, 6
    bench = Bench(dut, seed=7)
    await bench.start()
    bench.config.update(refi=refi, postpone_max=old_limit, pullin_max=0)
    await bench.step()
    bench.config["enable"] = 1

    # Let the debt grow to 6 and park both ranks two cycles before the next interval ends
    while not (bench.model.debt[0][0] == parked_debt and bench.model.remaining[0] == 3):
        await bench.step()
    dut._log.info("cycle %d: stop with debt %d and %d cycles of the interval left", bench.cycle, parked_debt,
                  bench.model.remaining[0] - 1)
    bench.config["enable"] = 0
    await bench.step(SRE, 0)
    await bench.step(SRE, 1)
    for _ in range(10):
        await bench.step()
    dut._log.info("cycle %d: write POSTPONE_MAX %d while stopped", bench.cycle, new_limit)
    bench.config["postpone_max"] = new_limit
    for _ in range(10):
        await bench.step()
    assert bench.model.debt[0] == [parked_debt] * NUM_BANK, bench.model.debt

    # Resume and serve the forced refreshes of each rank T_XS after its SRX and tRFC apart
    bench.config["enable"] = 1
    srx = bench.cycle
    dut._log.info("cycle %d: resume with SRX", srx)
    await bench.step(SRX, 0)
    await bench.step(SRX, 1)
    next_refresh = [srx + exit_cycles, srx + 1 + exit_cycles]
    largest = [0] * NUM_RANKS
    first_refresh_debt = None
    refreshes = 0
    while refreshes < 12:
        _, _, force, _, _ = bench.model.outputs
        kind, rank = None, 0
        for r in range(NUM_RANKS):
            if bench.cycle >= next_refresh[r] and force >> r & 1:
                kind, rank = REFAB, r
                next_refresh[r] = bench.cycle + refresh_cycles
                refreshes += 1
                break
        if kind == REFAB and rank == 0 and first_refresh_debt is None:
            first_refresh_debt = bench.model.debt[0][0]
            dut._log.info("cycle %d: first forced REFAB to rank 0, debt %d", bench.cycle, first_refresh_debt)
        await bench.step(kind, rank)
        for r in range(NUM_RANKS):
            largest[r] = max(largest[r], max(bench.model.debt[r]))
    dut._log.info("cycle %d: %d forced REFABs after the SRX, largest debt per rank %s, debt now %s", bench.cycle,
                  refreshes, largest, bench.model.debt)
    assert first_refresh_debt == old_limit, f"debt {first_refresh_debt} at the first forced REFAB, not {old_limit}"
    assert largest == [old_limit] * NUM_RANKS, f"largest debt {largest}, expected {old_limit} for each rank"

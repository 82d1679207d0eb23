"""Oldest starved request against younger starved ones."""

import random

import cocotb

from mdc_tb.commands import CommandLog, line_address
from mdc_tb.ddr5 import PHASES, Cmd
from mdc_tb.env import Env
from mdc_tb.starvation import ADMIT_SLACK, StarvationCheck
from mdc_tb.traffic import random_bytes

LINE = 64
AGE_CAP = 64
ROUNDS = 6
ROUND_LIMIT = 4000
STREAM_QUEUED = 6
STREAM_COLUMNS = 64
# Cycles that the oldest's rules lag its starvation, from the age cap and from the column command of an older entry
RULE_DELAY = 4

# Bank B holds the oldest starved write and the younger starved reads, bank C a read stream that
# keeps the read batch running, and bank D the write that starts a fresh read batch
BANK_B = {"subch": 0, "rank": 0, "bg": 3, "bank": 1}
BANK_C = {"subch": 0, "rank": 0, "bg": 6, "bank": 2}
BANK_D = {"subch": 0, "rank": 0, "bg": 0, "bank": 3}
STREAM_ROW = 50
SYNC_ROW = 60


def bank_key(where):
    return (where["subch"], where["rank"], where["bg"], where["bank"])


def registers(env, precharge_tck):
    """Hold reads in one long batch and keep every row open until another row needs its bank."""
    regmap = env.regmap
    return {
        "SCHED": regmap.pack("SCHED", AUTO_PRECHARGE=0, AGE_CAP=AGE_CAP),
        "BATCH": regmap.pack("BATCH", WR_HIGH=64, WR_LOW=0, BATCH_MIN=255),
        "BATCH_LIMIT": regmap.pack("BATCH_LIMIT", RD_MAX=255, WR_MAX=16, CYCLES_MAX=4095),
        "REFRESH": regmap.pack("REFRESH", ENABLE=0),
        "T_RP": precharge_tck,
    }


class ReadStream:
    """Reads of one row of bank C, a few always waiting, counted off by their RD on the DFI."""

    def __init__(self, env, port, rng):
        self.env = env
        self.port = port
        self.rng = rng
        self.sent = 0
        self.served = 0
        self.events = []
        self.key = bank_key(BANK_C)
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if command.kind == Cmd.RD and (subch, command.rank, command.bg, command.bank) == self.key:
            self.served += 1

    async def run(self, stop):
        master = self.env.masters[self.port]
        while not stop["now"]:
            if self.sent - self.served < STREAM_QUEUED:
                address = line_address(row=STREAM_ROW, col=self.sent % STREAM_COLUMNS, **BANK_C)
                self.events.append(master.init_read(address, LINE, arid=self.rng.randrange(4)))
                self.sent += 1
            await self.env.cycles(1)
        for event in self.events:
            await event.wait()


def find_entry(check, address, kind):
    found = [e for e in check.entries if e.address == address and e.kind == kind]
    return found[-1] if found else None


async def wait_for(env, condition, text):
    deadline = env.now() + ROUND_LIMIT
    while not condition() and env.now() < deadline:
        await env.cycles(1)
    if not condition():
        env.scoreboard.error(f"{text} not seen within {ROUND_LIMIT} cycles")
        return False
    return True


def rule_start(check, oldest):
    """First cycle from which the oldest's own rules hold, or None while an older entry never issued.

    The write is starved from its admission plus the cap, and its B bounds the admission. An entry
    of the sub-channel handshaken before that B may have been admitted first and starved first, so
    the write is the oldest only from the fourth cycle after that entry's column command.
    """
    start = oldest.answered + AGE_CAP + RULE_DELAY + 1
    for entry in check.entries:
        if entry is oldest or entry.subch != oldest.subch or entry.accepted > oldest.answered:
            continue
        if entry.served is None:
            return None
        if entry.served // PHASES >= oldest.accepted:
            start = max(start, entry.served // PHASES + RULE_DELAY)
    return start


def judge_round(env, log, check, oldest, younger):
    """Judge bank B from the oldest's rule start to its column command; return the cases met."""
    start = rule_start(check, oldest)
    if start is None:
        env.scoreboard.error(f"an entry older than {oldest.describe()} reached no column command")
        return set()
    end = oldest.served // PHASES
    if end <= start:
        env.log.info("the oldest write issued at cycle %d, before its rules start at cycle %d", end, start)
        return set()

    # Check every row command of the bank in the window
    key = oldest.bank_key
    open_row = None
    states = [(0, None)]
    for subch, t, command in log.entries:
        if t >= oldest.served:
            break
        if subch != key[0] or command.rank != key[1]:
            continue
        same_bank = (command.bg, command.bank) == key[2:]
        closes = ((command.kind == Cmd.PRE and same_bank)
                  or (command.kind in (Cmd.RD, Cmd.WR) and same_bank and command.ap)
                  or (command.kind == Cmd.PRESB and command.bank == key[3])
                  or command.kind == Cmd.PREAB)
        cycle = t // PHASES
        if command.kind == Cmd.ACT and same_bank:
            if cycle >= start and command.row != oldest.row:
                env.scoreboard.error(f"cycle {cycle}: ACT of row {command.row} in bank {key} while the oldest "
                                     f"starved entry waits for row {oldest.row}: {oldest.describe()}")
            open_row = command.row
            states.append((cycle, open_row))
        elif closes:
            if cycle >= start and open_row == oldest.row:
                env.scoreboard.error(f"cycle {cycle}: {command.kind.name} closed row {open_row} of bank {key}, "
                                     f"which holds a hit of the oldest starved entry: {oldest.describe()}")
            open_row = None
            states.append((cycle, None))

    # Note whether a younger starved entry wanted the bank while it was closed or open at the oldest's row
    met = set()
    spans = [(cycle, states[index + 1][0] if index + 1 < len(states) else end, row)
             for index, (cycle, row) in enumerate(states)]
    for entry in younger:
        starved = entry.accepted + AGE_CAP + ADMIT_SLACK
        waits_until = end if entry.served is None else entry.served // PHASES
        for first, last, row in spans:
            first = max(first, start, starved)
            last = min(last, end, waits_until)
            if first >= last:
                continue
            if row is None:
                met.add("closed")
            elif row == oldest.row:
                met.add("hit")
    return met


async def oldest_against_younger(dut, name, seed, precharge_tck):
    """Starve a write to bank B and then reads to other rows of B, while a read batch holds the write."""
    env = Env(dut, name)
    await env.bring_up(registers=registers(env, precharge_tck))
    check = StarvationCheck(env, AGE_CAP, writes_from_b=True, oldest_rule=True)
    log = CommandLog(env)
    rng = random.Random(seed)
    stop = {"now": False}

    # Start the read stream on bank C
    stream = ReadStream(env, 0, random.Random(rng.random()))
    stream_task = cocotb.start_soon(stream.run(stop))
    await env.cycles(200)

    met = {"closed": 0, "hit": 0}
    events = []
    for number in range(ROUNDS):
        rows = [200 + 4 * number + offset for offset in range(4)]

        # Open bank B at a row that no later request of the round wants
        await env.read(2, line_address(row=rows[0], col=number, **BANK_B), LINE, arid=1)

        # Start a fresh read batch behind a single write to bank D
        sync = line_address(row=SYNC_ROW, col=number, **BANK_D)
        since = len(log.entries)
        events.append(env.masters[1].init_write(sync, random_bytes(rng, LINE), awid=1))

        def sync_written():
            return any(c.kind == Cmd.WR and (s, c.rank, c.bg, c.bank) == bank_key(BANK_D)
                       for s, _, c in log.entries[since:])

        if not await wait_for(env, sync_written, f"round {number}: WR of the write to bank D"):
            break
        since = len(log.entries)
        if not await wait_for(env, lambda: any(c.kind == Cmd.RD for _, _, c in log.entries[since:]),
                              f"round {number}: RD after the write to bank D"):
            break

        # Queue the write to bank B that becomes the oldest starved entry
        address = line_address(row=rows[1], col=number, **BANK_B)
        write = env.masters[1].init_write(address, random_bytes(rng, LINE), awid=2)
        await write.wait()
        events.append(write)
        oldest = find_entry(check, address, Cmd.WR)
        env.log.info("round %d: write %#x to row %d of bank B answered at cycle %d", number, address, rows[1],
                     oldest.answered)

        # Send reads of two other rows of bank B once the write is starved
        await env.cycles(max(oldest.answered + AGE_CAP + RULE_DELAY + 1 - env.now(), 1))
        reads = [line_address(row=rows[2 + index], col=number, **BANK_B) for index in range(2)]
        sent = [env.masters[2 + index].init_read(read, LINE, arid=2) for index, read in enumerate(reads)]
        events += sent
        env.log.info("round %d: reads of rows %d and %d of bank B sent at cycle %d", number, rows[2], rows[3],
                     env.now())

        # Wait for the write's column command, then judge the bank
        if not await wait_for(env, lambda: oldest.served is not None, f"round {number}: WR of {address:#x}"):
            break
        younger = [find_entry(check, read, Cmd.RD) for read in reads]
        found = judge_round(env, log, check, oldest, [entry for entry in younger if entry is not None])
        env.log.info("round %d: the write issued at cycle %d, younger starved reads met its bank %s", number,
                     oldest.served // PHASES, " and ".join(sorted(found)) or "in neither state")
        for case in found:
            met[case] += 1
        for event in sent:
            await event.wait()

    stop["now"] = True
    await stream_task
    for event in events:
        await event.wait()
    await env.drain()

    # Require both bank states in some round
    env.log.info("rounds with a younger starved read beside the oldest: %d with bank B closed, %d with it open "
                 "at the oldest's row", met["closed"], met["hit"])
    for case, count in met.items():
        if not count:
            env.scoreboard.error(f"no round had a younger starved read wait while bank B was {case}")
    await env.wait_idle()
    check.report(env.scoreboard)
    env.finish()


@cocotb.test()
async def oldest_write_keeps_bank_from_starved_reads(dut):
    """The oldest starved write keeps bank B, closed and then open at its row, against younger starved reads."""
    # Hold bank B closed for 200 cycles after the write's PRE, so that the reads pass the cap first
    await oldest_against_younger(dut, "oldest_claim", 9901, precharge_tck=800)

"""DFI command log and line addresses for directed refresh and power tests."""

from .ddr5 import PHASES, Cmd
from .traffic import Outstanding, random_bytes

LINE = 64
COLUMN_KINDS = (Cmd.RD, Cmd.WR)
ROW_KINDS = (Cmd.ACT, Cmd.RD, Cmd.WR)
REFRESH_KINDS = (Cmd.REFAB, Cmd.REFSB)
POWER_STATE = {Cmd.PDE: "powerdown", Cmd.SRE: "selfrefresh", Cmd.PDX: "active", Cmd.SRX: "active"}
STATUS_CODE = {"active": 0, "powerdown": 1, "selfrefresh": 2}


def line_address(subch=0, rank=0, bg=0, bank=0, row=0, col=0):
    """Byte address of a line under the linear map with two ranks and no fold."""
    return (subch | (bg << 1) | (col << 4) | (bank << 11) | (rank << 13) | (row << 14)) * LINE


class CommandLog:
    """Every DFI command with its sub-channel and time, in issue order."""

    def __init__(self, env):
        self.env = env
        self.entries = []
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        self.entries.append((subch, t, command))

    def select(self, kinds=None, subch=None, rank=None, bank=None, since=0, until=None):
        """Commands as (subch, tCK, command), filtered; since and until are in tCK."""
        found = []
        for entry_subch, t, command in self.entries:
            if kinds is not None and command.kind not in kinds:
                continue
            if subch is not None and entry_subch != subch:
                continue
            if rank is not None and command.rank != rank:
                continue
            if bank is not None and command.bank != bank:
                continue
            if t < since or (until is not None and t >= until):
                continue
            found.append((entry_subch, t, command))
        return found

    def last(self, kinds, subch, rank, before=None):
        found = self.select(kinds, subch, rank, until=before)
        return found[-1][1] if found else None

    def power_episodes(self, subch, rank):
        """(state, entry tCK, exit tCK or None) for each power-down and self-refresh of a rank."""
        episodes = []
        for _, t, command in self.select((Cmd.PDE, Cmd.PDX, Cmd.SRE, Cmd.SRX), subch, rank):
            if command.kind in (Cmd.PDE, Cmd.SRE):
                episodes.append([POWER_STATE[command.kind], t, None])
            elif episodes and episodes[-1][2] is None:
                episodes[-1][2] = t
        return [tuple(episode) for episode in episodes]

    def state_at(self, subch, rank, t):
        state = "active"
        for _, when, command in self.select((Cmd.PDE, Cmd.PDX, Cmd.SRE, Cmd.SRX), subch, rank, until=t + 1):
            state = POWER_STATE[command.kind]
        return state


def cycle_of(t):
    return t // PHASES


async def rank_traffic(env, port, rng, until_cycle, ranks, subch=(0, 1), read_share=0.67, outstanding=16,
                       ids=range(4), rows=1 << 12, banks=range(4)):
    """Random single-line reads and writes to the given ranks and banks until a cycle number."""
    master = env.masters[port]
    window = Outstanding(outstanding)
    issued = 0
    while env.now() < until_cycle:
        await window.admit()
        address = line_address(rng.choice(subch), rng.choice(ranks), rng.randrange(8), rng.choice(list(banks)),
                               rng.randrange(rows), rng.randrange(128))
        identifier = rng.choice(list(ids))
        if rng.random() < read_share:
            window.add(master.init_read(address, LINE, arid=identifier))
        else:
            window.add(master.init_write(address, random_bytes(rng, LINE), awid=identifier))
        issued += 1
    await window.finish()
    return issued

"""Rolling activation counts per bank, followed on the DFI command stream."""

from collections import defaultdict

from .ddr5 import NUM_BG, NUM_BANK, PHASES, Cmd


class ActivationCounts:
    """Mirrors the rolling activation counter of every bank and reports an ACT to a blocked bank.

    Every ACT raises its bank's count by one, and RFMAB (every bank of its rank) or RFMSB (its
    bank index in every bank group of its rank) lowers it by the decrement, not below zero. A bank
    is blocked while its count is at or above the block threshold, and then takes no ACT. The row
    opened by the ACT that reached the threshold first serves its queued hits, so the counts also
    note each such row closed before any column command to it.
    """

    def __init__(self, env, block, decrement, delivered=False):
        self.env = env
        self.block = block
        self.decrement = max(decrement, 1)
        self.counts = defaultdict(int)
        self.highest = 0
        self.blocked_at = {}
        self.violations = []
        self.managed = []
        self.unserved_blocks = {}
        self.closed_unserved = []

        # Behind an RCD model, follow what reaches the DRAM, so a replayed ACT counts once
        listeners = env.phy.dimm.delivered_listeners if delivered else env.phy.command_listeners
        listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if command.kind == Cmd.ACT:
            key = (subch, command.rank, command.bg, command.bank)
            if self.block and self.counts[key] >= self.block:
                text = (f"cycle {t // PHASES}: ACT to {key} row {command.row} while its count is "
                        f"{self.counts[key]}, at or above RAA.BLOCK {self.block} since cycle {self.blocked_at[key]}")
                self.violations.append(text)
                self.env.log.error(text)
            self.counts[key] += 1
            self.highest = max(self.highest, self.counts[key])
            if self.block and self.counts[key] == self.block:
                self.blocked_at[key] = t // PHASES
                self.unserved_blocks[key] = (t // PHASES, command.row)
        elif command.kind in (Cmd.RD, Cmd.WR):
            self.unserved_blocks.pop((subch, command.rank, command.bg, command.bank), None)
        elif command.kind == Cmd.PRE:
            self.closing(subch, t, command, [(command.bg, command.bank)])
        elif command.kind == Cmd.PRESB:
            self.closing(subch, t, command, [(g, command.bank) for g in range(NUM_BG)])
        elif command.kind == Cmd.PREAB:
            self.closing(subch, t, command, [(g, b) for g in range(NUM_BG) for b in range(NUM_BANK)])
        elif command.kind == Cmd.RFMAB:
            self.lower(subch, t, command, [(g, b) for g in range(NUM_BG) for b in range(NUM_BANK)])
        elif command.kind == Cmd.RFMSB:
            self.lower(subch, t, command, [(g, command.bank) for g in range(NUM_BG)])

    def closing(self, subch, t, command, banks):
        """Note a bank closed after the ACT that blocked it and before any column command to its row."""
        for bg, bank in banks:
            key = (subch, command.rank, bg, bank)
            opened = self.unserved_blocks.pop(key, None)
            if opened is not None:
                self.closed_unserved.append((key, opened[0], opened[1], t // PHASES, command.kind.name))

    def lower(self, subch, t, command, banks):
        self.managed.append((subch, t, command))
        for bg, bank in banks:
            key = (subch, command.rank, bg, bank)
            self.counts[key] = max(self.counts[key] - self.decrement, 0)

    def count(self, subch, rank, bg, bank):
        return self.counts[(subch, rank, bg, bank)]

    def report(self, scoreboard):
        self.env.log.info("activation counts: highest %d, %d refresh-management commands, %d ACTs to blocked banks",
                          self.highest, len(self.managed), len(self.violations))
        for text in self.violations:
            scoreboard.error(text)

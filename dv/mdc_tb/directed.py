"""Directed stimulus placed cycle by cycle, and the commands of one bank."""

import random

from .commands import line_address
from .ddr5 import PHASES, Cmd
from .starvation import COLUMN_STEP
from .traffic import random_bytes

LINE = 64


async def wait_all(events):
    for event in events:
        await event.wait()


async def send_schedule(env, schedule):
    """Send (offset, port, kind, address) requests, each in the cycle of its offset; returns their events."""
    events = []
    elapsed = 0
    for offset, port, kind, address in sorted(schedule, key=lambda item: item[0]):
        if offset > elapsed:
            await env.cycles(offset - elapsed)
            elapsed = offset
        master = env.masters[port]
        if kind == Cmd.RD:
            events.append(master.init_read(address, LINE, arid=port))
        else:
            events.append(master.init_write(address, random_bytes(random.Random(address + offset), LINE), awid=port))
    return events


def bank_commands(log, subch, rank, bg, bank, since=0):
    """Commands that act on one bank, as (cycle, command), in issue order."""
    found = []
    for entry_subch, t, command in log.entries:
        if entry_subch != subch or command.rank != rank or t < since:
            continue
        if command.kind == Cmd.PREAB or (command.kind == Cmd.PRESB and command.bank == bank):
            found.append((t // PHASES, command))
        elif command.kind in (Cmd.ACT, Cmd.PRE, Cmd.RD, Cmd.WR) and (command.bg, command.bank) == (bg, bank):
            found.append((t // PHASES, command))
    return found


class HitStream:
    """Read hits to one row of a bank from a few ports, with a few of them always waiting.

    The stream counts its own column commands on the DFI, so that its reads stay far younger
    than the age cap while the bank always holds a waiting row hit.
    """

    def __init__(self, env, rng, where, row, queued=6, ports=(0, 1)):
        self.env = env
        self.row = row
        self.queued = queued
        self.ports = ports
        self.rng = rng
        self.where = where
        self.sent = 0
        self.served = 0
        self.events = []
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if (command.kind == Cmd.RD and subch == self.where["subch"] and command.rank == self.where["rank"]
                and (command.bg, command.bank) == (self.where["bg"], self.where["bank"])
                and command.col // COLUMN_STEP < 64):
            self.served += 1

    async def run(self, stop):
        while not stop["now"]:
            if self.sent - self.served < self.queued:
                port = self.ports[self.sent % len(self.ports)]
                address = line_address(row=self.row, col=self.sent % 64, **self.where)
                self.events.append(self.env.masters[port].init_read(address, LINE, arid=self.rng.randrange(4)))
                self.sent += 1
            await self.env.cycles(1)
        await wait_all(self.events)

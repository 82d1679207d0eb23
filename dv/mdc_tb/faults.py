"""Fault planting and the error-handling bench."""

from . import ecc, mapping
from .env import Env
from .refmodel import LINE_MASK_ALL, SOURCE_READ, ErrorModel, decode_line
from .scoreboard import ErrorObserver

LINE = 64


def line_at(env, subch=0, rank=0, bg=0, bank=0, row=0, col=0):
    """AXI line of a DRAM location under the reset map (linear, no fold)."""
    line = subch | (bg << 1) | (col << 4) | (bank << 11) | (rank << 13) | (row << 14)
    if not env.map_cfg.two_ranks:
        line = subch | (bg << 1) | (col << 4) | (bank << 11) | (row << 13)
    location = mapping.map_line(env.map_cfg, line)
    assert (location.subch, location.rank, location.bg, location.bank, location.row, location.col) == (
        subch, rank, bg, bank, row, col)
    return line


def fault_mask(rng, devices, verdict, codewords=range(8)):
    """XOR mask of random nonzero symbols in the given devices with the wanted normal-decoding verdict.

    A stored burst is a codeword, so the verdict of a corrupted read depends on the mask alone.
    """
    for _ in range(200):
        mask = 0
        for device in devices:
            for k in codewords:
                mask = ecc.corrupt_symbol(mask, k, device, rng.randrange(1, 256))
        if decode_line(mask).verdict == verdict:
            return mask
    raise AssertionError(f"no mask of devices {devices} decodes {verdict}")


class Bench:
    """Environment, error model and observer of one test."""

    def __init__(self, env, model, observer):
        self.env = env
        self.model = model
        self.observer = observer

    def subch(self, line):
        return self.env.device_key(line)[0]

    def memory(self, line):
        subch, key = self.env.device_key(line)
        return self.env.phy.dimm.subch[subch], key

    def preload(self, line, data, source=SOURCE_READ):
        """Place a clean line in the device model and in the reference model, as if written long ago."""
        sub, key = self.memory(line)
        sub.memory[key] = ecc.encode_line(data)
        records = self.env.model.start_write(-1, 0, {line: (LINE_MASK_ALL, ecc.line_to_int(data))})
        self.env.model.end_write(records, 0)
        self.observer.tag(line, source)

    def corrupt(self, line, mask):
        sub, key = self.memory(line)
        sub.corrupt_stored(key, mask)

    def read_fault(self, line, mask, transient=False):
        sub, key = self.memory(line)
        sub.add_line_fault(key, mask, transient)

    def fail(self, line, value=True):
        """Expect SLVERR with zero data on every beat of the line."""
        self.env.model.mark_uncorrectable(line, value)

    async def settle(self):
        await self.env.drain()
        await self.env.wait_idle()
        self.observer.settle()

    async def check_all(self, expect_overflow=False):
        await self.settle()
        self.observer.check()
        await self.observer.check_log(expect_overflow)
        await self.observer.check_counters()
        await self.observer.check_devices()
        await self.observer.check_interrupts()


async def start(dut, name, mark_count=None, auto_retire=False, registers=None, read_delay_cycles=0):
    env = Env(dut, name, read_delay_cycles=read_delay_cycles)
    await env.bring_up(registers)
    regmap = env.regmap
    if mark_count is None:
        mark_count = regmap.get_field("ERR_CTRL", "MARK_COUNT", regmap["ERR_CTRL"].reset)
    await env.write_reg("ERR_CTRL", regmap.pack("ERR_CTRL", MARK_COUNT=mark_count, AUTO_RETIRE=int(auto_retire)))
    model = ErrorModel(mark_count, auto_retire)
    return Bench(env, model, ErrorObserver(env, model))


async def retire(bench, subch, rank, device, expect_error=False):
    """Write RETIRE and apply it to the model at the edge that samples its access phase."""
    env = bench.env
    value = env.regmap.pack("RETIRE", SUBCH=subch, RANK=rank, DEVICE=device)
    await env.write_reg("RETIRE", value, expect_error=expect_error)
    applied = bench.observer.retire(subch, rank, device, env.now())
    if applied == expect_error:
        env.scoreboard.error(f"RETIRE subch {subch} rank {rank} device {device}: the model "
                             f"{'accepts' if applied else 'refuses'} it, PSLVERR {int(expect_error)}")
    return value


def data_under_stuck_device(rng, device, value):
    """Random line data whose symbol of a data device differs from a stuck nibble in every codeword.

    Every read through that stuck device is then corrected and localizes it.
    """
    assert device < 8, "check symbols follow from the data"
    stuck = ((value & 0xF) << 4) | (value & 0xF)
    data = bytearray(rng.getrandbits(8) for _ in range(LINE))
    for codeword in range(8):
        while data[8 * codeword + device] == stuck:
            data[8 * codeword + device] = rng.getrandbits(8)
    return bytes(data)

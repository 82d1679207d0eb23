"""Address mapping reference."""

from collections import namedtuple
from dataclasses import dataclass, field

from .regs import RegisterMap

REGMAP = RegisterMap()

NUM_REGIONS = 8
LINE_ADDR_BITS = 34
REGION_SIZE_BITS = 26
BASE_LO_BITS = REGMAP["REGION0_BASE_LO"].field("ADDR").width
PITCH_BITS = 11
TILE_LOG_MAX = 7
TILE_LOG_SUM_MAX = 11
RECIP_SHIFT = 37
FOLD_OUTPUTS = ("subch", "bg0", "bg1", "bg2", "bank0", "bank1")
FOLD_REGISTERS = ("FOLD_SUBCH", "FOLD_BG0", "FOLD_BG1", "FOLD_BG2", "FOLD_BANK0", "FOLD_BANK1")
FOLD_RANK_BIT = 18
ROW_BITS_MIN = 14
ROW_BITS_MAX = 18

# Line index cut, from bit 0
SUBCH_BITS = 1
BG_BITS = 3
COL_BITS = 7
BANK_BITS = 2
BG_LSB = SUBCH_BITS
COL_LSB = BG_LSB + BG_BITS
BANK_LSB = COL_LSB + COL_BITS
RANK_LSB = BANK_LSB + BANK_BITS

Location = namedtuple("Location", "subch rank bg bank row col")


@dataclass
class Region:
    enable: bool = False
    tiled: bool = False
    base_line: int = 0
    size_lines: int = 0
    tile_w_log2: int = 0
    tile_h_log2: int = 0
    pitch_lines: int = 0

    def contains(self, line_addr):
        return self.enable and self.base_line <= line_addr < self.base_line + self.size_lines


def _empty_regions():
    return [Region() for _ in range(NUM_REGIONS)]


@dataclass
class MapConfig:
    two_ranks: bool = True
    row_bits: int = 16
    regions: list = field(default_factory=_empty_regions)
    fold_masks: list = field(default_factory=lambda: [0] * len(FOLD_OUTPUTS))


def _mask(bits):
    return (1 << bits) - 1


def _parity(value):
    return bin(value).count("1") & 1


def placement_top(tile_w_log2, tile_h_log2):
    """Position above the highest placed tile bit (P2)."""
    tw, th = tile_w_log2, tile_h_log2
    if th > 4:
        return tw + th
    if tw > 0:
        return 4 + tw
    return th


def region_legal(region):
    """True if a CFG write with this setting is accepted."""
    if not region.enable:
        return True
    size = region.size_lines
    if size == 0 or size >= 1 << REGION_SIZE_BITS:
        return False
    if not region.tiled:
        return True
    tw, th, pitch = region.tile_w_log2, region.tile_h_log2, region.pitch_lines
    if pitch == 0:
        return False
    if tw > TILE_LOG_MAX or th > TILE_LOG_MAX or tw + th > TILE_LOG_SUM_MAX:
        return False
    if pitch % (1 << tw) or size % (pitch << th):
        return False
    alignment = 1 << placement_top(tw, th)
    return region.base_line % alignment == 0 and size % alignment == 0


def recip(pitch_lines):
    """Reciprocal the register block computes for a pitch: ceil(2^37 / P)."""
    return -(-(1 << RECIP_SHIFT) // pitch_lines)


def match_region(cfg, line_addr):
    """Lowest-numbered enabled region holding the line, or None."""
    for index, region in enumerate(cfg.regions):
        if region.contains(line_addr):
            return index
    return None


def tile_place(region, line_addr):
    """Line index of a line in a tiled region."""
    tw, th, pitch = region.tile_w_log2, region.tile_h_log2, region.pitch_lines
    offset = line_addr - region.base_line
    y, x = divmod(offset, pitch)
    xi, tx = x & _mask(tw), x >> tw
    yi, ty = y & _mask(th), y >> th
    tile = ty * (pitch >> tw) + tx

    # Place the rows and columns inside the tile
    placed = 0
    used = set()
    for j in range(th):
        position = j if j < 4 else 4 + tw + (j - 4)
        placed |= ((yi >> j) & 1) << position
        used.add(position)
    for j in range(tw):
        placed |= ((xi >> j) & 1) << (4 + j)
        used.add(4 + j)

    # Fill the free positions with the tile number
    top = placement_top(tw, th)
    free = [p for p in range(top) if p not in used]
    for j, position in enumerate(free):
        placed |= ((tile >> j) & 1) << position
    placed |= (tile >> len(free)) << top
    return region.base_line + placed


def line_index(cfg, line_addr):
    index = match_region(cfg, line_addr)
    if index is None or not cfg.regions[index].tiled:
        return line_addr
    return tile_place(cfg.regions[index], line_addr)


def cut(cfg, index):
    """Split a line index into fields, before the fold."""
    subch = index & 1
    bg = (index >> BG_LSB) & _mask(BG_BITS)
    col = (index >> COL_LSB) & _mask(COL_BITS)
    bank = (index >> BANK_LSB) & _mask(BANK_BITS)
    if cfg.two_ranks:
        rank = (index >> RANK_LSB) & 1
        row = (index >> (RANK_LSB + 1)) & _mask(cfg.row_bits)
    else:
        rank = 0
        row = (index >> RANK_LSB) & _mask(cfg.row_bits)
    return subch, rank, bg, bank, row, col


def fold(cfg, subch, rank, bg, bank, row):
    source = (rank << FOLD_RANK_BIT) | row
    flips = [_parity(mask & source) for mask in cfg.fold_masks]
    subch ^= flips[0]
    bg ^= flips[1] | (flips[2] << 1) | (flips[3] << 2)
    bank ^= flips[4] | (flips[5] << 1)
    return subch, bg, bank


def map_line(cfg, line_addr):
    """Map a line address (byte address >> 6) to its DRAM location."""
    subch, rank, bg, bank, row, col = cut(cfg, line_index(cfg, line_addr))
    subch, bg, bank = fold(cfg, subch, rank, bg, bank, row)
    return Location(subch, rank, bg, bank, row, col)


def capacity_bytes(cfg):
    return 1 << (6 + SUBCH_BITS + BG_BITS + COL_BITS + BANK_BITS + int(bool(cfg.two_ranks)) + cfg.row_bits)


def from_registers(regs):
    """Build a MapConfig from register values keyed by the register description's names.

    A register that is missing takes its reset value.
    """
    def fields(name):
        return REGMAP.unpack(name, regs.get(name, REGMAP[name].reset))

    geometry = fields("GEOMETRY")
    cfg = MapConfig(two_ranks=bool(geometry["TWO_RANKS"]), row_bits=geometry["ROW_BITS"])
    for r in range(NUM_REGIONS):
        base_lo = fields(f"REGION{r}_BASE_LO")["ADDR"]
        base_hi = fields(f"REGION{r}_BASE_HI")["ADDR"]
        mode = fields(f"REGION{r}_CFG")
        cfg.regions[r] = Region(
            enable=bool(mode["ENABLE"]),
            tiled=bool(mode["TILED"]),
            base_line=(base_hi << BASE_LO_BITS) | base_lo,
            size_lines=fields(f"REGION{r}_SIZE")["LINES"],
            tile_w_log2=mode["TILE_W_LOG2"],
            tile_h_log2=mode["TILE_H_LOG2"],
            pitch_lines=mode["PITCH"],
        )
    cfg.fold_masks = [fields(name)["MASK"] for name in FOLD_REGISTERS]
    return cfg


def to_registers(cfg):
    """Register values that program a MapConfig."""
    regs = {"GEOMETRY": REGMAP.pack("GEOMETRY", TWO_RANKS=int(bool(cfg.two_ranks)), ROW_BITS=cfg.row_bits)}
    for r, region in enumerate(cfg.regions):
        base = region.base_line
        regs[f"REGION{r}_BASE_LO"] = REGMAP.pack(f"REGION{r}_BASE_LO", ADDR=base & _mask(BASE_LO_BITS))
        regs[f"REGION{r}_BASE_HI"] = REGMAP.pack(f"REGION{r}_BASE_HI", ADDR=(base >> BASE_LO_BITS) & _mask(8))
        regs[f"REGION{r}_SIZE"] = REGMAP.pack(f"REGION{r}_SIZE", LINES=region.size_lines & _mask(REGION_SIZE_BITS))
        regs[f"REGION{r}_CFG"] = REGMAP.pack(
            f"REGION{r}_CFG",
            ENABLE=int(region.enable),
            TILED=int(region.tiled),
            TILE_W_LOG2=region.tile_w_log2,
            TILE_H_LOG2=region.tile_h_log2,
            PITCH=region.pitch_lines,
        )
    for name, mask in zip(FOLD_REGISTERS, cfg.fold_masks):
        regs[name] = REGMAP.pack(name, MASK=mask)
    return regs

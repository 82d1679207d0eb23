"""Checks of the address mapping reference."""

import random

from mdc_tb import mapping
from mdc_tb.mapping import MapConfig, Region

SEED = 20261220


def tiled_region(base, tile_w_log2, tile_h_log2, pitch, rows):
    return Region(
        enable=True,
        tiled=True,
        base_line=base,
        size_lines=pitch * rows,
        tile_w_log2=tile_w_log2,
        tile_h_log2=tile_h_log2,
        pitch_lines=pitch,
    )


def legal_shapes():
    """Every legal tile shape with a few pitches and heights each."""
    shapes = []
    for tw in range(8):
        for th in range(8):
            if tw + th > 11:
                continue
            top = mapping.placement_top(tw, th)
            for tiles_across in (1, 2, 3, 5):
                pitch = tiles_across << tw
                if pitch >= 1 << 11:
                    continue
                # Smallest frame height whose size is a multiple of 2^P2
                rows = 1 << th
                while (pitch * rows) % (1 << top):
                    rows += 1 << th
                shapes.append((tw, th, pitch, rows))
    return shapes


def test_bijection_inside_every_legal_region():
    rng = random.Random(SEED)
    checked = 0
    for tw, th, pitch, rows in legal_shapes():
        size = pitch * rows
        if size > 1 << 16:
            continue
        base = rng.randrange(0, 64) << mapping.placement_top(tw, th)
        region = tiled_region(base, tw, th, pitch, rows)
        assert mapping.region_legal(region), (tw, th, pitch, rows)
        cfg = MapConfig(regions=[region] + [Region() for _ in range(7)])
        indices = {mapping.line_index(cfg, line) for line in range(base, base + size)}
        assert indices == set(range(base, base + size)), (tw, th, pitch, rows)
        checked += 1
    assert checked > 100


def test_illegal_region_refused():
    region = tiled_region(0, 3, 3, 24, 8)
    assert region.size_lines == 192
    assert not mapping.region_legal(region)


def test_other_illegal_settings():
    assert not mapping.region_legal(tiled_region(0, 2, 2, 6, 4))
    assert not mapping.region_legal(tiled_region(0, 6, 6, 64, 64))
    assert not mapping.region_legal(tiled_region(64, 3, 3, 32, 8))
    assert not mapping.region_legal(tiled_region(0, 3, 3, 0, 8))
    assert not mapping.region_legal(tiled_region(0, 3, 3, 32, 0))


def test_horizontal_neighbours_share_bank_and_row():
    rng = random.Random(SEED)
    for tw, th, pitch, rows in legal_shapes():
        if tw == 0:
            continue
        cfg = MapConfig(
            regions=[tiled_region(1 << 20, tw, th, pitch, rows)] + [Region() for _ in range(7)],
            fold_masks=[rng.getrandbits(19) for _ in range(6)],
        )
        for _ in range(20):
            y = rng.randrange(rows)
            x = rng.randrange(pitch)
            if (x + 1) % (1 << tw) == 0:
                continue
            line = (1 << 20) + y * pitch + x
            here = mapping.map_line(cfg, line)
            right = mapping.map_line(cfg, line + 1)
            assert (here.subch, here.rank, here.bg, here.bank, here.row) == (
                right.subch,
                right.rank,
                right.bg,
                right.bank,
                right.row,
            )
            assert here.col != right.col


def test_vertical_neighbours_spread():
    rng = random.Random(SEED)
    for tw, th, pitch, rows in legal_shapes():
        if th == 0:
            continue
        cfg = MapConfig(
            regions=[tiled_region(1 << 20, tw, th, pitch, rows)] + [Region() for _ in range(7)],
            fold_masks=[rng.getrandbits(19) for _ in range(6)],
        )
        for _ in range(20):
            y = rng.randrange(rows)
            if (y + 1) % (1 << th) == 0:
                continue
            line = (1 << 20) + y * pitch + rng.randrange(pitch)
            here = mapping.map_line(cfg, line)
            below = mapping.map_line(cfg, line + pitch)
            assert (here.subch, here.bg) != (below.subch, below.bg)


def test_linear_cut_and_fold():
    cfg = MapConfig(two_ranks=True, row_bits=16)
    line = (0x1234 << 14) | (1 << 13) | (2 << 11) | (0x55 << 4) | (5 << 1) | 1
    assert mapping.map_line(cfg, line) == mapping.Location(1, 1, 5, 2, 0x1234, 0x55)

    cfg.two_ranks = False
    assert mapping.map_line(cfg, line) == mapping.Location(1, 0, 5, 2, (0x1234 << 1) | 1, 0x55)

    # Fold the rank into the sub-channel
    cfg = MapConfig(two_ranks=True, row_bits=16, fold_masks=[1 << 18, 0, 0, 0, 0, 0])
    assert mapping.map_line(cfg, line) == mapping.Location(0, 1, 5, 2, 0x1234, 0x55)

    # Fold row bit 2 into bank bit 1
    cfg.fold_masks[5] = 1 << 2
    assert mapping.map_line(cfg, line) == mapping.Location(0, 1, 5, 0, 0x1234, 0x55)


def test_specification_example():
    cfg = MapConfig(two_ranks=True, row_bits=16)
    line = 0x8_3456_7890 >> 6
    assert line == 0x20D1_59E2
    assert mapping.map_line(cfg, line) == mapping.Location(0, 0, 1, 3, 0x8345, 0x1E)


def test_linear_region_needs_a_size():
    assert not mapping.region_legal(Region(enable=True, tiled=False, size_lines=0))
    assert mapping.region_legal(Region(enable=False, tiled=True, size_lines=0))
    assert mapping.region_legal(Region(enable=True, tiled=False, size_lines=1))


def test_first_enabled_region_wins():
    linear = Region(enable=True, tiled=False, base_line=0, size_lines=1 << 12)
    tiled = tiled_region(0, 2, 2, 16, 64)
    cfg = MapConfig(regions=[Region(), linear, tiled] + [Region() for _ in range(5)])
    assert mapping.match_region(cfg, 5) == 1
    assert mapping.line_index(cfg, 5) == 5
    cfg.regions[1].enable = False
    assert mapping.match_region(cfg, 5) == 2
    assert mapping.match_region(cfg, 1 << 12) is None


def test_capacity():
    assert mapping.capacity_bytes(MapConfig(two_ranks=True, row_bits=16)) == 64 << 30
    assert mapping.capacity_bytes(MapConfig(two_ranks=False, row_bits=14)) == 8 << 30


def test_register_round_trip():
    rng = random.Random(SEED)
    cfg = MapConfig(two_ranks=False, row_bits=17, fold_masks=[rng.getrandbits(19) for _ in range(6)])
    cfg.regions[3] = tiled_region(0x3_0000_0000 >> 6, 3, 2, 40, 16)
    cfg.regions[5] = Region(enable=True, tiled=False, base_line=0x1234, size_lines=77)
    assert mapping.from_registers(mapping.to_registers(cfg)) == cfg
    assert mapping.from_registers({}) == MapConfig()

"""Workload generators for the AXI ports."""

from dataclasses import dataclass

from . import mapping

LINE = 64
PAGE = 4096
BUS_BYTES = 32


def pause_pattern(rng, busy_share, mean_run=4):
    """Endless pause generator: True for about busy_share of the cycles, in runs."""
    while True:
        paused = rng.random() < busy_share
        for _ in range(rng.randint(1, 2 * mean_run)):
            yield paused


def random_bytes(rng, count):
    return bytes(rng.getrandbits(8) for _ in range(count))


def random_burst(rng, base, span, max_bytes=512, sizes=(5,), aligned=False):
    """Random INCR burst inside [base, base + span) that does not cross 4 KB."""
    size = rng.choice(sizes)
    beat = 1 << size
    length = rng.randint(1, max_bytes)
    address = base + rng.randrange(0, max(span - max_bytes, 1))
    if aligned:
        address -= address % beat
    room = PAGE - address % PAGE
    length = max(1, min(length, room, 256 * beat - (address % beat)))
    return address, length, size


class Outstanding:
    """Keeps at most limit operations of one master in flight."""

    def __init__(self, limit):
        self.limit = limit
        self.events = []
        self.lost = 0

    async def admit(self):
        while len(self.events) >= self.limit:
            event = self.events.pop(0)
            await event.wait()
            if event.data is None:
                self.lost += 1

    def add(self, event):
        self.events.append(event)

    async def finish(self):
        while self.events:
            event = self.events.pop(0)
            await event.wait()


@dataclass
class RandomMix:
    base: int = 0
    span: int = 1 << 24
    read_share: float = 0.5
    max_bytes: int = 512
    sizes: tuple = (5,)
    ids: tuple = (0, 1, 2, 3)
    outstanding: int = 8
    aligned: bool = False
    lock_share: float = 0.0


async def random_traffic(env, port, rng, count, mix):
    """Issue count random reads and writes on one port."""
    master = env.masters[port]
    epoch = env.epoch
    window = Outstanding(mix.outstanding)
    for index in range(count):
        await window.admit()
        if env.epoch != epoch:
            return index
        address, length, size = random_burst(rng, mix.base, mix.span, mix.max_bytes, mix.sizes, mix.aligned)
        identifier = rng.choice(mix.ids)
        lock = int(rng.random() < mix.lock_share)
        if rng.random() < mix.read_share:
            event = master.init_read(address, length, arid=identifier, size=size, lock=lock)
        else:
            event = master.init_write(address, random_bytes(rng, length), awid=identifier, size=size, lock=lock)
        window.add(event)
    await window.finish()
    return count


async def random_lines(env, port, rng, until_cycle, capacity, read_share=2 / 3, outstanding=32, ids=range(8)):
    """Uniformly random 64-byte reads and writes until a cycle number."""
    master = env.masters[port]
    window = Outstanding(outstanding)
    lines = capacity // LINE
    issued = 0
    while env.now() < until_cycle:
        await window.admit()
        address = rng.randrange(lines) * LINE
        identifier = rng.choice(list(ids))
        if rng.random() < read_share:
            event = master.init_read(address, LINE, arid=identifier)
        else:
            event = master.init_write(address, random_bytes(rng, LINE), awid=identifier)
        window.add(event)
        issued += 1
    await window.finish()
    return issued


@dataclass
class Frame:
    region: int
    base_line: int
    pitch_lines: int
    rows: int
    tile_w_log2: int
    tile_h_log2: int

    @property
    def size_lines(self):
        return self.pitch_lines * self.rows

    @property
    def base(self):
        return self.base_line * LINE

    def region_config(self):
        return mapping.Region(
            enable=True,
            tiled=True,
            base_line=self.base_line,
            size_lines=self.size_lines,
            tile_w_log2=self.tile_w_log2,
            tile_h_log2=self.tile_h_log2,
            pitch_lines=self.pitch_lines,
        )


def tiled_frames(count, first_line, pitch_lines=32, rows=64, tile_w_log2=3, tile_h_log2=4, gap_lines=0):
    """Frames placed one after another, each a tiled region of its own."""
    frames = []
    base = first_line
    for index in range(count):
        frame = Frame(index, base, pitch_lines, rows, tile_w_log2, tile_h_log2)
        frames.append(frame)
        alignment = 1 << mapping.placement_top(tile_w_log2, tile_h_log2)
        base += frame.size_lines + gap_lines
        base += -base % alignment
    return frames


def map_with_frames(frames, two_ranks=True, row_bits=16, fold_masks=None):
    cfg = mapping.MapConfig(two_ranks=two_ranks, row_bits=row_bits)
    for frame in frames:
        cfg.regions[frame.region] = frame.region_config()
    if fold_masks is not None:
        cfg.fold_masks = list(fold_masks)
    return cfg


async def tile_fetch(env, port, rng, frames, until_cycle, block_bytes=128, block_rows=16, outstanding=24,
                     ids=range(8)):
    """Fetch 2D reference blocks (one read burst per block row) from random frames."""
    master = env.masters[port]
    window = Outstanding(outstanding)
    issued = 0
    while env.now() < until_cycle:
        frame = rng.choice(frames)
        width = frame.pitch_lines * LINE
        x = rng.randrange(0, width - block_bytes + 1, LINE)
        y = rng.randrange(0, frame.rows - block_rows + 1)
        identifier = rng.choice(list(ids))
        for row in range(block_rows):
            await window.admit()
            address = frame.base + (y + row) * width + x
            window.add(master.init_read(address, block_bytes, arid=identifier))
            issued += 1
    await window.finish()
    return issued


async def motion_fetch(env, port, rng, frame, until_cycle, block_bytes=128, block_rows=16, reach_bytes=64,
                       reach_rows=8, outstanding=32, ids=range(8)):
    """Walk one frame's blocks in raster order and fetch each reference block near its own position."""
    master = env.masters[port]
    window = Outstanding(outstanding)
    width = frame.pitch_lines * LINE
    issued = 0
    while env.now() < until_cycle:
        for block_y in range(0, frame.rows - block_rows + 1, block_rows):
            for block_x in range(0, width - block_bytes + 1, block_bytes):
                if env.now() >= until_cycle:
                    break
                x = block_x + rng.randrange(-reach_bytes, reach_bytes + 1, LINE)
                y = block_y + rng.randrange(-reach_rows, reach_rows + 1)
                x = min(max(x, 0), width - block_bytes)
                y = min(max(y, 0), frame.rows - block_rows)
                identifier = rng.choice(list(ids))
                for row in range(block_rows):
                    await window.admit()
                    address = frame.base + (y + row) * width + x
                    window.add(master.init_read(address, block_bytes, arid=identifier))
                    issued += 1
    await window.finish()
    return issued


async def fill_frames(env, port, rng, frames, stripe_bytes=1024):
    """Write random content into every frame so later reads check real data."""
    master = env.masters[port]
    window = Outstanding(16)
    for frame in frames:
        total = frame.size_lines * LINE
        for offset in range(0, total, stripe_bytes):
            await window.admit()
            window.add(master.init_write(frame.base + offset, random_bytes(rng, stripe_bytes), awid=port))
    await window.finish()

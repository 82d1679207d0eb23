"""Register block: reset values, random read-back and refused accesses."""

import random

import cocotb

from mdc_tb.env import Env

WORD = 0xFFFFFFFF

# Registers whose writes start an action are written only by directed steps
DIRECTED = {"CTRL", "INIT_CTRL", "MRW_CMD", "PERF_CTRL", "RETIRE"}


def expected_reset(reg):
    """Reset value as read: wo fields and bits outside the fields read as 0."""
    value = 0
    for field in reg.fields:
        if field.access != "wo":
            value |= (field.reset << field.lsb) & field.mask
    return value


def strobe_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if (strobe >> byte) & 1)


def random_value(rng, reg):
    value = rng.getrandbits(32)
    if reg.name.startswith("REGION") and reg.name.endswith("_CFG"):
        # Keep the region disabled so that no region check starts
        value &= ~reg.field("ENABLE").mask
    return value


class Shadow:
    """What every register should read, from the register description and the writes made."""

    def __init__(self, regmap):
        self.regmap = regmap
        self.values = {name: expected_reset(reg) for name, reg in regmap.registers.items()}

    def forget_counters(self):
        for name, reg in self.regmap.registers.items():
            if 0x0c00 < reg.offset < 0x0e00:
                self.values[name] = None

    def write(self, name, value, strobe=0xF):
        reg = self.regmap[name]
        mask = reg.writable_mask & strobe_mask(strobe)
        self.values[name] = (self.values[name] & ~mask) | (value & mask)


async def check_all(env, shadow, names, label):
    """Read each register and compare with the shadow; PSLVERR on a mapped register is an error."""
    mismatches = 0
    for name in names:
        reg = env.regmap[name]
        data, error = await env.apb_access(reg.offset, False)
        expected = shadow.values[name]
        if expected is None:
            continue
        mask = WORD
        if name == "STATUS":
            mask &= ~reg.field("INIT_COMPLETE").mask
        if error:
            env.scoreboard.error(f"{label}: read of {name} at {reg.offset:#06x} refused with PSLVERR")
            mismatches += 1
        elif (data ^ expected) & mask:
            env.scoreboard.error(f"{label}: {name} reads {data:#010x}, expected {expected:#010x}")
            mismatches += 1
    return mismatches


@cocotb.test()
async def every_register_after_reset(dut):
    """Every register of the description reads its reset value, without PSLVERR."""
    env = Env(dut, "reset_values")
    await env.apply_reset()
    shadow = Shadow(env.regmap)
    names = list(env.regmap.registers)
    env.log.info("reading %d registers after reset", len(names))
    wrong = await check_all(env, shadow, names, "after reset")
    env.log.info("%d of %d registers differ from the description", wrong, len(names))
    env.finish()


@cocotb.test()
async def random_write_and_read_back(dut):
    """Random values and strobes into every writable field while disabled, then refusals while enabled."""
    env = Env(dut, "random_regs")
    regmap = env.regmap
    rng = random.Random(301)
    await env.apply_reset()
    shadow = Shadow(regmap)
    writable = [name for name, reg in regmap.registers.items() if reg.writable_mask and name not in DIRECTED]

    # Write every writable register in random order with random strobes, three rounds
    for round_index in range(3):
        order = list(writable)
        rng.shuffle(order)
        env.log.info("round %d: writing %d registers", round_index, len(order))
        for name in order:
            value = random_value(rng, regmap[name])
            strobe = 0xF if round_index == 0 else rng.randrange(1, 16)
            _, error = await env.apb_access(regmap.offset(name), True, value, strobe)
            if error:
                env.scoreboard.error(f"write of {name} = {value:#010x} refused while disabled")
            else:
                shadow.write(name, value, strobe)
        await check_all(env, shadow, list(regmap.registers), f"round {round_index}")

    # Write read-only registers and check nothing changes
    env.log.info("writing every read-only register")
    for name, reg in regmap.registers.items():
        if not reg.writable_mask and all(field.access == "ro" for field in reg.fields):
            await env.apb_access(reg.offset, True, WORD)
    await check_all(env, shadow, list(regmap.registers), "after writes to read-only registers")

    # Check the directed fields one by one
    if "PERF_CTRL" in regmap:
        env.log.info("checking PERF_CTRL")
        for value in (regmap.pack("PERF_CTRL", FREEZE=1), WORD, 0):
            _, error = await env.apb_access(regmap.offset("PERF_CTRL"), True, value)
            if error:
                env.scoreboard.error(f"PERF_CTRL = {value:#x} refused")
            shadow.write("PERF_CTRL", value)
            await check_all(env, shadow, ["PERF_CTRL"], f"PERF_CTRL after {value:#x}")

        # The snapshot now holds the cycles counted before the freeze
        shadow.forget_counters()
    if "INIT_CTRL" in regmap:
        env.log.info("checking INIT_CTRL refusals while not running")
        start = regmap.pack("INIT_CTRL", START=1)
        await expect_refused(env, shadow, "INIT_CTRL", start, "START while STATUS.RUNNING is 0")
        await expect_refused(env, shadow, "INIT_CTRL", regmap.pack("INIT_CTRL", START=1, SKIP=1),
                             "START with SKIP set")
        for value in (regmap.pack("INIT_CTRL", SKIP=1), 0):
            _, error = await env.apb_access(regmap.offset("INIT_CTRL"), True, value)
            if error:
                env.scoreboard.error(f"INIT_CTRL = {value:#x} refused")
            shadow.write("INIT_CTRL", value)
            await check_all(env, shadow, ["INIT_CTRL", "INIT_STATUS"], f"INIT_CTRL after {value:#x}")
    if "RETIRE" in regmap:
        await retire_each_slot(env, shadow, rng)
    if "MRW_CMD" in regmap:
        env.log.info("checking MRW_CMD refusal while not scheduling")
        legal = regmap.pack("MRW_CMD", ADDR=0x0D, DATA=0x5A, RANKS=1, SUBCH=3)
        await expect_refused(env, shadow, "MRW_CMD", legal, "a run-time MRW while not scheduling")

    # Restore the reset values and bring the block up
    env.log.info("restoring reset values")
    for name in writable:
        reset = expected_reset(regmap[name])
        await env.apb_access(regmap.offset(name), True, reset)
        shadow.write(name, reset)
    await check_all(env, shadow, writable, "after restore")
    await env.bring_up(reset=False)
    for name, value in env.reg_values.items():
        shadow.write(name, value)
    shadow.values["STATUS"] = regmap.pack("STATUS", RUNNING=1, IDLE=1)

    # Refuse every static register while enabled
    static = [name for name, reg in regmap.registers.items() if reg.static and reg.writable_mask]
    env.log.info("writing %d static registers while enabled", len(static))
    for name in static:
        before, _ = await env.apb_access(regmap.offset(name), False)
        await expect_refused(env, shadow, name, before ^ regmap[name].writable_mask, "a static register while enabled")

    # Write the other registers while enabled, except those that act on the running block
    running = [name for name in writable if not regmap[name].static and name not in ("PD_IDLE", "SR_IDLE")
               and not name.startswith("SEQ")]
    env.log.info("writing %d dynamic registers while enabled", len(running))
    for name in running:
        reg = regmap[name]
        value = regmap[name].reset if name in ("SCHED", "BATCH", "BATCH_LIMIT", "ADMIT") else random_value(rng, reg)
        _, error = await env.apb_access(reg.offset, True, value)
        if error:
            env.scoreboard.error(f"write of {name} = {value:#010x} refused while enabled")
        else:
            shadow.write(name, value)
    await check_all(env, shadow, list(regmap.registers), "while enabled")

    # Refuse an MRW with no rank or no sub-channel, and accept a legal one
    if "MRW_CMD" in regmap:
        env.log.info("checking MRW_CMD while scheduling")
        await expect_refused(env, shadow, "MRW_CMD", regmap.pack("MRW_CMD", ADDR=0x0D, RANKS=0, SUBCH=3),
                             "a run-time MRW with no rank")
        await expect_refused(env, shadow, "MRW_CMD", regmap.pack("MRW_CMD", ADDR=0x0D, RANKS=3, SUBCH=0),
                             "a run-time MRW with no sub-channel")
        legal = regmap.pack("MRW_CMD", ADDR=0x0D, DATA=0x5A, RANKS=1, SUBCH=3)
        _, error = await env.apb_access(regmap.offset("MRW_CMD"), True, legal)
        if error:
            env.scoreboard.error(f"legal MRW_CMD = {legal:#x} refused while scheduling")
        shadow.write("MRW_CMD", legal)
        await env.poll_field("MRW_STATUS", "BUSY", 0)
        await check_all(env, shadow, ["MRW_CMD", "MRW_STATUS"], "after a run-time MRW")
    env.finish()


async def retire_each_slot(env, shadow, rng):
    """Retire one device per rank and sub-channel; a second retirement and a device above 9 are refused."""
    regmap = env.regmap
    env.log.info("checking RETIRE")
    await expect_refused(env, shadow, "RETIRE", regmap.pack("RETIRE", DEVICE=12, RANK=1), "RETIRE of device 12")
    for slot in range(4):
        subch, rank = divmod(slot, 2)
        device = rng.randrange(10)
        value = regmap.pack("RETIRE", DEVICE=device, RANK=rank, SUBCH=subch)
        _, error = await env.apb_access(regmap.offset("RETIRE"), True, value)
        if error:
            env.scoreboard.error(f"RETIRE of device {device}, rank {rank}, sub-channel {subch} refused")
        shadow.write("RETIRE", value)
        state = f"DEVSTATE{slot}"
        shadow.values[state] = regmap.pack(state, MARKED=1, RETIRED=1, DEVICE=device)
        shadow.values["INT_STATUS"] |= regmap.pack("INT_STATUS", DEV_RETIRED=1)
        await check_all(env, shadow, ["RETIRE", state, "INT_STATUS"], f"after retiring in slot {slot}")
        other = regmap.pack("RETIRE", DEVICE=(device + 1) % 10, RANK=rank, SUBCH=subch)
        await expect_refused(env, shadow, "RETIRE", other, f"a second retirement in slot {slot}")
    await env.apb_access(regmap.offset("INT_STATUS"), True, regmap.pack("INT_STATUS", DEV_RETIRED=1))
    shadow.values["INT_STATUS"] &= ~regmap.pack("INT_STATUS", DEV_RETIRED=1)
    await check_all(env, shadow, ["INT_STATUS"], "after clearing DEV_RETIRED")


async def expect_refused(env, shadow, name, value, what):
    """A write refused with PSLVERR leaves the register as it was."""
    offset = env.regmap.offset(name)
    _, error = await env.apb_access(offset, True, value)
    if not error:
        env.scoreboard.error(f"{what}: write of {name} = {value:#010x} was not refused")
        shadow.write(name, value)
    await check_all(env, shadow, [name], f"after refused write of {what}")


@cocotb.test()
async def identification_after_reset_and_writes(dut):
    """ID and VERSION read their described values, and writes to them complete without PSLVERR and change nothing."""
    env = Env(dut, "identification")
    regmap = env.regmap
    rng = random.Random(317)
    await env.apply_reset()
    names = ("ID", "VERSION")
    expected = {name: expected_reset(regmap[name]) for name in names}
    text = expected["ID"].to_bytes(4, "big").decode("ascii", errors="replace")
    version = regmap.unpack("VERSION", expected["VERSION"])
    env.log.info("expecting ID %#010x (%s) and version %d.%d", expected["ID"], text, version["MAJOR"],
                 version["MINOR"])

    # Check the values after reset
    await check_identification(env, expected, "after reset")

    # Write every strobe pattern while disabled, then while enabled
    for phase in ("disabled", "enabled"):
        if phase == "enabled":
            await env.bring_up(reset=False)
        env.log.info("writing ID and VERSION with all 16 strobe patterns while %s", phase)
        for name in names:
            offset = regmap.offset(name)
            for strobe in range(16):
                value = expected[name] ^ WORD if strobe % 2 else rng.getrandbits(32)
                _, error = await env.apb_access(offset, True, value, strobe)
                if error:
                    env.scoreboard.error(f"write of {name} = {value:#010x} with PSTRB {strobe:04b} "
                                         f"refused with PSLVERR while {phase}")
        await check_identification(env, expected, f"after writes while {phase}")
    env.finish()


async def check_identification(env, expected, label):
    """Read each identification register and compare it with the description."""
    for name, value in expected.items():
        data, error = await env.apb_access(env.regmap.offset(name), False)
        if error:
            env.scoreboard.error(f"{label}: read of {name} refused with PSLVERR")
        elif data != value:
            env.scoreboard.error(f"{label}: {name} reads {data:#010x}, expected {value:#010x}")
    env.log.info("%s: ID and VERSION checked", label)


@cocotb.test()
async def unmapped_and_unaligned_refused(dut):
    """Addresses outside the description and unaligned addresses are refused, read 0 and change nothing."""
    env = Env(dut, "unmapped")
    regmap = env.regmap
    rng = random.Random(311)
    await env.apply_reset()
    shadow = Shadow(regmap)
    mapped = set(regmap.by_offset)

    # Pick every word on either side of a mapped block, then random words and unaligned offsets
    candidates = set()
    for offset in mapped:
        for neighbour in (offset - 4, offset + 4):
            if 0 <= neighbour < 1 << 16 and neighbour not in mapped:
                candidates.add(neighbour)
    while len(candidates) < 400:
        offset = rng.randrange(0, 1 << 14) * 4
        if offset not in mapped:
            candidates.add(offset)
    for offset in rng.sample(sorted(mapped), 40):
        candidates.add(offset + rng.randrange(1, 4))
    env.log.info("accessing %d unmapped or unaligned addresses", len(candidates))
    for offset in sorted(candidates):
        data, error = await env.apb_access(offset, False)
        if not error or data != 0:
            env.scoreboard.error(f"read at unmapped {offset:#06x}: PSLVERR {error}, data {data:#x}")
        _, error = await env.apb_access(offset, True, WORD)
        if not error:
            env.scoreboard.error(f"write at unmapped {offset:#06x} was not refused")
    await check_all(env, shadow, list(regmap.registers), "after unmapped writes")

    # Refuse an enable while a region check runs
    env.log.info("checking an enable while a region check runs")
    await env.write_reg("REGION1_BASE_LO", 0)
    await env.write_reg("REGION1_SIZE", 64 * 16)
    await env.write_reg("REGION1_CFG", regmap.pack("REGION1_CFG", ENABLE=1, TILED=1, TILE_W_LOG2=3,
                                                   TILE_H_LOG2=4, PITCH=64))
    await env.write_reg("CTRL", regmap.pack("CTRL", ENABLE=1), expect_error=True)
    ctrl = await env.read_reg("CTRL")
    if regmap.get_field("CTRL", "ENABLE", ctrl):
        env.scoreboard.error("CTRL.ENABLE was set by a refused write while a region check ran")
    await env.poll_field("STATUS", "DIV_BUSY", 0)
    env.finish()


@cocotb.test()
async def replay_window_static_while_running(dut):
    """The register block refuses REPLAY_CFG and REPLAY_CLEAR while enabled, with any strobes, and takes them after."""
    env = Env(dut, "replay_static")
    regmap = env.regmap
    await env.bring_up()
    shadow = Shadow(regmap)
    for name in ("REPLAY_CFG", "REPLAY_CLEAR"):
        shadow.values[name] = await env.read_reg(name)

    # Every strobe pattern is refused and changes nothing while the controller runs
    for name in ("REPLAY_CFG", "REPLAY_CLEAR"):
        value = shadow.values[name] ^ regmap[name].writable_mask
        for strobe in range(16):
            _, error = await env.apb_access(regmap.offset(name), True, value, strobe)
            if not error:
                env.scoreboard.error(f"{name} = {value:#010x} with PSTRB {strobe:04b} accepted while enabled")
        await check_all(env, shadow, [name], f"after refused writes of {name}")
        env.log.info("%s refused with all 16 strobe patterns while enabled", name)

    # Stop the controller, then the same writes are taken
    await env.stop_scheduling()
    for name in ("REPLAY_CFG", "REPLAY_CLEAR"):
        value = shadow.values[name] ^ regmap[name].writable_mask
        _, error = await env.apb_access(regmap.offset(name), True, value)
        if error:
            env.scoreboard.error(f"{name} = {value:#010x} refused after the controller stopped")
        shadow.write(name, value)
    await check_all(env, shadow, ["REPLAY_CFG", "REPLAY_CLEAR"], "after the controller stopped")
    env.finish()

"""Firewall record under refusals of several ports at once."""

import random
from collections import Counter

import cocotb

from mdc_tb.env import PROT_NONSECURE, Env
from mdc_tb.firewall import NUM_PORTS, S_RD, S_WR, check_state, clear_record, commit, set_default

BEAT = 32
PAGE = 4096
FIRST_PAGE = 0x70000
TRIALS = 24


def refused(env, port, write, ident, rng):
    """Start one refused single-beat burst with an address of its own."""
    address = (FIRST_PAGE + 16 * port + 8 * int(write)) * PAGE + rng.randrange(0, PAGE, BEAT)
    master = env.masters[port]
    if write:
        return master.init_write(address, bytes(BEAT), awid=ident, prot=PROT_NONSECURE)
    return master.init_read(address, BEAT, arid=ident, prot=PROT_NONSECURE)


def recorded(values):
    """Port, direction, ID and address that the record words hold."""
    info = values["FW_RECORD"]
    address = values["FW_RECORD_ADDR_HI"] << 32 | values["FW_RECORD_ADDR_LO"]
    return (info >> 4) & 3, bool(info >> 2 & 1), (info >> 8) & 0xFF, address


async def refuse_together(env, kinds, rng):
    """Refuse one burst of each (port, write) kind in the same cycle and return their flights."""
    firewall = env.model.firewall
    before = len(firewall.refusals)
    events = [refused(env, port, write, 0x40 + 2 * port + int(write), rng) for port, write in kinds]
    for event in events:
        await event.wait()
    await env.drain()
    return firewall.refusals[before:]


@cocotb.test()
async def record_among_simultaneous_refusals(dut):
    """Refusals of several ports and of both directions of one port handshaken together."""
    env = Env(dut, "record_choice")
    await env.bring_up()
    rng = random.Random(4501)
    for port in range(NUM_PORTS):
        await set_default(env, port, S_RD | S_WR)
    await commit(env)

    # Refuse bursts of every port, or of a few ports in both directions, in one cycle
    env.log.info("%d trials of refusals handshaken together", TRIALS)
    chosen = Counter()
    together = 0
    for trial in range(TRIALS):
        await clear_record(env)
        ports = range(NUM_PORTS) if trial % 2 == 0 else sorted(rng.sample(range(NUM_PORTS), 2))
        kinds = [(port, write) for port in ports for write in ((False,) if trial % 4 == 0 else (False, True))]
        flights = await refuse_together(env, kinds, rng)
        together += len({f.accepted for f in flights}) == 1

        # Check that the record names exactly one of them and that the rest set OVERFLOW
        values = await check_state(env)
        env.expect(values["FW_RECORD"] & 3 == 3,
                   f"FW_RECORD {values['FW_RECORD']:#x} after {len(flights)} refusals, expected VALID and OVERFLOW")
        candidates = {(f.port, f.write, f.ident & 0xFF, f.address): f for f in flights}
        seen = recorded(values)
        env.expect(seen in candidates, f"record {seen} matches none of the refusals {sorted(candidates)}")
        if seen in candidates:
            chosen[(seen[0], "write" if seen[1] else "read")] += 1
    env.log.info("%d of %d trials handshaken in one cycle, record kept %s", together, TRIALS, dict(chosen))
    env.expect(together >= TRIALS // 2, f"only {together} of {TRIALS} trials handshaken in one cycle")

    # Answer a refusal of the highest port before a lower port's handshake, which must stay recorded
    env.log.info("a refusal answered before the next one is handshaken")
    await clear_record(env)
    first = (await refuse_together(env, [(3, True)], rng))[0]
    await refuse_together(env, [(0, False), (1, False)], rng)
    values = await check_state(env)
    env.expect(recorded(values) == (3, True, first.ident, first.address) and values["FW_RECORD"] & 3 == 3,
               f"record {recorded(values)} with FW_RECORD {values['FW_RECORD']:#x}, expected the write of port 3")
    env.finish()

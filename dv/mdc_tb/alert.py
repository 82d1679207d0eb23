"""Direct drive of dfi_alert_n, for tests that run without the RCD model."""

from cocotb.triggers import RisingEdge

from .ddr5 import PHASES

ALERT_HIGH = (1 << PHASES) - 1


def phase_mask(*phases):
    return sum(1 << phase for phase in phases)


async def hold_alert(env, low_phases, cycles=1):
    """Drive the phases in low_phases low from the next edge on for the given edges, then release.

    Returns cycle A of the specification when the phase before was high: the block registers
    dfi_alert_n, so A is the cycle after the first edge that samples the low phases.
    """
    dut = env.dut
    first = env.now() + 2
    dut.dfi_alert_n.value = ALERT_HIGH & ~low_phases
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.dfi_alert_n.value = ALERT_HIGH
    return first


class ClearWordLog:
    """Every MRW to an RCD control word, as (subch, cycle, phase, rank, address, data)."""

    def __init__(self, env):
        self.words = []
        env.phy.command_listeners.append(self.on_command)

    def on_command(self, subch, t, command):
        if command.kind.name == "MRW" and command.mr_rcd:
            self.words.append((subch, t // PHASES, t % PHASES, command.rank, command.mr_addr, command.mr_data))

    def since(self, cycle):
        return [word for word in self.words if word[1] >= cycle]

"""PHY model on the DFI ports."""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from .ddr5 import PHASE_BITS, PHASES, Cmd, Command, DimmModel

SUBCH = 2
LANES = SUBCH * PHASES


def resolve(handle):
    """Integer value of a signal, or None while any bit is X or Z."""
    value = handle.value
    if not value.is_resolvable:
        return None
    return int(value)


def lane_field(word, lane, width):
    return (word >> (lane * width)) & ((1 << width) - 1)


class PhyModel:
    """Samples the DFI once per cycle, feeds the device model and returns read data."""

    def __init__(self, dut, timing_tck, log, period_ps, ranks=2, read_delay_cycles=0, init_delay_cycles=20):
        self.dut = dut
        self.period_ps = period_ps
        self.log = log
        self.dimm = DimmModel(timing_tck, ranks, log)
        self.read_delay_cycles = read_delay_cycles
        self.init_delay_cycles = init_delay_cycles
        self.cycle = 0
        self.in_reset = True
        self.data_phase_count = 0
        self.measure_from = None
        self.window_phases = 0
        self.window_cycles = 0
        self.first_command_cycle = None
        self.command_listeners = []
        self.driven_valid = 0
        self.init_countdown = None
        self.rcd = None
        self.rcd_cycles = {}
        self.widths = {
            "rank": 1,
            "bg": 3,
            "bank": 2,
            "row": 18,
            "col": 11,
            "mr_addr": 8,
            "mr_data": 8,
        }

        # Answer no ALERT and no read data until asked
        dut.dfi_init_complete.value = 0
        dut.dfi_rddata_valid.value = 0
        dut.dfi_rddata.value = 0
        dut.dfi_alert_n.value = (1 << PHASES) - 1
        self._task = cocotb.start_soon(self.run())

    def start_measure(self):
        self.measure_from = self.cycle
        self.window_phases = 0
        self.window_cycles = 0

    def stop_measure(self):
        self.measure_from = None

    @property
    def utilization(self):
        if not self.window_cycles:
            return 0.0
        return self.window_phases / (LANES * self.window_cycles)

    def read_commands(self, kinds):
        dut = self.dut
        words = {name: resolve(getattr(dut, "dfi_cmd_" + name)) for name in self.widths}
        words["ap"] = resolve(dut.dfi_cmd_ap)
        words["mr_rcd"] = resolve(dut.dfi_cmd_mr_rcd)
        commands = []
        for lane in range(LANES):
            kind = (kinds >> (4 * lane)) & 0xF
            if not kind:
                continue
            fields = {}
            for name, width in self.widths.items():
                word = words[name]
                fields[name] = 0 if word is None else lane_field(word, lane, width)
            for name in ("ap", "mr_rcd"):
                word = words[name]
                fields[name] = bool(word is not None and (word >> lane) & 1)
            if any(words[name] is None for name in words):
                self.dimm.error(f"cycle {self.cycle}: DFI command fields hold X with {Cmd(kind).name}")
            commands.append((lane // PHASES, lane % PHASES, Command(Cmd(kind), **fields)))
        return commands

    async def run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            cycle = int(get_sim_time("ps")) // self.period_ps
            self.cycle = cycle
            if self.in_reset:
                continue

            reset_n = resolve(dut.dfi_reset_n)
            init_start = resolve(dut.dfi_init_start)
            self.step_init(init_start)

            kinds = resolve(dut.dfi_cmd_kind)
            if kinds is None:
                self.dimm.error(f"cycle {cycle}: dfi_cmd_kind holds X")
                kinds = 0
            if kinds:
                if reset_n != 1:
                    self.dimm.error(f"cycle {cycle}: DFI command while dfi_reset_n is low")
                if self.first_command_cycle is None:
                    self.first_command_cycle = cycle
                commands = self.read_commands(kinds)
                delivered = commands if self.rcd is None else self.rcd_delivered(cycle, kinds)
                for subch, phase, command in delivered:
                    self.dimm.command(subch, PHASES * cycle + phase, command)
                for subch, phase, command in commands:
                    for listener in self.command_listeners:
                        listener(subch, PHASES * cycle + phase, command)
            elif self.rcd is not None:
                self.rcd_delivered(cycle, kinds)
            if self.rcd is not None:
                self.rcd.end_cycle(cycle)

            self.step_write_data(cycle)
            self.step_read_data(cycle)
            self.dimm.check_refresh(cycle)
            if self.measure_from is not None:
                self.window_cycles += 1
            if cycle % 64 == 0:
                for sub in self.dimm.subch:
                    sub.retire_before(PHASES * (cycle - self.read_delay_cycles - 1))

    # RCD between the DFI and the device
    def fit_rcd(self, rcd):
        self.rcd = rcd
        cocotb.start_soon(self.run_rcd())

    async def run_rcd(self):
        """Show each cycle's commands to the RCD half a cycle early, so ALERT can come in the same cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.in_reset:
                continue
            cycle = int(get_sim_time("ps")) // self.period_ps + 1
            kinds = resolve(dut.dfi_cmd_kind) or 0
            commands = self.read_commands(kinds) if kinds else []
            self.rcd_cycles[cycle] = (kinds, self.rcd.filter(cycle, commands))
            self.rcd.drive_cycle(cycle)

    def rcd_delivered(self, cycle, kinds):
        """Commands of the cycle that the RCD passed, taken at the falling edge before."""
        early = self.rcd_cycles.pop(cycle, None)
        for stale in [key for key in self.rcd_cycles if key < cycle]:
            del self.rcd_cycles[stale]
        if early is None:
            commands = self.read_commands(kinds) if kinds else []
            return self.rcd.filter(cycle, commands)
        if early[0] != kinds:
            self.dimm.error(f"cycle {cycle}: dfi_cmd_kind changed from {early[0]:#x} to {kinds:#x} after the "
                            f"falling edge")
        return early[1]

    def step_init(self, init_start):
        if init_start == 1 and self.init_countdown is None:
            self.init_countdown = self.init_delay_cycles
        if self.init_countdown is not None and self.init_countdown > 0:
            self.init_countdown -= 1
            if self.init_countdown == 0:
                self.dut.dfi_init_complete.value = 1

    def step_write_data(self, cycle):
        enables = resolve(self.dut.dfi_wrdata_en)
        if enables is None:
            self.dimm.error(f"cycle {cycle}: dfi_wrdata_en holds X")
            enables = 0
        first = PHASES * cycle
        data = None
        busy = 0
        for subch, sub in enumerate(self.dimm.subch):
            seen = (enables >> (PHASES * subch)) & 0xF
            expected = sub.expected_write_phases(first, PHASES)
            if self.rcd is not None:
                expected |= self.rcd.discarded_phases(subch, first, "WR")
            if seen != expected:
                sub.error(first, f"dfi_wrdata_en phases {seen:04b} (phase 3..0), expected {expected:04b}")
            if not seen:
                continue
            if data is None:
                data = str(self.dut.dfi_wrdata.value)
            for phase in range(PHASES):
                if (seen >> phase) & 1:
                    busy += 1
                    lane = subch * PHASES + phase
                    bits = data[len(data) - (lane + 1) * PHASE_BITS:len(data) - lane * PHASE_BITS]
                    if set(bits) - {"0", "1"}:
                        sub.error(first + phase, f"dfi_wrdata phase {phase} holds X or Z while enabled: {bits}")
                        bits = bits.replace("X", "0").replace("x", "0").replace("Z", "0").replace("z", "0")
                    sub.write_phase(first + phase, int(bits, 2))
        self.count_data(busy)

    def step_read_data(self, cycle):
        dut = self.dut
        enables = resolve(dut.dfi_rddata_en)
        if enables is None:
            self.dimm.error(f"cycle {cycle}: dfi_rddata_en holds X")
            enables = 0
        first = PHASES * cycle
        busy = 0
        for subch, sub in enumerate(self.dimm.subch):
            seen = (enables >> (PHASES * subch)) & 0xF
            expected = sub.expected_read_phases(first, PHASES)
            if self.rcd is not None:
                self.rcd.check_data_bus(subch, first, sub.expected_write_phases(first, PHASES), expected)
                expected |= self.rcd.discarded_phases(subch, first, "RD")
            if seen != expected:
                sub.error(first, f"dfi_rddata_en phases {seen:04b} (phase 3..0), expected {expected:04b}")
            busy += bin(expected).count("1")
        self.count_data(busy)

        # Drive the read data that belongs to the next cycle
        next_first = PHASES * (cycle + 1) - PHASES * self.read_delay_cycles
        valid = 0
        data = 0
        for subch, sub in enumerate(self.dimm.subch):
            for phase in range(PHASES):
                value = sub.read_phase_data(next_first + phase)
                if value is not None:
                    lane = subch * PHASES + phase
                    valid |= 1 << lane
                    data |= value << (lane * PHASE_BITS)
        if valid or self.driven_valid:
            dut.dfi_rddata_valid.value = valid
            dut.dfi_rddata.value = data
            self.driven_valid = valid

    def count_data(self, busy):
        self.data_phase_count += busy
        if self.measure_from is not None:
            self.window_phases += busy

    def enter_reset(self):
        self.in_reset = True
        self.dut.dfi_init_complete.value = 0
        self.dut.dfi_rddata_valid.value = 0
        self.driven_valid = 0
        self.init_countdown = None
        self.dimm.reset()
        self.rcd_cycles.clear()
        if self.rcd is not None:
            self.rcd.reset()

    def leave_reset(self):
        self.in_reset = False

    @property
    def errors(self):
        return self.dimm.errors + ([] if self.rcd is None else self.rcd.errors)

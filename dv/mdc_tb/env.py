"""Top-level testbench environment."""

import logging
import os
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster, AxiProt
from cocotbext.axi.axi_channels import AxiARTransaction, AxiAWTransaction, AxiWTransaction

from . import ecc, mapping
from .phy import PhyModel, resolve
from .refmodel import RefModel
from .regs import RegisterMap
from .scoreboard import COMPLETION_LIMIT, Scoreboard

PERIOD_PS = 1666
NUM_PORTS = 4
FW_DEFAULT_ALL = 0xFFFF
PROT_SECURE = 0b000
PROT_NONSECURE = 0b010
RAW_ID_BASE = 0xF0

AXI_OUTPUTS = ("awready", "wready", "bvalid", "arready", "rvalid")
DFI_QUIET = (
    "dfi_cmd_kind",
    "dfi_cmd_rank",
    "dfi_cmd_bg",
    "dfi_cmd_bank",
    "dfi_cmd_row",
    "dfi_cmd_col",
    "dfi_cmd_ap",
    "dfi_cmd_mr_rcd",
    "dfi_cmd_mr_addr",
    "dfi_cmd_mr_data",
    "dfi_wrdata_en",
    "dfi_rddata_en",
    "dfi_reset_n",
    "dfi_init_start",
    "pready",
)


class TestbenchError(AssertionError):
    pass


class Env:
    def __init__(self, dut, name="top", read_delay_cycles=0):
        self.dut = dut
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.log.setLevel(logging.INFO)
        for noisy in ("cocotb.mdc_top", f"cocotb.{dut._name}"):
            logging.getLogger(noisy).setLevel(logging.WARNING)
        self.regmap = RegisterMap()
        self.reg_values = {}
        self.map_cfg = mapping.MapConfig()
        self.reset_errors = []
        self.epoch = 0
        self.enabled = False
        self.fw_default = FW_DEFAULT_ALL
        self.build = Path(os.environ.get("COCOTB_RESULTS_FILE", "build/results.xml")).resolve().parent

        # Start the clock and park the inputs
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        dut.urgent.value = 0
        # Grant every access at reset, so the firewalls serve everything until a test commits windows
        dut.fw_default.value = FW_DEFAULT_ALL
        for name, value in (("psel", 0), ("penable", 0), ("pwrite", 0), ("paddr", 0), ("pwdata", 0),
                            ("pstrb", 0), ("pprot", 0)):
            getattr(dut, name).value = value

        # Build the models, the scoreboard and the masters
        self.phy = PhyModel(
            dut, self.regmap.timing_tck(), self.log, PERIOD_PS, read_delay_cycles=read_delay_cycles
        )
        self.model = RefModel()
        self.model.firewall.regmap = self.regmap
        self.scoreboard = Scoreboard(dut, self.model, PERIOD_PS, self.log, reset=dut.rst_n)
        self.masters = [
            AxiMaster(AxiBus.from_prefix(dut, f"s{p}_axi"), dut.clk, dut.rst_n, reset_active_level=False)
            for p in range(NUM_PORTS)
        ]
        for master in self.masters:
            for channel in (master.write_if, master.read_if):
                channel.log.setLevel(logging.WARNING)
        # Give AxPROT the masters' own default before their first burst, because the firewalls read
        # it and some tests drive an AR by hand
        for p in range(NUM_PORTS):
            for name in ("awprot", "arprot"):
                getattr(dut, f"s{p}_axi_{name}").value = int(AxiProt.NONSECURE)
        self._watchdog = cocotb.start_soon(self.watchdog())

    # Time
    def now(self):
        return self.scoreboard.now()

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # Reset
    def check_quiet(self, edge_label):
        dut = self.dut
        loud = []
        for port in range(NUM_PORTS):
            for name in AXI_OUTPUTS:
                if resolve(getattr(dut, f"s{port}_axi_{name}")) != 0:
                    loud.append(f"s{port}_axi_{name}")
        for name in DFI_QUIET:
            if resolve(getattr(dut, name)) != 0:
                loud.append(name)
        if loud:
            text = f"{edge_label}: in reset but not low: {', '.join(loud[:8])}"
            self.reset_errors.append(text)
            if len(self.reset_errors) <= 10:
                self.log.error(text)

    async def apply_reset(self, hold_cycles=8):
        """Drive rst_n low for hold_cycles edges and check every output until reset ends.

        The block is in reset from the edge that samples rst_n low up to and including the
        edge after the one that samples it high, so outputs are checked up to that edge.
        """
        edge = RisingEdge(self.dut.clk)
        await edge
        self.epoch += 1
        self.enabled = False
        self.dut.rst_n.value = 0
        self.dut.fw_default.value = self.fw_default
        self.phy.enter_reset()
        await edge
        self.scoreboard.flush()
        self.model.clear()
        self.map_cfg = mapping.MapConfig()
        for index in range(hold_cycles):
            await edge
            self.check_quiet(f"edge {index + 1} after rst_n sampled low")
        self.dut.rst_n.value = 1
        await edge
        self.check_quiet("edge that samples rst_n high")
        await edge
        self.check_quiet("edge after the one that samples rst_n high")

        # Take the firewall defaults from the last edge in reset, as the block does
        self.model.firewall.reset(resolve(self.dut.fw_default))
        self.phy.leave_reset()
        self.log.info("reset released at cycle %d", self.now())

    # APB
    async def apb_access(self, address, write, value=0, strobe=0xF, secure=None):
        """One APB access; secure True or False drives PPROT for this access alone, None keeps the pin."""
        dut = self.dut
        edge = RisingEdge(dut.clk)
        explicit = secure is not None
        dut.paddr.value = address
        dut.pwrite.value = int(write)
        dut.pwdata.value = value if write else 0
        dut.pstrb.value = strobe if write else 0
        if explicit:
            dut.pprot.value = PROT_SECURE if secure else PROT_NONSECURE
        dut.psel.value = 1
        dut.penable.value = 0
        await edge
        setup_end = self.now()
        secure = not ((resolve(dut.pprot) or 0) & PROT_NONSECURE)
        dut.penable.value = 1
        for _ in range(16):
            await edge
            if resolve(dut.pready) == 1:
                break
        else:
            raise TestbenchError(f"APB access to {address:#06x} got no PREADY in 16 cycles")
        data = resolve(dut.prdata)
        if data is None:
            raw = str(dut.prdata.value)
            self.scoreboard.error(f"APB {'write' if write else 'read'} at {address:#06x}: PRDATA {raw} holds X")
            data = int(raw.replace("X", "0").replace("x", "0").replace("Z", "0").replace("z", "0"), 2)
        error = resolve(dut.pslverr)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        # Return PPROT to secure rather than to the pin's value, which can still show a write not yet applied
        if explicit:
            dut.pprot.value = PROT_SECURE
        self.check_firewall_access(address, write, value, strobe, secure, setup_end, data, error)
        return data, error

    def check_firewall_access(self, address, write, value, strobe, secure, setup_end, data, error):
        """Compare an APB access with the firewall model and apply it there."""
        firewall = self.model.firewall
        kind = "secure" if secure else "non-secure"
        if write:
            refused = firewall.apb_write(address, value, strobe, secure, self.now())
            if refused is not None and refused != bool(error):
                self.scoreboard.error(
                    f"{kind} APB write {value:#x} at {address:#06x}: PSLVERR {error}, expected {int(refused)}"
                )
            return
        allowed = firewall.read_check(address, setup_end)
        if allowed is not None and data not in allowed:
            shown = ", ".join(f"{v:#x}" for v in sorted(allowed)[:6])
            self.scoreboard.error(f"{kind} APB read at {address:#06x} returns {data:#x}, expected one of {shown}")

    async def write_reg(self, name, value, expect_error=False, strobe=0xF, secure=None):
        address = self.regmap.offset(name) if isinstance(name, str) else name
        _, error = await self.apb_access(address, True, value, strobe, secure)
        if bool(error) != expect_error:
            raise TestbenchError(f"APB write {name} = {value:#x}: PSLVERR {error}, expected {int(expect_error)}")
        if isinstance(name, str) and not error:
            self.reg_values[name] = value
        return error

    async def read_reg(self, name, expect_error=False, secure=None):
        address = self.regmap.offset(name) if isinstance(name, str) else name
        data, error = await self.apb_access(address, False, secure=secure)
        if bool(error) != expect_error:
            raise TestbenchError(f"APB read {name}: PSLVERR {error}, expected {int(expect_error)}")
        return data

    async def poll_field(self, name, field, value, limit=2000):
        for _ in range(limit):
            data = await self.read_reg(name)
            if self.regmap.get_field(name, field, data) == value:
                return
        raise TestbenchError(f"{name}.{field} did not become {value} within {limit} reads")

    # Bring-up
    async def bring_up(self, registers=None, map_cfg=None, reset=True, skip_init=True):
        """Reset, program the registers, start DFI init and enable the controller."""
        if reset:
            await self.apply_reset()
        self.reg_values = {}
        if map_cfg is not None:
            self.map_cfg = map_cfg
        programmed = dict(mapping.to_registers(self.map_cfg)) if map_cfg is not None else {}
        programmed.update(registers or {})
        self.map_cfg = mapping.from_registers({**mapping.to_registers(self.map_cfg), **programmed})

        # Program static and policy registers
        ordered = sorted(programmed.items(), key=lambda item: (item[0].endswith("_CFG"), item[0]))
        for name, value in ordered:
            await self.write_reg(name, value)
            if name.endswith("_CFG") and name.startswith("REGION") and value & 1:
                status_name = name.replace("_CFG", "_STATUS")
                await self.poll_field(status_name, "READY", 1)
                status = await self.read_reg(status_name)
                if self.regmap.get_field(status_name, "CFG_ERR", status):
                    raise TestbenchError(f"{name} = {value:#x} was refused ({status_name} {status:#x})")
        await self.poll_field("STATUS", "DIV_BUSY", 0)

        # Configure the models from what was programmed
        timing = self.regmap.timing_tck()
        for name, value in self.reg_values.items():
            if name.startswith("T_"):
                timing[name[2:]] = value
        self.phy.dimm.timing.__init__(timing)
        geometry = self.reg_values.get("GEOMETRY", self.regmap["GEOMETRY"].reset)
        refresh = self.reg_values.get("REFRESH", self.regmap["REFRESH"].reset)
        self.phy.dimm.refresh_enable = bool(self.regmap.get_field("REFRESH", "ENABLE", refresh))
        self.phy.dimm.postpone_max = self.regmap.get_field("REFRESH", "POSTPONE_MAX", refresh)
        self.phy.dimm.pullin_max = self.regmap.get_field("REFRESH", "PULLIN_MAX", refresh)
        self.configure_hammer_checks()
        two_ranks = self.regmap.get_field("GEOMETRY", "TWO_RANKS", geometry)
        row_bits = self.regmap.get_field("GEOMETRY", "ROW_BITS", geometry)
        self.phy.dimm.set_ranks(2 if two_ranks else 1)
        self.model.capacity = mapping.capacity_bytes(self.map_cfg)
        assert self.model.capacity == 1 << (6 + 1 + 3 + 7 + 2 + two_ranks + row_bits)

        # Start DFI init and enable
        ctrl = self.regmap.pack("CTRL", DRAM_RESET_N=1)
        await self.write_reg("CTRL", ctrl)
        ctrl = self.regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1)
        await self.write_reg("CTRL", ctrl)
        await self.poll_field("STATUS", "INIT_COMPLETE", 1)
        if os.environ.get("MDC_FIREWALL_WINDOW") == "1":
            await self.open_firewall_window()
        await self.enable(skip_init=skip_init)

    async def open_firewall_window(self):
        """Serve every page through the last window of each port, with nothing granted by default."""
        self.log.info("firewall: window 7 of every port covers every page, default access none")
        for port in range(NUM_PORTS):
            window = 8 * port + 7
            await self.write_reg(f"FWPORT{port}_DEFAULT", 0)
            await self.write_reg(f"WINDOW{window}_BASE", 0)
            await self.write_reg(f"WINDOW{window}_LIMIT", self.regmap.pack(f"WINDOW{window}_LIMIT", PAGE=0xFFFFFFF))
            await self.write_reg(f"WINDOW{window}_CFG",
                                 self.regmap.pack(f"WINDOW{window}_CFG", ENABLE=1, S_RD=1, S_WR=1, NS_RD=1, NS_WR=1))
        await self.write_reg("FW_CTRL", self.regmap.pack("FW_CTRL", COMMIT=1))

    def configure_hammer_checks(self):
        """Check the activate limits that the row-hammer registers program, when they are set."""
        if "RAA" not in self.regmap or "HAMMER_LIMIT" not in self.regmap:
            return
        raa = self.reg_values.get("RAA", self.regmap["RAA"].reset)
        window = self.reg_values.get("HAMMER_WINDOW", self.regmap["HAMMER_WINDOW"].reset)
        limit = self.reg_values.get("HAMMER_LIMIT", self.regmap["HAMMER_LIMIT"].reset)
        sub_cycles = self.regmap.get_field("HAMMER_WINDOW", "SUB_CYCLES", window)
        acts = self.regmap.get_field("HAMMER_LIMIT", "ACTS", limit)
        for sub in self.phy.dimm.subch:
            sub.row_activate_limit = self.regmap.get_field("RAA", "BLOCK", raa)
            sub.bg_window_tck = 8 * sub_cycles * 4 if sub_cycles and acts else 0
            sub.bg_window_limit = acts if sub_cycles else 0

    async def enable(self, skip_init=True):
        """Enable the controller, by default scheduling without the initialization command list."""
        if skip_init and "INIT_CTRL" in self.regmap:
            await self.write_reg("INIT_CTRL", self.regmap.pack("INIT_CTRL", SKIP=1))
        ctrl = self.regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1, ENABLE=1)
        await self.write_reg("CTRL", ctrl)
        self.phy.dimm.set_enabled(self.now())
        self.enabled = True
        status = await self.read_reg("STATUS")
        if not self.regmap.get_field("STATUS", "RUNNING", status):
            raise TestbenchError(f"STATUS {status:#x} does not show RUNNING after enable")
        self.log.info("controller enabled at cycle %d", self.now())

    # Stop and resume scheduling, for changes of static registers
    async def stop_scheduling(self):
        """Clear CTRL.ENABLE and wait for STATUS.STOPPING to clear, when the register has it."""
        await self.write_reg("CTRL", self.regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1))
        self.phy.dimm.stop_scheduling(self.now())
        self.enabled = False
        if any(field.name == "STOPPING" for field in self.regmap["STATUS"].fields):
            await self.poll_field("STATUS", "STOPPING", 0)

    async def resume_scheduling(self):
        await self.write_reg("CTRL", self.regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1, ENABLE=1))
        self.phy.dimm.resume_scheduling(self.now())
        self.enabled = True

    # AXI helpers
    # The masters' own default AxPROT is non-secure
    async def write(self, port, address, data, awid=0, size=None, lock=0, prot=PROT_NONSECURE):
        return await self.masters[port].write(address, data, awid=awid, size=size, lock=lock, prot=prot)

    async def read(self, port, address, length, arid=0, size=None, lock=0, prot=PROT_NONSECURE):
        return await self.masters[port].read(address, length, arid=arid, size=size, lock=lock, prot=prot)

    async def raw_read(self, port, address, length, size, burst, arid=RAW_ID_BASE, prot=PROT_NONSECURE):
        """Send one AR with any field values; the scoreboard checks the answer."""
        channel = self.masters[port].read_if
        transfer = AxiARTransaction()
        transfer.arid = arid
        transfer.araddr = address
        transfer.arlen = length
        transfer.arsize = size
        transfer.arburst = burst
        transfer.arprot = prot
        channel.active_id[arid] += 1
        await channel.ar_channel.send(transfer)

    async def raw_write(self, port, address, length, size, burst, beats, awid=RAW_ID_BASE, prot=PROT_NONSECURE):
        """Send one AW and its W beats with any field values; beats is [(data, strobe)]."""
        await self.send_aw(port, address, length, size, burst, awid, prot)
        await self.send_w(port, beats)

    async def send_aw(self, port, address, length, size=5, burst=1, awid=RAW_ID_BASE, prot=PROT_NONSECURE):
        """Queue one AW alone, so that a test can hold or lead with its W beats."""
        channel = self.masters[port].write_if
        transfer = AxiAWTransaction()
        transfer.awid = awid
        transfer.awaddr = address
        transfer.awlen = length
        transfer.awsize = size
        transfer.awburst = burst
        transfer.awprot = prot
        channel.active_id[awid] += 1
        await channel.aw_channel.send(transfer)

    async def send_w(self, port, beats):
        channel = self.masters[port].write_if
        for index, (data, strobe) in enumerate(beats):
            beat = AxiWTransaction()
            beat.wdata = data
            beat.wstrb = strobe
            beat.wlast = int(index == len(beats) - 1)
            await channel.w_channel.send(beat)

    # Completion
    async def watchdog(self):
        while True:
            await self.cycles(256)
            if self.enabled and not self.scoreboard.check_completion(COMPLETION_LIMIT):
                self.report()
                raise TestbenchError(f"completion watchdog: {self.scoreboard.errors[-1]}")

    async def drain(self, limit=COMPLETION_LIMIT):
        """Wait until every master is idle and every accepted request has its response."""
        waited = 0
        while waited < limit:
            busy = self.scoreboard.outstanding() or any(
                not (m.write_if.idle() and m.read_if.idle()) for m in self.masters
            )
            if not busy:
                await self.cycles(4)
                return True
            await self.cycles(16)
            waited += 16
        outstanding = self.scoreboard.outstanding()
        self.scoreboard.error(f"traffic did not drain within {limit} cycles, {outstanding} bursts outstanding")
        return False

    async def wait_idle(self, limit=COMPLETION_LIMIT):
        """Wait for STATUS.IDLE and for the last write burst to reach the device model."""
        start = self.now()
        while self.now() - start < limit:
            status = await self.read_reg("STATUS")
            pending = any(sub.write_bursts for sub in self.phy.dimm.subch)
            if self.regmap.get_field("STATUS", "IDLE", status) and not pending:
                return True
            await self.cycles(32)
        self.scoreboard.error(f"STATUS.IDLE not reached within {limit} cycles")
        return False

    def device_key(self, line):
        location = mapping.map_line(self.map_cfg, line)
        return location.subch, (location.rank, location.bg, location.bank, location.row, location.col)

    def device_burst(self, line):
        subch, key = self.device_key(line)
        return self.phy.dimm.subch[subch].memory.get(key)

    def check_device_contents(self, lines=None):
        """Decode what the device model holds for each written line and compare with the model."""
        checked = 0
        for line in sorted(self.model.lines if lines is None else lines):
            expected = self.model.final_line(line)
            if expected is None or self.model.is_uncorrectable(line):
                continue
            burst = self.device_burst(line)
            if burst is None:
                if expected:
                    where = self.device_key(line)
                    self.scoreboard.error(f"line {line * 64:#x} was written but the device holds nothing at {where}")
                continue
            data, status, _, _ = ecc.decode_burst(burst)
            value = ecc.line_to_int(data)
            if status != ecc.CLEAN or value != expected:
                self.scoreboard.error(
                    f"device content of line {line * 64:#x} at {self.device_key(line)} decodes {status}, "
                    f"data {'matches' if value == expected else 'differs'}"
                )
            checked += 1
        self.log.info("device contents: %d lines decoded and compared", checked)
        return checked

    def expect(self, condition, text):
        """Report text as a scoreboard error unless condition holds."""
        if not condition:
            self.scoreboard.error(text)

    def errors(self):
        return self.reset_errors + self.phy.errors + self.scoreboard.errors

    def report(self):
        for subch in self.phy.dimm.subch:
            stats = dict(subch.stats)
            shown = {k: stats[k] for k in ("ACT", "RD", "WR", "PRE", "PREAB", "REFAB", "turnarounds") if k in stats}
            self.log.info("sub-channel %s: %s", subch.name, shown)
            if subch.max_row_activates:
                self.log.info(
                    "sub-channel %s: at most %d activates to one row between management events, at %s",
                    subch.name, subch.max_row_activates, subch.max_row_where,
                )
        self.log.info("scoreboard: %s", self.scoreboard.summary())

    def finish(self):
        """Fail the test on any scoreboard, protocol or reset error."""
        self.report()
        found = self.errors()
        if found:
            kinds = {}
            for text in found:
                key = re.sub(r"0x[0-9a-f]+|\d+", "#", text)
                kinds.setdefault(key, [0, text])[0] += 1
            for count, example in kinds.values():
                self.log.error("%5d x %s", count, example)
            shown = "\n  ".join(f"{count} x {example}" for count, example in list(kinds.values())[:12])
            raise TestbenchError(f"{len(found)} errors of {len(kinds)} kinds:\n  {shown}")
        self.log.info("no errors")

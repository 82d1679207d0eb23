"""Firewall smoke test: one refused page, a commit over held reads, the record and the secure registers."""

import cocotb
from cocotbext.axi import AxiProt
from cocotbext.axi.axi_channels import AxiARTransaction

from mdc_tb.env import RAW_ID_BASE, Env
from mdc_tb.refmodel import BURST_FIXED, RESP_DECERR, RESP_OKAY, RESP_SLVERR

LINE = 64
PAGE = 4096
PORT = 1
SECURE_ONLY = 0b0011
REFUSED_PAGE = 0x00456
HELD_PAGE = 0x00789
NONSECURE_PPROT = 0b010


def window_registers(env, window, first, last, access, enable=1):
    cfg = env.regmap.pack(f"WINDOW{window}_CFG", ENABLE=enable, S_RD=access & 1, S_WR=(access >> 1) & 1,
                          NS_RD=(access >> 2) & 1, NS_WR=(access >> 3) & 1)
    return {f"WINDOW{window}_BASE": first, f"WINDOW{window}_LIMIT": last, f"WINDOW{window}_CFG": cfg}


async def commit(env):
    await env.write_reg("FW_CTRL", env.regmap.pack("FW_CTRL", COMMIT=1))


async def nonsecure_raw_read(env, port, address, length, size, burst):
    """Send one non-secure AR with any field values; the scoreboard checks the answer."""
    channel = env.masters[port].read_if
    transfer = AxiARTransaction()
    transfer.arid = RAW_ID_BASE
    transfer.araddr = address
    transfer.arlen = length
    transfer.arsize = size
    transfer.arburst = burst
    transfer.arprot = int(AxiProt.NONSECURE)
    channel.active_id[RAW_ID_BASE] += 1
    await channel.ar_channel.send(transfer)


async def settled_bit(env, port):
    return (env.regmap.get_field("FW_STATUS", "SETTLED", await env.read_reg("FW_STATUS")) >> port) & 1


@cocotb.test()
async def firewall_smoke(dut):
    """Refuse a page to non-secure masters, hold reads across a commit, and read the record."""
    env = Env(dut, "fw_smoke")
    await env.bring_up()
    refused_pages = set()

    # Expect DECERR for legal bursts to a refused page, as the firewall section gives
    model_response = env.model.burst_response

    def burst_response(address, length, size, burst):
        expected = model_response(address, length, size, burst)
        if expected != RESP_SLVERR and address // PAGE in refused_pages:
            return RESP_DECERR
        return expected

    env.model.burst_response = burst_response

    # Refuse one page to the port's non-secure masters
    env.log.info("window 0 of port %d: page %#x secure only", PORT, REFUSED_PAGE)
    for name, value in window_registers(env, 8 * PORT, REFUSED_PAGE, REFUSED_PAGE, SECURE_ONLY).items():
        await env.write_reg(name, value)
    await env.write_reg("FW_INT_ENABLE", env.regmap.pack("FW_INT_ENABLE", REFUSED=1))
    await commit(env)
    refused_pages.add(REFUSED_PAGE)

    # Send refused reads back to back, so that some wait in the AR queue, and one refused write
    address = REFUSED_PAGE * PAGE + 0x40
    env.log.info("refused reads and a write at %#x", address)
    reads = [env.masters[PORT].init_read(address + index * 4 * LINE, 4 * LINE, arid=index) for index in range(6)]
    for event in reads:
        await event.wait()
        if event.data.resp != RESP_DECERR or event.data.data != bytes(4 * LINE):
            env.scoreboard.error(f"refused read answered {event.data.resp} with data")
    result = await env.write(PORT, address, bytes(range(64)), awid=7)
    if result.resp != RESP_DECERR:
        env.scoreboard.error(f"refused write answered {result.resp}, expected DECERR")

    # An illegal burst to the refused page keeps SLVERR and is not counted
    env.log.info("FIXED burst to the refused page")
    await nonsecure_raw_read(env, PORT, address, 1, 5, BURST_FIXED)
    await env.drain()

    # Check the record, the count and the secure interrupt
    record = env.regmap.unpack("FW_RECORD", await env.read_reg("FW_RECORD"))
    record_address = await env.read_reg("FW_RECORD_ADDR_LO") | await env.read_reg("FW_RECORD_ADDR_HI") << 32
    count = env.regmap.get_field(f"FWPORT{PORT}_REFUSED", "COUNT", await env.read_reg(f"FWPORT{PORT}_REFUSED"))
    env.log.info("record %s at %#x, count %d, fw_irq %d", record, record_address, count, int(dut.fw_irq.value))
    expected = {"VALID": 1, "OVERFLOW": 1, "WRITE": 0, "NONSECURE": 1, "PORT": PORT, "ID": 0}
    if any(record[name] != value for name, value in expected.items()) or record_address != address:
        env.scoreboard.error(f"record {record} at {record_address:#x}, expected {expected} at {address:#x}")
    if count != 7:
        env.scoreboard.error(f"port {PORT} counted {count} refusals, expected 7")
    if int(dut.fw_irq.value) != 1:
        env.scoreboard.error("fw_irq is low after a refusal with its enable set")

    # Refuse non-secure writes to secure registers, and clear the record securely
    env.log.info("non-secure writes to FW_CLEAR and CTRL")
    dut.pprot.value = NONSECURE_PPROT
    await env.write_reg("FW_CLEAR", env.regmap.pack("FW_CLEAR", RECORD=1, COUNTS=1), expect_error=True)
    await env.write_reg("CTRL", env.regmap.pack("CTRL", DRAM_RESET_N=1, INIT_START=1, ENABLE=0),
                        expect_error=True)
    dut.pprot.value = 0
    await env.write_reg("FW_CLEAR", env.regmap.pack("FW_CLEAR", RECORD=1, COUNTS=1))
    await env.write_reg("FW_INT_STATUS", env.regmap.pack("FW_INT_STATUS", REFUSED=1))
    record = env.regmap.unpack("FW_RECORD", await env.read_reg("FW_RECORD"))
    if record["VALID"] or record["OVERFLOW"] or int(dut.fw_irq.value) != 0:
        env.scoreboard.error(f"record {record} or fw_irq {int(dut.fw_irq.value)} not cleared")

    # Hold allowed reads in staging across a commit that refuses their page
    held = HELD_PAGE * PAGE
    env.log.info("reads of %#x held by an occupancy cap of 0 across a commit", held)
    await env.write_reg("ADMIT", env.regmap.pack("ADMIT", OCC_CAP=0))
    waiting = [env.masters[PORT].init_read(held + index * LINE, LINE, arid=index) for index in range(2)]
    await env.cycles(50)
    for name, value in window_registers(env, 8 * PORT + 1, HELD_PAGE, HELD_PAGE, SECURE_ONLY).items():
        await env.write_reg(name, value)
    await commit(env)
    if await settled_bit(env, PORT) != 0 or await settled_bit(env, 0) != 1:
        env.scoreboard.error("SETTLED does not show the held reads of the port alone")
    await env.write_reg("ADMIT", env.regmap["ADMIT"].reset)
    for event in waiting:
        await event.wait()
        if event.data.resp != RESP_OKAY:
            env.scoreboard.error(f"read checked before the commit answered {event.data.resp}")
    await env.cycles(4)
    if await settled_bit(env, PORT) != 1:
        env.scoreboard.error("SETTLED stays 0 after the held reads answered")
    refused_pages.add(HELD_PAGE)
    result = await env.read(PORT, held, LINE, arid=3)
    if result.resp != RESP_DECERR:
        env.scoreboard.error(f"read after the commit answered {result.resp}, expected DECERR")
    await env.drain()

    # Lock one window, then everything, and check that the record can still be cleared
    env.log.info("lock window %d, then the global lock", 8 * PORT)
    await env.write_reg("FW_LOCK", 1 << (8 * PORT))
    await env.write_reg(f"WINDOW{8 * PORT}_BASE", 0, expect_error=True)
    await env.write_reg(f"WINDOW{8 * PORT + 2}_BASE", 0)
    await env.write_reg("FW_CTRL", env.regmap.pack("FW_CTRL", LOCK=1))
    await env.write_reg(f"WINDOW{8 * PORT + 2}_BASE", 0, expect_error=True)
    await env.write_reg("FWPORT0_DEFAULT", 0, expect_error=True)
    await env.write_reg("FW_CLEAR", env.regmap.pack("FW_CLEAR", RECORD=1, COUNTS=1))
    await commit(env)
    env.finish()

"""Self-test of the firewall reference model."""

import pytest

from mdc_tb.firewall import NS_RD, NS_WR, S_RD, S_WR, WINDOW_ENABLE, FirewallModel
from mdc_tb.refmodel import RESP_DECERR, RESP_SLVERR
from mdc_tb.regs import RegisterMap

SECURE = 0b000
NONSECURE = 0b010
LAST_PAGE = (1 << 28) - 1


@pytest.fixture(scope="module")
def regmap():
    return RegisterMap()


def offset(regmap, name):
    return regmap.offset(name)


def program(model, regmap, edge, port, window, base, limit, access, enable=True):
    """Write one shadow window with secure APB writes at edges edge to edge + 2."""
    number = 8 * port + window
    cfg = access | (WINDOW_ENABLE if enable else 0)
    for step, (part, value) in enumerate((("BASE", base), ("LIMIT", limit), ("CFG", cfg))):
        assert model.apb_write(offset(regmap, f"WINDOW{number}_{part}"), value, 0xF, True, edge + step) is False
    return edge + 3


def commit(model, regmap, edge):
    assert model.apb_write(offset(regmap, "FW_CTRL"), 1, 0xF, True, edge) is False


def verdict(model, port, write, address, prot, edge, expected=None):
    flight, response = model.accept(port, write, 0, address, prot, edge, expected)
    return flight, response


def test_window_priority_and_default(regmap):
    model = FirewallModel(regmap)
    edge = program(model, regmap, 10, 1, 2, 0x100, 0x1FF, S_RD | S_WR)
    edge = program(model, regmap, edge, 1, 5, 0x180, 0x180, S_RD | S_WR | NS_RD | NS_WR)
    commit(model, regmap, edge)
    after = edge + 1
    assert verdict(model, 1, False, 0x0018_0040, NONSECURE, after)[1] is None
    assert verdict(model, 1, False, 0x0010_0000, NONSECURE, after)[1] == RESP_DECERR
    assert verdict(model, 1, False, 0x0010_0000, SECURE, after)[1] is None
    assert verdict(model, 1, True, 0x0020_0000, NONSECURE, after)[1] is None
    assert verdict(model, 0, False, 0x0010_0000, NONSECURE, after)[1] is None


def test_lower_window_loses_to_higher(regmap):
    model = FirewallModel(regmap)
    edge = program(model, regmap, 10, 0, 6, 0x100, 0x1FF, NS_RD)
    edge = program(model, regmap, edge, 0, 1, 0x100, 0x1FF, S_RD | S_WR | NS_RD | NS_WR)
    commit(model, regmap, edge)
    assert verdict(model, 0, True, 0x0010_0000, NONSECURE, edge + 1)[1] == RESP_DECERR
    assert verdict(model, 0, False, 0x0010_0000, NONSECURE, edge + 1)[1] is None


def test_empty_window_and_edge_pages(regmap):
    model = FirewallModel(regmap)
    model.apb_write(offset(regmap, "FWPORT2_DEFAULT"), 0, 0xF, True, 5)
    edge = program(model, regmap, 10, 2, 7, 0x200, 0x1FF, S_RD | S_WR | NS_RD | NS_WR)
    edge = program(model, regmap, edge, 2, 0, 0, 0, NS_RD)
    edge = program(model, regmap, edge, 2, 1, LAST_PAGE, LAST_PAGE, S_WR)
    commit(model, regmap, edge)
    after = edge + 1
    assert verdict(model, 2, False, 0x1FF_FFC0, NONSECURE, after)[1] == RESP_DECERR
    assert verdict(model, 2, False, 0x200_0000, NONSECURE, after)[1] == RESP_DECERR
    assert verdict(model, 2, False, 0xFC0, NONSECURE, after)[1] is None
    assert verdict(model, 2, False, 0x1000, NONSECURE, after)[1] == RESP_DECERR
    assert verdict(model, 2, True, 0xFF_FFFF_F000, SECURE, after)[1] is None
    assert verdict(model, 2, False, 0xFF_FFFF_F000, SECURE, after)[1] == RESP_DECERR


def test_commit_edge_and_precedence(regmap):
    model = FirewallModel(regmap)
    model.apb_write(offset(regmap, "FWPORT3_DEFAULT"), S_RD | S_WR, 0xF, True, 5)
    assert verdict(model, 3, False, 0x1000, NONSECURE, 20)[1] is None
    commit(model, regmap, 20)
    assert verdict(model, 3, False, 0x1000, NONSECURE, 20)[1] is None
    assert verdict(model, 3, False, 0x1000, NONSECURE, 21)[1] == RESP_DECERR
    assert verdict(model, 3, False, 0x1000, NONSECURE, 22, RESP_SLVERR)[1] == RESP_SLVERR
    assert verdict(model, 3, False, 0x1000, NONSECURE, 22, RESP_DECERR)[1] == RESP_DECERR
    assert verdict(model, 3, False, 0x1000, SECURE, 22, RESP_DECERR)[1] == RESP_DECERR
    refused = [f for f in model.refusals]
    assert len(refused) == 2


def test_settled(regmap):
    model = FirewallModel(regmap)
    assert model.settled(5) == 0xF
    old, _ = verdict(model, 1, False, 0x1000, NONSECURE, 10)
    commit(model, regmap, 12)
    new, _ = verdict(model, 2, False, 0x1000, NONSECURE, 13)
    assert model.settled(12) == 0xF
    assert model.settled(13) == 0xD
    model.respond(old, 30)
    assert model.settled(30) == 0xD
    assert model.settled(31) == 0xF
    assert new.response is None


def test_record_and_counts(regmap):
    model = FirewallModel(regmap)
    model.apb_write(offset(regmap, "FWPORT0_DEFAULT"), 0, 0xF, True, 5)
    commit(model, regmap, 6)
    first, _ = model.accept(0, True, 0x1A5, 0x12_3456_7000, NONSECURE, 10, None)
    assert model.read_check(offset(regmap, "FW_RECORD"), 11) == {0, 0x1A5 << 8 & 0xFF00 | 0b1101}
    model.respond(first, 20)
    assert model.read_check(offset(regmap, "FW_RECORD"), 21) == {0xA5 << 8 | 0b1101}
    assert model.read_check(offset(regmap, "FW_RECORD_ADDR_LO"), 21) == {0x3456_7000}
    assert model.read_check(offset(regmap, "FW_RECORD_ADDR_HI"), 21) == {0x12}
    second, _ = model.accept(0, False, 3, 0x2000, SECURE, 22, None)
    model.respond(second, 30)
    assert model.read_check(offset(regmap, "FW_RECORD"), 31) == {0xA5 << 8 | 0b1111}
    assert model.read_check(offset(regmap, "FWPORT0_REFUSED"), 31) == {2}
    assert model.read_check(offset(regmap, "FW_INT_STATUS"), 31) == {1}
    model.apb_write(offset(regmap, "FW_CLEAR"), 1, 0xF, True, 32)
    assert model.read_check(offset(regmap, "FW_RECORD"), 33) == {0xA5 << 8 | 0b1100}
    assert model.read_check(offset(regmap, "FWPORT0_REFUSED"), 33) == {2}
    model.apb_write(offset(regmap, "FW_CLEAR"), 2, 0xF, True, 34)
    assert model.read_check(offset(regmap, "FWPORT0_REFUSED"), 35) == {0}
    model.apb_write(offset(regmap, "FW_INT_STATUS"), 1, 0xF, True, 36)
    assert model.read_check(offset(regmap, "FW_INT_STATUS"), 37) == {0}


def test_same_port_order_picks_first(regmap):
    model = FirewallModel(regmap)
    model.apb_write(offset(regmap, "FWPORT1_DEFAULT"), 0, 0xF, True, 5)
    commit(model, regmap, 6)
    first, _ = model.accept(1, False, 1, 0x1000, NONSECURE, 10, None)
    second, _ = model.accept(1, False, 2, 0x2000, NONSECURE, 11, None)
    other, _ = model.accept(1, True, 3, 0x3000, NONSECURE, 11, None)
    for flight in (second, first, other):
        model.respond(flight, 40)
    words = model.read_check(offset(regmap, "FW_RECORD"), 41)
    assert words == {0x0100 | 0b011011, 0x0300 | 0b011111}


def test_secure_and_lock_refusals(regmap):
    model = FirewallModel(regmap)
    assert model.apb_write(offset(regmap, "CTRL"), 0, 0xF, False, 5) is True
    assert model.apb_write(offset(regmap, "CTRL"), 0, 0xF, True, 5) is None
    assert model.apb_write(offset(regmap, "SCHED"), 0, 0xF, False, 5) is None
    assert model.apb_write(offset(regmap, "FW_INT_STATUS"), 1, 0xF, False, 5) is True
    assert model.apb_write(offset(regmap, "FW_LOCK"), 1 << 9, 0xF, True, 6) is False
    assert model.apb_write(offset(regmap, "WINDOW9_CFG"), 0, 0xF, True, 7) is True
    assert model.apb_write(offset(regmap, "WINDOW8_CFG"), 0, 0xF, True, 7) is False
    assert model.apb_write(offset(regmap, "FW_CTRL"), 2, 0xF, True, 8) is False
    for name in ("WINDOW8_BASE", "FWPORT0_DEFAULT", "GEOMETRY", "REGION3_CFG", "FOLD_BG1"):
        assert model.apb_write(offset(regmap, name), 0, 0xF, True, 9) is True
    for name in ("FW_CTRL", "FW_LOCK", "FW_INT_STATUS", "FW_INT_ENABLE", "FW_CLEAR"):
        assert model.apb_write(offset(regmap, name), 0, 0xF, True, 9) is False
    assert model.apb_write(0x1130, 0, 0xF, True, 9) is True
    assert model.read_check(offset(regmap, "FW_CTRL"), 10) == {2}
    assert model.read_check(offset(regmap, "FW_LOCK"), 10) == {1 << 9}


def test_strobes_and_reset(regmap):
    model = FirewallModel(regmap, default_input=0x1234)
    assert model.read_check(offset(regmap, "FWPORT2_DEFAULT"), 1) == {2}
    assert verdict(model, 1, False, 0x1000, NONSECURE, 1)[1] == RESP_DECERR
    model.apb_write(offset(regmap, "WINDOW0_BASE"), 0x0ABCDEF1, 0b0101, True, 5)
    assert model.read_check(offset(regmap, "WINDOW0_BASE"), 6) == {0x00BC00F1}
    model.apb_write(offset(regmap, "FW_LOCK"), 0xFFFF_FFFF, 0b0010, True, 7)
    assert model.read_check(offset(regmap, "FW_LOCK"), 8) == {0xFF00}
    model.reset(0xFFFF)
    assert model.read_check(offset(regmap, "FW_LOCK"), 1) == {0}
    assert model.read_check(offset(regmap, "WINDOW0_BASE"), 1) == {0}
    assert verdict(model, 1, False, 0x1000, NONSECURE, 1)[1] is None


def test_clear_keeps_record_fields(regmap):
    model = FirewallModel(regmap)
    model.apb_write(offset(regmap, "FWPORT1_DEFAULT"), 0, 0xF, True, 5)
    commit(model, regmap, 6)
    flight, _ = model.accept(1, False, 7, 0x5000, NONSECURE, 10, None)
    model.respond(flight, 20)
    model.apb_write(offset(regmap, "FW_CLEAR"), 1, 0xF, True, 30)
    assert model.read_check(offset(regmap, "FW_RECORD"), 31) == {0x0700 | 0b011000}
    assert model.read_check(offset(regmap, "FW_RECORD_ADDR_LO"), 31) == {0x5000}


def test_irq_follows_enable(regmap):
    model = FirewallModel(regmap)
    model.apb_write(offset(regmap, "FWPORT0_DEFAULT"), 0, 0xF, True, 5)
    commit(model, regmap, 6)
    flight, _ = model.accept(0, False, 1, 0x1000, NONSECURE, 10, None)
    model.respond(flight, 20)
    assert model.irq_range(30) == (0, 0)
    model.apb_write(offset(regmap, "FW_INT_ENABLE"), 1, 0xF, True, 40)
    assert model.irq_range(41) == (0, 1)
    assert model.irq_range(43) == (1, 1)
    model.apb_write(offset(regmap, "FW_INT_STATUS"), 1, 0xF, True, 50)
    assert model.irq_range(51) == (0, 1)
    assert model.irq_range(53) == (0, 0)

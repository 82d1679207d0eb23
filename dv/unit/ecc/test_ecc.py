"""ECC codec unit tests."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from mdc_tb import ecc

CLOCK_PS = 1666
ENC_LATENCY = 1
DEC_LATENCY = 2
SEED = 20261220
WATCHDOG_NS = 200_000


class Expected:
    """What the decoder must show for one burst."""

    def __init__(self, burst, erase_device=None, label=""):
        data, status, _, per_codeword = ecc.decode_burst(burst, erase_device)
        self.burst = burst
        self.erase_device = erase_device
        self.data = data
        self.status = status
        self.per_codeword = per_codeword
        self.label = label

        # Localize and report by the single-error rule, whatever the decode mode
        _, _, plain_device, plain = ecc.decode_burst(burst)
        self.device = plain_device
        self.codeword = 0
        self.syndrome = 0
        self.located = 0
        for k, symbols in enumerate(ecc.burst_to_codewords(burst)):
            s1, s2 = ecc.syndromes(symbols)
            if (s1, s2) != (0, 0):
                self.codeword = k
                self.syndrome = (s2 << 8) | s1
                if plain[k].status == ecc.CORRECTED:
                    self.located = plain[k].device
                break


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    dut.rst_n.value = 0
    idle_inputs(dut)
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def idle_inputs(dut):
    dut.enc_in_valid.value = 0
    dut.enc_in_data.value = 0
    dut.enc_in_poison.value = 0
    dut.dec_in_valid.value = 0
    dut.dec_in_burst.value = 0
    dut.dec_erase_valid.value = 0
    dut.dec_erase_device.value = 0


async def stream(dut, drive, sample, items, latency, gap_rng=None, before_first=None):
    """Drive one item per cycle (or with random gaps) and collect the outputs.

    Returns the sampled outputs in order; fails on an output at the wrong cycle.
    """
    schedule = []
    for item in items:
        while gap_rng is not None and gap_rng.random() < 0.3:
            schedule.append(None)
        schedule.append(item)
    schedule += [None] * (latency + 2)

    outputs = []
    presented = []
    for cycle, item in enumerate(schedule):
        await FallingEdge(dut.clk)
        if cycle == 0 and before_first is not None:
            before_first()
        drive(item)
        presented.append(item is not None)
        await RisingEdge(dut.clk)
        await ReadOnly()
        source = cycle + 1 - latency
        expect_valid = 0 <= source < len(presented) and presented[source]
        valid, value = sample()
        assert valid == expect_valid, f"cycle {cycle}: out_valid {valid}, expected {expect_valid}"
        if valid:
            outputs.append(value)
    await FallingEdge(dut.clk)
    drive(None)
    return outputs


def encoder_port(dut):
    def drive(item):
        if item is None:
            dut.enc_in_valid.value = 0
            return
        data, poison = item
        dut.enc_in_valid.value = 1
        dut.enc_in_data.value = ecc.line_to_int(data)
        dut.enc_in_poison.value = int(poison)

    def sample():
        if not int(dut.enc_out_valid.value):
            return False, None
        return True, int(dut.enc_out_burst.value)

    return drive, sample


def decoder_port(dut):
    def drive(item):
        if item is None:
            dut.dec_in_valid.value = 0
            dut.dec_erase_valid.value = 0
            return
        dut.dec_in_valid.value = 1
        dut.dec_in_burst.value = item.burst
        dut.dec_erase_valid.value = int(item.erase_device is not None)
        dut.dec_erase_device.value = item.erase_device or 0

    def sample():
        if not int(dut.dec_out_valid.value):
            return False, None
        device_word = int(dut.dec_out_cw_device.value)
        return True, {
            "data": ecc.int_to_line(int(dut.dec_out_data.value)),
            "status": int(dut.dec_out_status.value),
            "corrected": int(dut.dec_out_cw_corrected.value),
            "uncorr": int(dut.dec_out_cw_uncorr.value),
            "cw_device": [(device_word >> (4 * k)) & 0xF for k in range(8)],
            "dev_valid": int(dut.dec_out_dev_valid.value),
            "device": int(dut.dec_out_device.value),
            "erased": int(dut.dec_out_erased.value),
            "codeword": int(dut.dec_out_codeword.value),
            "syndrome": int(dut.dec_out_syndrome.value),
            "located": int(dut.dec_out_located.value),
        }

    return drive, sample


def compare_decode(expected, seen):
    """Return a list of mismatches between the reference and the decoder."""
    problems = []
    want_status = ecc.STATUS_CODE[expected.status]
    if seen["status"] != want_status:
        problems.append(f"status {seen['status']}, expected {want_status}")
    for k, result in enumerate(expected.per_codeword):
        corrected = (seen["corrected"] >> k) & 1
        uncorr = (seen["uncorr"] >> k) & 1
        if corrected != (result.status == ecc.CORRECTED):
            problems.append(f"codeword {k} corrected flag {corrected}, reference {result.status}")
        if uncorr != (result.status == ecc.UNCORRECTABLE):
            problems.append(f"codeword {k} uncorrectable flag {uncorr}, reference {result.status}")
        if result.status == ecc.CORRECTED and seen["cw_device"][k] != result.device:
            problems.append(f"codeword {k} device {seen['cw_device'][k]}, expected {result.device}")
    if expected.status != ecc.UNCORRECTABLE and seen["data"] != expected.data:
        problems.append("data differs from the corrected line")
    want_dev_valid = int(expected.device is not None)
    if seen["dev_valid"] != want_dev_valid:
        problems.append(f"out_dev_valid {seen['dev_valid']}, expected {want_dev_valid}")
    elif want_dev_valid and seen["device"] != expected.device:
        problems.append(f"out_device {seen['device']}, expected {expected.device}")
    want_erased = int(expected.erase_device is not None)
    if seen["erased"] != want_erased:
        problems.append(f"out_erased {seen['erased']}, expected {want_erased}")
    for name in ("codeword", "syndrome", "located"):
        if seen[name] != getattr(expected, name):
            problems.append(f"out_{name} {seen[name]:#x}, expected {getattr(expected, name):#x}")
    return problems


async def run_decoder(dut, cases, gap_rng=None, before_first=None):
    drive, sample = decoder_port(dut)
    outputs = await stream(dut, drive, sample, cases, DEC_LATENCY, gap_rng, before_first)
    assert len(outputs) == len(cases)
    failures = []
    for expected, seen in zip(cases, outputs):
        problems = compare_decode(expected, seen)
        if problems:
            failures.append((expected.label, problems))
    for label, problems in failures[:10]:
        dut._log.error("%s: %s", label, "; ".join(problems))
    assert not failures, f"{len(failures)} of {len(cases)} bursts decoded wrongly"


def line_cases(rng):
    lines = [bytes(64), bytes([0xFF] * 64), bytes(range(64)), bytes([0xA5, 0x5A] * 32)]
    lines += [bytes([1 << (n % 8)] * 64) for n in range(8)]
    lines += [ecc.random_line(rng) for _ in range(40)]
    return lines


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def encoder_matches_reference(dut):
    rng = random.Random(SEED)
    await start(dut)
    items = [(line, False) for line in line_cases(rng)]
    items += [(ecc.random_line(rng), True) for _ in range(8)]
    dut._log.info("encoding %d lines back to back", len(items))
    drive, sample = encoder_port(dut)
    outputs = await stream(dut, drive, sample, items, ENC_LATENCY)

    dut._log.info("encoding %d lines with idle cycles between", len(items))
    outputs_gapped = await stream(dut, drive, sample, items, ENC_LATENCY, random.Random(SEED + 1))

    wrong = 0
    for (line, poison), burst, burst_gapped in zip(items, outputs, outputs_gapped):
        want = ecc.encode_line(line, poison)
        for seen in (burst, burst_gapped):
            if seen != want:
                wrong += 1
                if wrong <= 5:
                    dut._log.error("line %s poison %d: burst %0160x, expected %0160x", line.hex(), poison, seen, want)
    assert wrong == 0, f"{wrong} bursts differ from the reference"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_clean_lines(dut):
    rng = random.Random(SEED)
    await start(dut)
    cases = [Expected(ecc.encode_line(line), label=f"clean {n}") for n, line in enumerate(line_cases(rng))]
    dut._log.info("decoding %d clean lines", len(cases))
    await run_decoder(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_every_single_symbol_error(dut):
    rng = random.Random(SEED)
    await start(dut)
    cases = []
    for k in range(8):
        for d in range(10):
            line = ecc.random_line(rng)
            pattern = rng.randrange(1, 256)
            burst = ecc.corrupt_symbol(ecc.encode_line(line), k, d, pattern)
            case = Expected(burst, label=f"codeword {k} device {d} pattern {pattern:#04x}")
            assert case.data == line and case.status == ecc.CORRECTED
            cases.append(case)
    dut._log.info("decoding %d single-symbol errors", len(cases))
    await run_decoder(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_single_bit_and_nibble_errors(dut):
    rng = random.Random(SEED + 2)
    await start(dut)
    cases = []
    for d in range(10):
        for pattern in (0x01, 0x80, 0x0F, 0xF0, 0xFF):
            k = rng.randrange(8)
            burst = ecc.corrupt_symbol(ecc.encode_line(ecc.random_line(rng)), k, d, pattern)
            cases.append(Expected(burst, label=f"codeword {k} device {d} pattern {pattern:#04x}"))
    dut._log.info("decoding %d single-bit and single-nibble errors", len(cases))
    await run_decoder(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_whole_device_localized(dut):
    rng = random.Random(SEED)
    await start(dut)
    cases = []
    for d in range(10):
        for kind in ("random", "stuck"):
            line = ecc.random_line(rng)
            if kind == "random":
                patterns = [rng.randrange(1, 256) for _ in range(8)]
            else:
                patterns = [0xFF] * 8
            burst = ecc.corrupt_device(ecc.encode_line(line), d, patterns)
            case = Expected(burst, label=f"device {d} {kind} fault")
            assert case.device == d
            cases.append(case)

        # Seven codewords at one device and the eighth clean is not localized
        patterns = [rng.randrange(1, 256) for _ in range(7)] + [0]
        burst = ecc.corrupt_device(ecc.encode_line(ecc.random_line(rng)), d, patterns)
        case = Expected(burst, label=f"device {d} in seven codewords")
        assert case.device is None
        cases.append(case)
    dut._log.info("decoding %d whole-device faults", len(cases))
    await run_decoder(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_two_devices_not_localized(dut):
    rng = random.Random(SEED + 3)
    await start(dut)
    cases = []
    for _ in range(20):
        first, second = rng.sample(range(10), 2)
        burst = ecc.encode_line(ecc.random_line(rng))
        for k in range(8):
            device = first if k < 4 else second
            burst = ecc.corrupt_symbol(burst, k, device, rng.randrange(1, 256))
        cases.append(Expected(burst, label=f"devices {first} and {second} split"))
    dut._log.info("decoding %d lines corrected at two devices", len(cases))
    await run_decoder(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_double_symbol_errors(dut):
    rng = random.Random(SEED + 4)
    await start(dut)
    cases = []
    for n in range(160):
        k = rng.randrange(8)
        first, second = rng.sample(range(10), 2)
        burst = ecc.encode_line(ecc.random_line(rng))
        burst = ecc.corrupt_symbol(burst, k, first, rng.randrange(1, 256))
        burst = ecc.corrupt_symbol(burst, k, second, rng.randrange(1, 256))
        cases.append(Expected(burst, label=f"double {n}: codeword {k} devices {first} and {second}"))

    miscorrected = [case.label for case in cases if case.status == ecc.CORRECTED]
    dut._log.info("decoding %d double-symbol errors, %d miscorrected by the code", len(cases), len(miscorrected))
    for label in miscorrected:
        dut._log.info("miscorrection expected: %s", label)
    assert all(case.status != ecc.CLEAN for case in cases)
    await run_decoder(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_poison_uncorrectable(dut):
    rng = random.Random(SEED + 5)
    await start(dut)
    cases = []
    for n, line in enumerate(line_cases(rng)[:20]):
        case = Expected(ecc.encode_line(line, poison=True), label=f"poison {n}")
        assert case.status == ecc.UNCORRECTABLE
        assert all(result.status == ecc.UNCORRECTABLE for result in case.per_codeword)
        cases.append(case)
    dut._log.info("decoding %d poisoned lines", len(cases))
    await run_decoder(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_encoder_loop(dut):
    rng = random.Random(SEED + 6)
    await start(dut)
    items = [(ecc.random_line(rng), rng.random() < 0.2) for _ in range(24)]
    drive, sample = encoder_port(dut)
    bursts = await stream(dut, drive, sample, items, ENC_LATENCY)
    dut._log.info("decoding %d bursts from the encoder", len(bursts))
    cases = [Expected(burst, label=f"loop {n}") for n, burst in enumerate(bursts)]
    for (line, poison), case in zip(items, cases):
        assert case.status == (ecc.UNCORRECTABLE if poison else ecc.CLEAN)
    await run_decoder(dut, cases)


def random_case(rng, n):
    line = ecc.random_line(rng)
    kind = rng.choice(("clean", "single", "device", "double", "poison"))
    burst = ecc.encode_line(line, poison=kind == "poison")
    if kind == "single":
        burst = ecc.corrupt_symbol(burst, rng.randrange(8), rng.randrange(10), rng.randrange(1, 256))
    elif kind == "device":
        burst = ecc.corrupt_device(burst, rng.randrange(10), [rng.randrange(1, 256) for _ in range(8)])
    elif kind == "double":
        k = rng.randrange(8)
        for device in rng.sample(range(10), 2):
            burst = ecc.corrupt_symbol(burst, k, device, rng.randrange(1, 256))
    return Expected(burst, label=f"random {n} {kind}")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_back_to_back_mix(dut):
    rng = random.Random(SEED + 7)
    await start(dut)
    cases = [random_case(rng, n) for n in range(120)]
    dut._log.info("decoding %d mixed bursts, one every cycle", len(cases))
    await run_decoder(dut, cases)
    dut._log.info("decoding the same bursts with idle cycles between")
    await run_decoder(dut, cases, random.Random(SEED + 8))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_in_mid_traffic(dut):
    rng = random.Random(SEED + 9)
    await start(dut)
    enc_drive, _ = encoder_port(dut)
    dec_drive, _ = decoder_port(dut)
    cases = [random_case(rng, n) for n in range(6)]

    dut._log.info("asserting reset with both pipelines full")
    for case in cases:
        await FallingEdge(dut.clk)
        enc_drive((ecc.random_line(rng), False))
        dec_drive(case)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    enc_drive(None)
    dec_drive(None)
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.enc_out_valid.value), "encoder output valid during reset"
        assert not int(dut.dec_out_valid.value), "decoder output valid during reset"

    dut._log.info("releasing reset and checking that nothing in flight survives")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.enc_out_valid.value), "encoder output after reset without input"
        assert not int(dut.dec_out_valid.value), "decoder output after reset without input"

    dut._log.info("sending a burst in the first cycle after reset")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)

    def release():
        dut.rst_n.value = 1

    await run_decoder(dut, [random_case(rng, 100)], before_first=release)


async def run_erasure(dut, cases):
    dut._log.info("decoding %d bursts in erasure mode", len(cases))
    await run_decoder(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def erasure_corrects_retired_device(dut):
    rng = random.Random(SEED + 10)
    await start(dut)
    cases = []
    for d in range(10):
        for _ in range(3):
            patterns = [rng.randrange(0, 256) for _ in range(8)]
            line = ecc.random_line(rng)
            burst = ecc.corrupt_device(ecc.encode_line(line), d, patterns)
            case = Expected(burst, erase_device=d, label=f"retired device {d} faulty")
            assert case.data == line
            cases.append(case)
    await run_erasure(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def erasure_detects_second_device(dut):
    rng = random.Random(SEED + 11)
    await start(dut)
    cases = []
    for retired in range(10):
        for other in range(10):
            if other == retired:
                continue
            k = rng.randrange(8)
            burst = ecc.encode_line(ecc.random_line(rng))
            burst = ecc.corrupt_symbol(burst, k, retired, rng.randrange(0, 256))
            burst = ecc.corrupt_symbol(burst, k, other, rng.randrange(1, 256))
            case = Expected(burst, erase_device=retired, label=f"retired {retired}, second fault at {other}")
            assert case.status == ecc.UNCORRECTABLE
            cases.append(case)

        # Poison stays uncorrectable with a device retired
        poisoned = ecc.encode_line(ecc.random_line(rng), poison=True)
        case = Expected(poisoned, erase_device=retired, label=f"retired {retired}, poisoned line")
        assert case.status == ecc.UNCORRECTABLE
        cases.append(case)
    await run_erasure(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def erasure_localizes_second_device(dut):
    """A whole second device beside a retired one is uncorrectable and still localized."""
    rng = random.Random(SEED + 14)
    await start(dut)
    cases = []
    for n in range(20):
        retired, second = rng.sample(range(10), 2)
        patterns = [rng.randrange(1, 256) for _ in range(8)]
        burst = ecc.corrupt_device(ecc.encode_line(ecc.random_line(rng)), second, patterns)
        case = Expected(burst, retired, label=f"retired {retired}, device {second} faulty throughout")
        assert case.status == ecc.UNCORRECTABLE and case.device == second, case.label
        cases.append(case)
        clean = Expected(ecc.encode_line(ecc.random_line(rng)), retired, label=f"retired {retired}, clean line")
        cases.append(clean)
    await run_erasure(dut, cases)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decoder_single_device_never_silent(dut):
    """Random single-device faults, retired device or not: good data or an error status."""
    rng = random.Random(SEED + 12)
    await start(dut)
    lines = []
    cases = []
    for n in range(300):
        line = ecc.random_line(rng)
        faulty = rng.randrange(10)
        patterns = [rng.randrange(256) if rng.random() < 0.7 else 0 for _ in range(8)]
        erased = rng.choice([None, None, faulty, rng.randrange(10)])
        burst = ecc.corrupt_device(ecc.encode_line(line), faulty, patterns)
        lines.append(line)
        cases.append(Expected(burst, erased, label=f"single fault {n}: device {faulty}, retired {erased}"))
    dut._log.info("decoding %d random single-device faults", len(cases))
    drive, sample = decoder_port(dut)
    outputs = await stream(dut, drive, sample, cases, DEC_LATENCY, random.Random(SEED + 13))
    silent = 0
    for line, case, seen in zip(lines, cases, outputs):
        if seen["status"] != ecc.STATUS_CODE[ecc.UNCORRECTABLE] and seen["data"] != line:
            silent += 1
            dut._log.error("%s: wrong data without an error status", case.label)
        problems = compare_decode(case, seen)
        assert not problems, f"{case.label}: {'; '.join(problems)}"
    assert silent == 0, f"{silent} single-device faults returned wrong data without an error status"

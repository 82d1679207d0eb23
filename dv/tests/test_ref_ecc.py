"""Checks of the ECC reference."""

import random

import pytest

from mdc_tb import ecc

SEED = 20261220


def gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        b >>= 1
        a <<= 1
        if a & 0x100:
            a ^= 0x11D
    return product


def long_division_parity(message):
    """Remainder of m(x) x^2 by (x - 2)(x - 4), computed without the library."""
    x_coefficient = 2 ^ 4
    constant = gf_mul(2, 4)
    r0 = r1 = 0
    for symbol in message:
        feedback = symbol ^ r0
        r0 = r1 ^ gf_mul(feedback, x_coefficient)
        r1 = gf_mul(feedback, constant)
    return [r0, r1]


@pytest.fixture
def rng():
    return random.Random(SEED)


def test_specification_example():
    assert ecc.encode_codeword([1, 2, 3, 4, 5, 6, 7, 8]) == [1, 2, 3, 4, 5, 6, 7, 8, 106, 140]


def test_parity_matches_long_division(rng):
    for _ in range(200):
        message = [rng.getrandbits(8) for _ in range(8)]
        assert ecc.encode_codeword(message)[8:] == long_division_parity(message)


def test_burst_layout():
    data = bytes(range(64))
    burst = ecc.encode_line(data)
    for n in range(64):
        k, d = divmod(n, 8)
        low = (burst >> (40 * (2 * k) + 4 * d)) & 0xF
        high = (burst >> (40 * (2 * k + 1) + 4 * d)) & 0xF
        assert low | (high << 4) == data[n]


def test_clean_lines(rng):
    for data in (bytes(64), bytes([0xFF] * 64), ecc.random_line(rng)):
        decoded, status, device, per_codeword = ecc.decode_burst(ecc.encode_line(data))
        assert (decoded, status, device) == (data, ecc.CLEAN, None)
        assert all(r.status == ecc.CLEAN for r in per_codeword)


def test_every_single_symbol_error(rng):
    data = ecc.random_line(rng)
    burst = ecc.encode_line(data)
    for k in range(8):
        for d in range(10):
            bad = ecc.corrupt_symbol(burst, k, d, rng.randrange(1, 256))
            decoded, status, device, per_codeword = ecc.decode_burst(bad)
            assert decoded == data
            assert status == ecc.CORRECTED
            assert device is None
            assert per_codeword[k].device == d


def test_whole_device_fault_localized(rng):
    data = ecc.random_line(rng)
    burst = ecc.encode_line(data)
    for d in range(10):
        patterns = [rng.randrange(1, 256) for _ in range(8)]
        decoded, status, device, _ = ecc.decode_burst(ecc.corrupt_device(burst, d, patterns))
        assert (decoded, status, device) == (data, ecc.CORRECTED, d)


def test_double_errors_never_clean(rng):
    data = ecc.random_line(rng)
    burst = ecc.encode_line(data)
    miscorrected = 0
    for _ in range(500):
        k = rng.randrange(8)
        first, second = rng.sample(range(10), 2)
        bad = ecc.corrupt_symbol(burst, k, first, rng.randrange(1, 256))
        bad = ecc.corrupt_symbol(bad, k, second, rng.randrange(1, 256))
        _, status, _, per_codeword = ecc.decode_burst(bad)
        assert per_codeword[k].status != ecc.CLEAN
        miscorrected += per_codeword[k].status == ecc.CORRECTED
    assert miscorrected < 50


def test_poison_uncorrectable(rng):
    data = ecc.random_line(rng)
    _, status, _, per_codeword = ecc.decode_burst(ecc.encode_line(data, poison=True))
    assert status == ecc.UNCORRECTABLE
    assert all(r.status == ecc.UNCORRECTABLE for r in per_codeword)


def library_correctable(codewords):
    """Per codeword, whether the library decoder returns a codeword (clean or one error)."""
    _, counts = ecc.RS.decode(ecc.GF(codewords), errors=True)
    return [int(count) >= 0 for count in counts]


def poisoned_codewords(data, pattern):
    """Codewords of a line encoded by the library, with pattern[k] XORed into both check symbols of codeword k."""
    codewords = ecc.RS.encode(ecc.GF([list(data[8 * k:8 * k + 8]) for k in range(8)])).tolist()
    for k, value in enumerate(pattern):
        codewords[k][8] ^= value
        codewords[k][9] ^= value
    return codewords


def with_device_error(codewords, device, value):
    faulty = [list(symbols) for symbols in codewords]
    for symbols in faulty:
        symbols[device] ^= value
    return faulty


ALPHA_POWERS = [int(ecc.GF.primitive_element**k) for k in range(8)]


def test_poison_pattern_is_alpha_power_per_codeword(rng):
    assert ALPHA_POWERS == [1, 2, 4, 8, 16, 32, 64, 128]
    data = ecc.random_line(rng)
    burst = ecc.encode_line(data, poison=True)
    assert ecc.burst_to_codewords(burst) == poisoned_codewords(data, ALPHA_POWERS)
    difference = burst ^ ecc.encode_line(data)
    assert difference == ecc.corrupt_device(ecc.corrupt_device(0, 8, ALPHA_POWERS), 9, ALPHA_POWERS)


def test_clean_poisoned_line_uncorrectable_in_every_codeword(rng):
    for data in (bytes(64), bytes([0xFF] * 64), ecc.random_line(rng), ecc.random_line(rng)):
        codewords = ecc.burst_to_codewords(ecc.encode_line(data, poison=True))
        assert library_correctable(codewords) == [False] * 8
        _, status, _, per_codeword = ecc.decode_burst(ecc.encode_line(data, poison=True))
        assert status == ecc.UNCORRECTABLE
        assert all(r.status == ecc.UNCORRECTABLE for r in per_codeword)


def test_poison_survives_every_constant_device_error(rng):
    data = ecc.random_line(rng)
    poisoned = ecc.burst_to_codewords(ecc.encode_line(data, poison=True))
    open_cases = [(device, value) for device in range(10) for value in range(1, 256)]

    # Decode codeword by codeword, keeping only the cases whose codewords so far all decode
    for k in range(8):
        received = [with_device_error(poisoned, device, value)[k] for device, value in open_cases]
        correctable = library_correctable(received)
        open_cases = [case for case, good in zip(open_cases, correctable) if good]
        print(f"codeword {k}: {len(open_cases)} constant device errors still correctable in every codeword")
        if not open_cases:
            break
    assert open_cases == []

    # The testbench decoder agrees on the faults a nibble flip produces
    for device in range(10):
        for value in (0x01, 0x10, 0x11, 0xFF):
            burst = ecc.corrupt_device(ecc.encode_line(data, poison=True), device, [value] * 8)
            assert ecc.decode_burst(burst)[1] == ecc.UNCORRECTABLE, (device, value)


def gf_power(exponent):
    value = 1
    for _ in range(exponent):
        value = gf_mul(value, 2)
    return value


def test_constant_device_error_corrects_at_most_three_poisoned_codewords():
    # Check the bound with long-hand field arithmetic and the single-error rule, since the syndromes ignore the data
    locators = [gf_power(9 - device) for device in range(10)]
    pattern = [gf_power(k) for k in range(8)]
    assert pattern == ecc.POISON_PATTERN
    most = 0
    for device in range(10):
        for value in range(1, 256):
            correctable = 0
            for k in range(8):
                errors = [0] * 10
                errors[8] ^= pattern[k]
                errors[9] ^= pattern[k]
                errors[device] ^= value
                s1 = s2 = 0
                for symbol, locator in zip(errors, locators):
                    s1 ^= gf_mul(symbol, locator)
                    s2 ^= gf_mul(symbol, gf_mul(locator, locator))
                correctable += s1 == 0 and s2 == 0 or s1 != 0 and s2 in [gf_mul(s1, x) for x in locators]
            most = max(most, correctable)
    print(f"at most {most} of 8 poisoned codewords correctable under a constant device error")
    assert most <= 3


def test_constant_poison_pattern_lost_to_device_fault(rng):
    # Check that one pattern in every codeword is lost, so the checks above can fail
    data = ecc.random_line(rng)
    constant = poisoned_codewords(data, [0x01] * 8)
    assert library_correctable(constant) == [False] * 8
    for device, value in ((8, 0x01), (0, 0x11)):
        assert library_correctable(with_device_error(constant, device, value)) == [True] * 8


def test_erasure_corrects_retired_device(rng):
    data = ecc.random_line(rng)
    burst = ecc.encode_line(data)
    for d in range(10):
        patterns = [rng.randrange(0, 256) for _ in range(8)]
        decoded, status, _, _ = ecc.decode_burst(ecc.corrupt_device(burst, d, patterns), erase_device=d)
        assert decoded == data
        assert status in (ecc.CLEAN, ecc.CORRECTED)


def test_erasure_detects_second_device(rng):
    data = ecc.random_line(rng)
    burst = ecc.encode_line(data)
    for retired in range(10):
        for other in range(10):
            if other == retired:
                continue
            k = rng.randrange(8)
            bad = ecc.corrupt_symbol(burst, k, retired, rng.randrange(0, 256))
            bad = ecc.corrupt_symbol(bad, k, other, rng.randrange(1, 256))
            _, status, _, per_codeword = ecc.decode_burst(bad, erase_device=retired)
            assert status == ecc.UNCORRECTABLE
            assert per_codeword[k].status == ecc.UNCORRECTABLE


def test_library_erasure_agrees_with_syndromes(rng):
    for _ in range(400):
        message = [rng.getrandbits(8) for _ in range(8)]
        symbols = ecc.encode_codeword(message)
        retired = rng.randrange(10)
        symbols[retired] ^= rng.randrange(0, 256)
        second = rng.random() < 0.5
        if second:
            other = rng.choice([d for d in range(10) if d != retired])
            symbols[other] ^= rng.randrange(1, 256)
        fixed, status, device, _ = ecc.decode_codeword(symbols, erase_device=retired)
        by_syndromes, _ = ecc.erasure_by_syndromes(symbols, retired)
        if second:
            assert status == ecc.UNCORRECTABLE and by_syndromes is None
        else:
            assert fixed == ecc.encode_codeword(message) == by_syndromes
            assert status in (ecc.CLEAN, ecc.CORRECTED)
            assert device in (None, retired)


def test_erasure_whole_second_device_never_good(rng):
    data = ecc.random_line(rng)
    burst = ecc.encode_line(data)
    for retired in range(10):
        for other in range(10):
            if other == retired:
                continue
            bad = ecc.corrupt_device(burst, retired, [rng.randrange(256) for _ in range(8)])
            bad = ecc.corrupt_device(bad, other, [rng.randrange(1, 256) for _ in range(8)])
            decoded, status, _, per_codeword = ecc.decode_burst(bad, erase_device=retired)
            assert status == ecc.UNCORRECTABLE
            assert all(r.status == ecc.UNCORRECTABLE for r in per_codeword)


def test_erasure_localizes_retired_device(rng):
    data = ecc.random_line(rng)
    burst = ecc.encode_line(data)
    bad = ecc.corrupt_device(burst, 4, [rng.randrange(1, 256) for _ in range(8)])
    decoded, status, device, _ = ecc.decode_burst(bad, erase_device=4)
    assert (decoded, status, device) == (data, ecc.CORRECTED, 4)


def test_poison_uncorrectable_under_erasure(rng):
    data = ecc.random_line(rng)
    for retired in range(10):
        _, status, _, _ = ecc.decode_burst(ecc.encode_line(data, poison=True), erase_device=retired)
        assert status == ecc.UNCORRECTABLE


def test_batch_encoding_matches(rng):
    lines = [ecc.random_line(rng) for _ in range(20)]
    assert ecc.encode_lines(lines) == [ecc.encode_line(data) for data in lines]


def test_syndrome_decoder_matches_library(rng):
    # Every single-symbol error, then random double errors, on one codeword
    base = ecc.encode_codeword([rng.getrandbits(8) for _ in range(8)])
    words = []
    for device in range(10):
        for value in range(1, 256):
            word = list(base)
            word[device] ^= value
            words.append(word)
    for _ in range(300):
        word = list(base)
        for device in rng.sample(range(10), 2):
            word[device] ^= rng.randrange(1, 256)
        words.append(word)
    for word, correction in zip(words, ecc.library_corrections(words)):
        assert ecc.decode_codeword(word) == ecc.decode_codeword(word, correction=correction), word

    # One retired device, alone or with a second faulty device
    for retired in range(10):
        words = []
        for _ in range(40):
            word = list(base)
            word[retired] ^= rng.randrange(256)
            if rng.random() < 0.5:
                word[rng.choice([d for d in range(10) if d != retired])] ^= rng.randrange(1, 256)
            words.append(word)
        for word, correction in zip(words, ecc.library_corrections(words, retired)):
            expected = ecc.decode_codeword(word, retired, correction)
            assert ecc.decode_codeword(word, retired) == expected, (retired, word)

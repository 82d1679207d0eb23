"""Chipkill ECC reference."""

import importlib
import sys

import numpy as np


def _import_unrewritten(name):
    """Import a module past pytest's assertion rewriting.

    The testbench rewrites asserts in every module it imports, and the library's
    compiled kernels fail on rewritten asserts, so the hook is set aside here.
    """
    hooks = [finder for finder in sys.meta_path if type(finder).__name__ == "AssertionRewritingHook"]
    for hook in hooks:
        sys.meta_path.remove(hook)
    try:
        return importlib.import_module(name)
    finally:
        sys.meta_path[0:0] = hooks


CODEWORDS = 8
DEVICES = 10
DATA_DEVICES = 8
BEATS = 16
BEAT_BITS = 40
BURST_BITS = BEATS * BEAT_BITS
LINE_BYTES = 64

CLEAN = "clean"
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"
STATUS_CODE = {CLEAN: 0, CORRECTED: 1, UNCORRECTABLE: 2}

# Field tables over x^8 + x^4 + x^3 + x^2 + 1 with alpha = 2, as in the library's GF(2^8)
PRIMITIVE_POLYNOMIAL = 0x11D
_EXP = [1]
for _ in range(254):
    _EXP.append((_EXP[-1] << 1) ^ (PRIMITIVE_POLYNOMIAL if _EXP[-1] & 0x80 else 0))
_LOG = {value: i for i, value in enumerate(_EXP)}
_LOG_TABLE = np.array([0] + [_LOG[value] for value in range(1, 256)])
_MUL = np.array(_EXP * 2, dtype=np.uint8)[np.add.outer(_LOG_TABLE, _LOG_TABLE)]
_MUL[0, :] = 0
_MUL[:, 0] = 0

# Poison XORs alpha^k into both check symbols of codeword k
POISON_PATTERN = [_EXP[k] for k in range(CODEWORDS)]


def _mul(a, b):
    if a == 0 or b == 0:
        return 0
    return _EXP[(_LOG[a] + _LOG[b]) % 255]


def _div(a, b):
    if a == 0:
        return 0
    return _EXP[(_LOG[a] - _LOG[b]) % 255]


def _position(device):
    """Locator of a symbol: index j is the coefficient of x^(9-j)."""
    return _EXP[DEVICES - 1 - device]


_DEVICE_AT = {_position(device): device for device in range(DEVICES)}


def _library():
    """Build the library's field and code, only when a self-test asks for them.

    Building them compiles the library's kernels, which takes about 13 s, so the
    testbench decodes from the syndromes and never loads the library.
    """
    if "RS" not in globals():
        galois = _import_unrewritten("galois")
        globals()["GF"] = galois.GF(2**8)
        globals()["RS"] = galois.ReedSolomon(255, 253, field=globals()["GF"])
    return globals()["RS"]


def __getattr__(name):
    if name in ("GF", "RS"):
        _library()
        return globals()[name]
    raise AttributeError(name)


def nibble(burst, beat, device):
    return (burst >> (BEAT_BITS * beat + 4 * device)) & 0xF


def get_symbol(burst, codeword, device):
    low = nibble(burst, 2 * codeword, device)
    high = nibble(burst, 2 * codeword + 1, device)
    return low | (high << 4)


def put_symbol(burst, codeword, device, value):
    for half, beat in enumerate((2 * codeword, 2 * codeword + 1)):
        shift = BEAT_BITS * beat + 4 * device
        burst &= ~(0xF << shift)
        burst |= ((value >> (4 * half)) & 0xF) << shift
    return burst


def burst_to_codewords(burst):
    return [[get_symbol(burst, k, d) for d in range(DEVICES)] for k in range(CODEWORDS)]


def codewords_to_burst(codewords):
    burst = 0
    for k, symbols in enumerate(codewords):
        low = 0
        high = 0
        for d, value in enumerate(symbols):
            value = int(value)
            low |= (value & 0xF) << (4 * d)
            high |= (value >> 4) << (4 * d)
        burst |= (low | (high << BEAT_BITS)) << (2 * BEAT_BITS * k)
    return burst


def encode_codeword(message):
    """Return the ten symbols [m0..m7, p0, p1] of one codeword.

    The check symbols are the remainder of m(x) x^2 by (x - alpha)(x - alpha^2).
    """
    message = [int(v) for v in message]
    linear = _EXP[1] ^ _EXP[2]
    constant = _EXP[3]
    r0 = r1 = 0
    for symbol in message:
        feedback = symbol ^ r0
        r0 = r1 ^ _mul(feedback, linear)
        r1 = _mul(feedback, constant)
    return message + [r0, r1]


# Check symbols of the eight unit messages, since the code is linear
_UNIT_CHECKS = np.array([encode_codeword([int(i == j) for j in range(8)])[8:] for i in range(8)], dtype=np.uint8)


def encode_lines(lines):
    """Encode many 64-byte lines into 640-bit bursts with one table product."""
    if not lines:
        return []
    messages = np.frombuffer(b"".join(bytes(data) for data in lines), dtype=np.uint8).reshape(-1, 8)
    checks = np.bitwise_xor.reduce(_MUL[messages[:, :, None], _UNIT_CHECKS[None, :, :]], axis=1)
    words = np.hstack([messages, checks]).tolist()
    return [codewords_to_burst(words[CODEWORDS * i:CODEWORDS * (i + 1)]) for i in range(len(lines))]


def encode_line(data, poison=False):
    """Encode a 64-byte line into a 640-bit burst."""
    data = bytes(data)
    if len(data) != LINE_BYTES:
        raise ValueError("a line is 64 bytes")
    burst = encode_lines([data])[0]
    if poison:
        burst = corrupt_device(corrupt_device(burst, 8, POISON_PATTERN), 9, POISON_PATTERN)
    return burst


def syndromes(symbols):
    s1 = 0
    s2 = 0
    for d in range(DEVICES):
        x = _position(d)
        s1 ^= _mul(symbols[d], x)
        s2 ^= _mul(symbols[d], _mul(x, x))
    return s1, s2


def syndrome_correction(s1, s2, erase_device=None):
    """Error count and symbol changes of a bounded-distance decoder, from the syndromes alone.

    One error e at locator x gives s1 = e x and s2 = e x^2. With a retired device
    the two check symbols are spent on its erasure, so any other error is uncorrectable.
    """
    if erase_device is not None:
        x = _position(erase_device)
        if s1 == 0 or s2 != _mul(s1, x):
            return -1, ()
        return 1, ((erase_device, _div(s1, x)),)
    if s1 == 0 or s2 == 0:
        return -1, ()
    device = _DEVICE_AT.get(_div(s2, s1))
    if device is None:
        return -1, ()
    return 1, ((device, _div(_mul(s1, s1), s2)),)


def decode_codeword(symbols, erase_device=None, correction=None):
    """Decode one codeword.

    Returns (corrected symbols, status, device or None, (s1, s2)).
    """
    symbols = [int(v) for v in symbols]
    s1, s2 = syndromes(symbols)
    if s1 == 0 and s2 == 0:
        return symbols, CLEAN, None, (s1, s2)
    if correction is None:
        correction = syndrome_correction(s1, s2, erase_device)
    count, changes = correction
    if count < 0 or (erase_device is None and count != 1) or len(changes) != 1:
        return symbols, UNCORRECTABLE, None, (s1, s2)
    device, value = changes[0]
    fixed = list(symbols)
    fixed[device] ^= value
    return fixed, CORRECTED, device, (s1, s2)


def library_decode(words, erase_device=None):
    """Decode codewords with the galois library; a retired device is passed as an erasure."""
    code = _library()
    received = code.field([list(word) for word in words])
    if erase_device is None:
        decoded, counts = code.decode(received, output="codeword", errors=True)
    else:
        erasures = np.zeros((len(words), DEVICES), dtype=bool)
        erasures[:, erase_device] = True
        decoded, counts = code.decode(received, erasures=erasures, output="codeword", errors=True)
    return [(word, int(count)) for word, count in zip(decoded, counts)]


def library_corrections(words, erase_device=None):
    """The library's error count and symbol changes for each codeword."""
    corrections = []
    for word, (decoded, count) in zip(words, library_decode(words, erase_device)):
        word = [int(v) for v in word]
        changes = tuple((d, int(decoded[d]) ^ word[d]) for d in range(DEVICES) if int(decoded[d]) != word[d])
        corrections.append((count, changes))
    return corrections


def erasure_by_syndromes(symbols, erase_device):
    """Erasure decoding from the two syndromes alone, as a second view beside the library.

    Returns (corrected symbols or None when uncorrectable, error value).
    """
    s1, s2 = syndromes(symbols)
    x = _position(erase_device)
    if s2 != _mul(s1, x):
        return None, None
    value = _div(s1, x)
    fixed = [int(v) for v in symbols]
    fixed[erase_device] ^= value
    return fixed, value


class CodewordResult:
    def __init__(self, status, device, syndrome):
        self.status = status
        self.device = device
        self.syndrome = syndrome

    def __repr__(self):
        return f"CodewordResult({self.status}, {self.device}, {self.syndrome})"


def decode_burst(burst, erase_device=None):
    """Decode a 640-bit burst.

    Returns (data, line status, localized device or None, per-codeword list).
    """
    data = bytearray()
    results = []
    codewords = burst_to_codewords(burst)
    for k, symbols in enumerate(codewords):
        fixed, status, device, syndrome = decode_codeword(symbols, erase_device)
        data += bytes(fixed[:DATA_DEVICES])
        results.append(CodewordResult(status, device, syndrome))

    statuses = [r.status for r in results]
    if UNCORRECTABLE in statuses:
        line_status = UNCORRECTABLE
    elif CORRECTED in statuses:
        line_status = CORRECTED
    else:
        line_status = CLEAN

    devices = {r.device for r in results}
    localized = None
    if all(s == CORRECTED for s in statuses) and len(devices) == 1:
        localized = devices.pop()
    return bytes(data), line_status, localized, results


def corrupt_symbol(burst, codeword, device, pattern):
    """XOR an 8-bit pattern into one symbol."""
    return put_symbol(burst, codeword, device, get_symbol(burst, codeword, device) ^ pattern)


def corrupt_device(burst, device, patterns):
    """XOR one pattern per codeword into a device, a whole-device fault."""
    for k, pattern in enumerate(patterns):
        burst = corrupt_symbol(burst, k, device, pattern)
    return burst


def random_line(rng):
    return bytes(rng.getrandbits(8) for _ in range(LINE_BYTES))


def line_to_int(data):
    return int.from_bytes(bytes(data), "little")


def int_to_line(value):
    return int(value).to_bytes(LINE_BYTES, "little")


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


galois = _import_unrewritten("galois")

GF = galois.GF(2**8)
RS = galois.ReedSolomon(255, 253, field=GF)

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

# Build log tables for the syndromes; the generator roots are alpha and alpha^2
_EXP = [int(GF.primitive_element**i) for i in range(255)]
_LOG = {value: i for i, value in enumerate(_EXP)}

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
    """Return the ten symbols [m0..m7, p0, p1] of one codeword."""
    return [int(v) for v in RS.encode(GF(list(message)))]


def encode_line(data, poison=False):
    """Encode a 64-byte line into a 640-bit burst."""
    data = bytes(data)
    if len(data) != LINE_BYTES:
        raise ValueError("a line is 64 bytes")
    messages = GF([list(data[8 * k:8 * k + 8]) for k in range(CODEWORDS)])
    codewords = []
    for k, row in enumerate(RS.encode(messages)):
        symbols = [int(v) for v in row]
        if poison:
            symbols[8] ^= POISON_PATTERN[k]
            symbols[9] ^= POISON_PATTERN[k]
        codewords.append(symbols)
    return codewords_to_burst(codewords)


def encode_lines(lines):
    """Encode many 64-byte lines at once.

    The check symbols are linear in the message, so they come from one field matrix product
    with the library's check symbols of the eight unit messages.
    """
    if not lines:
        return []
    global _UNIT_CHECKS
    if _UNIT_CHECKS is None:
        _UNIT_CHECKS = GF([encode_codeword([int(i == j) for j in range(8)])[8:] for i in range(8)])
    messages = GF(np.frombuffer(b"".join(bytes(data) for data in lines), dtype=np.uint8).reshape(-1, 8))
    words = np.hstack([np.asarray(messages), np.asarray(messages @ _UNIT_CHECKS)]).tolist()
    return [codewords_to_burst(words[CODEWORDS * i:CODEWORDS * (i + 1)]) for i in range(len(lines))]


_UNIT_CHECKS = None


def syndromes(symbols):
    s1 = 0
    s2 = 0
    for d in range(DEVICES):
        x = _position(d)
        s1 ^= _mul(symbols[d], x)
        s2 ^= _mul(symbols[d], _mul(x, x))
    return s1, s2


def decode_codeword(symbols, erase_device=None, correction=None):
    """Decode one codeword.

    Returns (corrected symbols, status, device or None, (s1, s2)).
    """
    symbols = [int(v) for v in symbols]
    s1, s2 = syndromes(symbols)
    if s1 == 0 and s2 == 0:
        return symbols, CLEAN, None, (s1, s2)

    # Let the library decide, on one error or on one erasure at the retired device
    if correction is None:
        correction = library_corrections([symbols], erase_device)[0]
    count, changes = correction
    if count < 0 or (erase_device is None and count != 1) or len(changes) != 1:
        return symbols, UNCORRECTABLE, None, (s1, s2)
    device, value = changes[0]
    fixed = list(symbols)
    fixed[device] ^= value
    return fixed, CORRECTED, device, (s1, s2)


def library_decode(words, erase_device=None):
    """Decode codewords with the galois library; a retired device is passed as an erasure."""
    received = GF([list(word) for word in words])
    if erase_device is None:
        decoded, counts = RS.decode(received, output="codeword", errors=True)
    else:
        erasures = np.zeros((len(words), DEVICES), dtype=bool)
        erasures[:, erase_device] = True
        decoded, counts = RS.decode(received, erasures=erasures, output="codeword", errors=True)
    return [(word, int(count)) for word, count in zip(decoded, counts)]


_CORRECTIONS = {}


def library_corrections(words, erase_device=None):
    """The library's error count and symbol changes for each codeword.

    The library takes about 8 ms a codeword, so its answer is kept per syndrome pair and
    erased device. A bounded-distance decoder finds the error from the syndromes alone,
    so every codeword with the same syndromes gets the same changes.
    """
    keys = [(syndromes(word), erase_device) for word in words]
    unknown = {}
    for key, word in zip(keys, words):
        if key not in _CORRECTIONS:
            unknown.setdefault(key, [int(v) for v in word])
    if unknown:
        for (key, word), (decoded, count) in zip(unknown.items(), library_decode(list(unknown.values()),
                                                                                erase_device)):
            changes = tuple((d, int(decoded[d]) ^ word[d]) for d in range(DEVICES) if int(decoded[d]) != word[d])
            _CORRECTIONS[key] = (count, changes)
    return [_CORRECTIONS[key] for key in keys]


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
    corrections = [None] * CODEWORDS

    # Ask the library only about the codewords with a nonzero syndrome
    dirty = [k for k, symbols in enumerate(codewords) if syndromes(symbols) != (0, 0)]
    if dirty:
        for k, correction in zip(dirty, library_corrections([codewords[k] for k in dirty], erase_device)):
            corrections[k] = correction
    for k, symbols in enumerate(codewords):
        fixed, status, device, syndrome = decode_codeword(symbols, erase_device, corrections[k])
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


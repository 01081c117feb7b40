"""FP32 reference with flush to zero, from numpy float32 and exact float64 arithmetic."""

import math
import struct

import numpy as np

MIN_NORMAL = 2.0 ** -126


def to_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def to_bits(value):
    return struct.unpack("<I", struct.pack("<f", np.float32(value)))[0]


def flush_in(bits):
    if (bits >> 23) & 0xFF == 0:
        return bits & 0x80000000
    return bits


def round_ftz(exact):
    """Round an exact float64 value to FP32; tiny before rounding flushes to zero."""
    if math.isnan(exact):
        return 0x7FC00000
    if exact != 0.0 and abs(exact) < MIN_NORMAL:
        return 0x80000000 if exact < 0 else 0
    with np.errstate(over="ignore"):
        return to_bits(np.float32(exact))


def add(a_bits, b_bits):
    a = to_float(flush_in(a_bits))
    b = to_float(flush_in(b_bits))
    return round_ftz(float(a) + float(b))


def mul(a_bits, b_bits):
    a = to_float(flush_in(a_bits))
    b = to_float(flush_in(b_bits))
    if (math.isinf(a) and b == 0) or (math.isinf(b) and a == 0):
        return 0x7FC00000
    return round_ftz(float(a) * float(b))


def from_fixed(value):
    return round_ftz(float(value)) if abs(value) < 2 ** 53 else to_bits(np.float32(value))


def same(got, want):
    """Bit equality, with every NaN alike and the two zeros alike."""
    got_f, want_f = to_float(got), to_float(want)
    if math.isnan(want_f):
        return math.isnan(got_f)
    if want_f == 0.0:
        return got_f == 0.0
    return got == want


def ulp_distance(got, want_value):
    got_f = float(to_float(got))
    if want_value == 0.0 or math.isinf(want_value):
        return 0.0 if got_f == want_value else math.inf
    spacing = 2.0 ** (math.floor(math.log2(abs(want_value))) - 23)
    return abs(got_f - want_value) / spacing

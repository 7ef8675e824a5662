import math
from fractions import Fraction

import numpy as np

UF_EXP_W = 5
UF_MANT_W = 11
PF_EXP_W = 6
PF_FRAC_W = 10
PF_BIAS = 32


# two's complement

def mask(width):
    return (1 << width) - 1


def to_unsigned(value, width):
    return int(value) & mask(width)


def to_signed(value, width):
    value = int(value) & mask(width)
    return value - (1 << width) if value >> (width - 1) else value


def fits_signed(value, width):
    return -(1 << (width - 1)) <= int(value) < (1 << (width - 1))


def sat_signed(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, int(value)))


def sat_array(values, width):
    top = (1 << (width - 1)) - 1
    return np.clip(np.asarray(values, dtype=object), -top - 1, top)


def round_shift(value, shift):
    """Round half up by an arithmetic right shift, the (v + 2^(s-1)) >> s rule."""
    value = int(value)
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


# ufloat16: mant * 2^exp

def ufloat16_decode(word):
    word = int(word) & 0xFFFF
    return (word & mask(UF_MANT_W)) << (word >> UF_MANT_W)


def ufloat16_fields(word):
    word = int(word) & 0xFFFF
    return word >> UF_MANT_W, word & mask(UF_MANT_W)


def ufloat16_pack(exp, mant):
    if not (0 <= exp < (1 << UF_EXP_W) and 0 <= mant < (1 << UF_MANT_W)):
        raise ValueError(f"ufloat16 field out of range: exp {exp}, mant {mant}")
    return (exp << UF_MANT_W) | mant


def ufloat16_encode(value):
    """Nearest ufloat16 to a non-negative value, with the smallest exponent."""
    value = Fraction(value)
    if value < 0:
        raise ValueError("ufloat16 is unsigned")
    top = mask(UF_MANT_W)
    exp = max(0, math.floor(value).bit_length() - UF_MANT_W)
    while exp < (1 << UF_EXP_W):
        rounded = math.floor(value / (1 << exp) + Fraction(1, 2))
        if rounded <= top:
            return ufloat16_pack(exp, rounded)
        exp += 1
    return ufloat16_pack(mask(UF_EXP_W), top)


# pfloat16: (1 + frac/1024) * 2^(exp - 32), zero when exp is 0

def pfloat16_decode(word):
    word = int(word) & 0xFFFF
    exp = word >> PF_FRAC_W
    frac = word & mask(PF_FRAC_W)
    if exp == 0:
        return 0.0
    return math.ldexp(1.0 + frac / 1024.0, exp - PF_BIAS)


def pfloat16_decode_exact(word):
    word = int(word) & 0xFFFF
    exp = word >> PF_FRAC_W
    frac = word & mask(PF_FRAC_W)
    if exp == 0:
        return Fraction(0)
    return Fraction(1024 + frac, 1024) * Fraction(2) ** (exp - PF_BIAS)


def pfloat16_pack(exp, frac):
    if not (0 <= exp < (1 << PF_EXP_W) and 0 <= frac < (1 << PF_FRAC_W)):
        raise ValueError(f"pfloat16 field out of range: exp {exp}, frac {frac}")
    return (exp << PF_FRAC_W) | frac


def pfloat16_encode(value):
    """Nearest pfloat16 (ties up), saturated to the largest code, zero below the smallest."""
    value = Fraction(value)
    if value < 0:
        raise ValueError("pfloat16 is unsigned")
    if value == 0:
        return 0
    exp2 = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exp2 > value:
        exp2 -= 1
    frac = math.floor(value / Fraction(2) ** exp2 * 1024 + Fraction(1, 2)) - 1024
    if frac == 1024:
        frac = 0
        exp2 += 1
    exp = exp2 + PF_BIAS
    if exp < 1:
        return 0
    if exp > mask(PF_EXP_W):
        return pfloat16_pack(mask(PF_EXP_W), mask(PF_FRAC_W))
    return pfloat16_pack(exp, frac)


# complex vectors in wide words

def pack_vector(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= to_unsigned(value, width) << (width * index)
    return word


def unpack_vector(word, count, width):
    return [to_signed(int(word) >> (width * index), width) for index in range(count)]


def pack_cplx(re, im, width):
    word = 0
    for index, (a, b) in enumerate(zip(re, im)):
        if not (fits_signed(a, width) and fits_signed(b, width)):
            raise ValueError(f"element {index} does not fit {width} bits: {a}, {b}")
        word |= to_unsigned(a, width) << (2 * width * index)
        word |= to_unsigned(b, width) << (2 * width * index + width)
    return word


def unpack_cplx(word, count, width):
    word = int(word)
    re = [to_signed(word >> (2 * width * index), width) for index in range(count)]
    im = [to_signed(word >> (2 * width * index + width), width) for index in range(count)]
    return re, im


def pack_cplx16(re, im):
    return pack_cplx(re, im, 16)


def unpack_cplx16(word, count):
    return unpack_cplx(word, count, 16)


def pack_cplx24(re, im):
    return pack_cplx(re, im, 24)


def unpack_cplx24(word, count):
    return unpack_cplx(word, count, 24)

"""Humpback-BP number formats: priors, edge messages, marginals and the correction table."""

import struct
from decimal import Decimal, localcontext
from fractions import Fraction

import numpy as np

# prior, 9 bits
PRIOR_EXN_LSB = 7
PRIOR_SIGN_BIT = 6
PRIOR_MAG_MAX = 63
PRIOR_ZERO = 0x000
PRIOR_POS_INF = 0x100
PRIOR_NEG_INF = 0x140
PRIOR_INF_WEIGHT = 64

# edge message, 8 bits
EXN_ZERO = 0
EXN_NORMAL = 1
EXN_INF = 2
EXN_INVALID = 3
MSG_EXN_LSB = 6
MSG_SIGN_BIT = 5
MSG_MAG_MAX = 31
MSG_ZERO = 0x00
MSG_POS_INF = 0x80
MSG_NEG_INF = 0xA0

# marginal, gamma, offset
MARG_MIN = -128
MARG_MAX = 127

# Enough digits that a binary32 input can never sit closer to a rounding
# boundary than the working precision.
_PRECISION = 80
_TIE_GUARD = Decimal(10) ** -50


class PriorRefused(ValueError):
    pass


def float_to_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def binary32_fraction(bits):
    """Exact value of a finite binary32 pattern."""
    sign = (bits >> 31) & 1
    exponent = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    if exponent == 0xFF:
        raise ValueError("not finite")
    if exponent == 0:
        value = Fraction(mantissa, 1 << 149)
    else:
        value = Fraction((1 << 23) | mantissa) * Fraction(2) ** (exponent - 150)
    return -value if sign else value


def _decimal(fraction):
    return Decimal(fraction.numerator) / Decimal(fraction.denominator)


def prior_from_bits(bits):
    """Convert a binary32 error probability to the 9-bit prior.

    Raises PriorRefused for NaN, a negative value (other than -0.0) or a
    value above 1.0.
    """
    bits &= 0xFFFFFFFF
    exponent = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    if exponent == 0xFF and mantissa != 0:
        raise PriorRefused("NaN")
    if bits & 0x7FFFFFFF == 0:
        return PRIOR_POS_INF
    if bits >> 31:
        raise PriorRefused("negative")
    if exponent == 0xFF:
        raise PriorRefused("above 1")
    p = binary32_fraction(bits)
    if p > 1:
        raise PriorRefused("above 1")
    if p == 1:
        return PRIOR_NEG_INF
    if p == Fraction(1, 2):
        return PRIOR_ZERO

    # k = round half away of 4|ln((1-p)/p)|, computed in high precision
    negative = p > Fraction(1, 2)
    small = 1 - p if negative else p
    with localcontext() as ctx:
        ctx.prec = _PRECISION
        ratio = _decimal((1 - small) / small)
        scaled = 4 * ratio.ln()
        floor_half = int((scaled + Decimal("0.5")).to_integral_value(rounding="ROUND_FLOOR"))
        distance = abs(scaled + Decimal("0.5") - floor_half)
        if distance < _TIE_GUARD:
            raise ArithmeticError("prior conversion too close to a rounding boundary")
    k = min(floor_half, PRIOR_MAG_MAX)
    if k == 0:
        return PRIOR_ZERO
    return (EXN_NORMAL << PRIOR_EXN_LSB) | (int(negative) << PRIOR_SIGN_BIT) | k


def prior_from_float(p):
    return prior_from_bits(float_to_bits(p))


# edge messages

def msg_fields(code):
    return (code >> MSG_EXN_LSB) & 3, (code >> MSG_SIGN_BIT) & 1, code & MSG_MAG_MAX


def msg_encode_finite(values):
    """Canonical messages for values already limited to -31..31."""
    values = np.asarray(values, dtype=np.int32)
    mag = np.abs(values)
    codes = (EXN_NORMAL << MSG_EXN_LSB) | ((values < 0).astype(np.int32) << MSG_SIGN_BIT) | mag
    return np.where(mag == 0, MSG_ZERO, codes).astype(np.uint8)


def msg_encode_inf(signs):
    signs = np.asarray(signs, dtype=np.int32)
    return (MSG_POS_INF | (signs << MSG_SIGN_BIT)).astype(np.uint8)


def _message_tables():
    codes = np.arange(256)
    exn = (codes >> MSG_EXN_LSB) & 3
    sign = (codes >> MSG_SIGN_BIT) & 1
    mag = codes & MSG_MAG_MAX
    finite_mag = np.where(exn == EXN_NORMAL, mag, 0)
    signed = np.where(sign == 1, -1, 1)

    # the variable node counts an infinite message as 31 of its sign
    vnu_value = np.where(exn == EXN_INF, 31 * signed, finite_mag * signed)
    return (exn.astype(np.uint8), sign.astype(np.uint8), finite_mag.astype(np.int32),
            vnu_value.astype(np.int32))


MSG_EXN, MSG_SIGN, MSG_FINITE_MAG, MSG_VNU_VALUE = _message_tables()


def msg_value(code):
    """Value in LSB of a finite message, or 'inf'/'-inf'."""
    exn, sign, mag = msg_fields(code)
    if exn == EXN_INF:
        return "-inf" if sign else "inf"
    if exn == EXN_INVALID:
        raise ValueError("invalid message tag")
    if exn == EXN_ZERO:
        return 0
    return -mag if sign else mag


# Gaussian-log correction

def corr_table(entries=64):
    """G(z) = floor(4 ln(1 + exp(-z/4)) + 1/2), z = 0..63."""
    table = []
    with localcontext() as ctx:
        ctx.prec = _PRECISION
        for z in range(entries):
            value = 4 * (1 + (-Decimal(z) / 4).exp()).ln() + Decimal("0.5")
            floor = int(value.to_integral_value(rounding="ROUND_FLOOR"))
            if abs(value - floor) < _TIE_GUARD:
                raise ArithmeticError("correction table entry on a rounding boundary")
            table.append(floor)
    return table


CORR_TABLE = np.array(corr_table(), dtype=np.int32)


# gamma

def gamma_encode(value):
    if not -32 <= value <= 31:
        raise ValueError("gamma out of range")
    return value & 0x3F


def marg_to_byte(values):
    return (np.asarray(values, dtype=np.int32) & 0xFF).astype(np.uint8)

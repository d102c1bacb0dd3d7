"""Exact residual and z-score of a pair, with fractions."""

from fractions import Fraction

BETA_FRAC = 24
MU_FRAC = 24
RECIP_FRAC = 16
Z_EXACT_FRAC = 40
ZREP_W = 24
ZREP_FRAC = 16
THRESH_FRAC = 16

PRICE_SEL_BID = 0
PRICE_SEL_ASK = 1
PRICE_SEL_MID = 2


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def half_ticks(bid, ask, select):
    """Leg price in half ticks: 2*bid, 2*ask or bid+ask."""
    if select == PRICE_SEL_BID:
        return 2 * bid
    if select == PRICE_SEL_ASK:
        return 2 * ask
    if select == PRICE_SEL_MID:
        return bid + ask
    raise ValueError(f"price select {select}")


def residual(price_a, price_b, beta, mu):
    """r in units of 2^-24 half ticks: P_A*2^24 - beta*P_B - mu (beta Q8.24, mu 24 fraction bits)."""
    return price_a * (1 << BETA_FRAC) - beta * price_b - mu


def z_exact(r, recip):
    """z in units of 2^-40: r (2^-24) times the unsigned Q16.16 reciprocal."""
    return r * recip


def z_fraction(r, recip):
    return Fraction(z_exact(r, recip), 1 << Z_EXACT_FRAC)


def z_reported(z40):
    """Q8.16 report: rounded to nearest, ties away from zero, then saturated.

    Returns (value as a signed integer in 2^-16 units, saturated flag).
    """
    shift = Z_EXACT_FRAC - ZREP_FRAC
    half = 1 << (shift - 1)
    magnitude = (abs(z40) + half) >> shift
    value = magnitude if z40 >= 0 else -magnitude
    high = (1 << (ZREP_W - 1)) - 1
    low = -(1 << (ZREP_W - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def threshold40(threshold):
    """A Q8.16 threshold shifted to 40 fraction bits for the exact compare."""
    return threshold << (Z_EXACT_FRAC - THRESH_FRAC)

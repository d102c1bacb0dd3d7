#!/usr/bin/env python3
"""Generates dv/tests/cases/pair_lane_math.txt, the exact-math cases of the pair lane test.

The model keeps the lane's leg mirrors and parameter banks as the lane documentation
describes them and computes r, z, the threshold compares and the reported z with Python
integers and fractions. Run from the repository root: python3 dv/unit/pair_lane/gen_math_cases.py
"""

import random
from fractions import Fraction
from pathlib import Path

ROWS = 8
PRICE_MAX = 2**32 - 1
BETA_MIN, BETA_MAX = -(2**31), 2**31 - 1
MU_MIN, MU_MAX = -(2**47), 2**47 - 1
RECIP_MAX = 2**32 - 1
THRESH_MAX = 2**24 - 1
SEL_BID, SEL_ASK, SEL_MID = 0, 1, 2
LEG_A, LEG_B = 0, 1
ZREP_MIN, ZREP_MAX = -(2**23), 2**23 - 1

OUT = Path(__file__).resolve().parents[2] / "tests" / "cases" / "pair_lane_math.txt"


def half_ticks(bid, ask, select):
    if select == SEL_BID:
        return 2 * bid
    if select == SEL_ASK:
        return 2 * ask
    return bid + ask


def round_half_away(value):
    """Nearest integer to a Fraction, ties away from zero."""
    magnitude = abs(value)
    whole = magnitude.numerator // magnitude.denominator
    if magnitude - whole >= Fraction(1, 2):
        whole += 1
    return whole if value >= 0 else -whole


def evaluate(param, leg_a, leg_b):
    beta, mu, recip, entry, exit_level, hysteresis, select_a, select_b = param
    price_a = half_ticks(*leg_a, select_a)
    price_b = half_ticks(*leg_b, select_b)
    r = price_a * 2**24 - beta * price_b - mu
    assert -(2**65) <= r < 2**65
    z_exact = r * recip
    assert -(2**97) <= z_exact < 2**97
    z = Fraction(r, 2**24) * Fraction(recip, 2**16)
    assert z == Fraction(z_exact, 2**40)
    entry_value = Fraction(entry, 2**16)
    exit_value = Fraction(exit_level, 2**16)
    rearm_value = Fraction(entry - hysteresis, 2**16)
    flags = [
        z >= entry_value,
        z <= -entry_value,
        z >= -exit_value,
        z <= exit_value,
        -rearm_value < z < rearm_value,
    ]
    flag_word = 0
    for flag in flags:
        flag_word = (flag_word << 1) | int(flag)
    report = round_half_away(z * 2**16)
    saturated = not ZREP_MIN <= report <= ZREP_MAX
    if saturated:
        report = ZREP_MAX if z > 0 else ZREP_MIN
    else:
        assert abs(Fraction(report, 2**16) - z) <= Fraction(1, 2**17)
    return r, z_exact, flag_word, report, saturated


class Lane:
    """Mirror and parameter banks of one lane, as the host and the messages see them."""

    def __init__(self):
        self.mirror = [[None, None] for _ in range(ROWS)]
        self.bank = [[None, None] for _ in range(ROWS)]
        self.active = [0] * ROWS
        self.request = [False] * ROWS
        self.lines = []

    def param(self, row, param):
        self.bank[row][1 - self.active[row]] = param
        self.request[row] = True
        beta, mu, recip, entry, exit_level, hysteresis, select_a, select_b = param
        self.lines.append(
            f"P {row:x} {beta & (2**32 - 1):08x} {mu & (2**48 - 1):012x} {recip:08x} "
            f"{entry:06x} {exit_level:06x} {hysteresis:06x} {select_a:x} {select_b:x}")

    def swap(self):
        for row in range(ROWS):
            if self.request[row]:
                self.active[row] ^= 1
                self.request[row] = False
        self.lines.append("S")

    def message(self, row, leg, bid, ask, delay):
        self.mirror[row][leg] = (bid, ask)
        param = self.bank[row][self.active[row]]
        legs = self.mirror[row]
        if param is None or legs[LEG_A] is None or legs[LEG_B] is None:
            self.lines.append(f"M {row:x} {leg:x} {bid:08x} {ask:08x} {delay:x} 0")
            return
        r, z_exact, flags, report, saturated = evaluate(param, legs[LEG_A], legs[LEG_B])
        self.lines.append(
            f"M {row:x} {leg:x} {bid:08x} {ask:08x} {delay:x} 1 "
            f"{r & (2**66 - 1):017x} {z_exact & (2**98 - 1):025x} {flags:02x} "
            f"{report & (2**24 - 1):06x} {int(saturated):x}")


def random_param(rng):
    beta = rng.choice([rng.randint(BETA_MIN, BETA_MAX), rng.randint(-(2**25), 2**25),
                       BETA_MIN, BETA_MAX, 2**24, 0])
    mu = rng.choice([rng.randint(MU_MIN, MU_MAX), rng.randint(-(2**40), 2**40), MU_MIN, MU_MAX, 0])
    recip = rng.choice([rng.randint(0, RECIP_MAX), rng.randint(0, 2**17), RECIP_MAX, 1, 2**16])
    entry = rng.randint(0, THRESH_MAX)
    exit_level = rng.randint(0, THRESH_MAX)
    hysteresis = rng.randint(0, THRESH_MAX)
    return (beta, mu, recip, entry, exit_level, hysteresis, rng.randint(0, 2), rng.randint(0, 2))


def random_price(rng):
    return rng.choice([rng.randint(0, PRICE_MAX), rng.randint(0, 2**20), PRICE_MAX, 0])


def threshold_case(rng, lane, row, which):
    """Widest prices, with z landing exactly on a threshold or one step either side."""
    recip_scale = rng.choice([1, 3, 5])
    threshold = rng.randint(1, THRESH_MAX // (recip_scale * 2)) * recip_scale
    sign = 1 if which in ("entry", "exit") else -1
    # z = r * recip / 2^40 with recip = scale * 2^16, so r = threshold * 2^8 / scale on the spot
    target = sign * threshold * 2**8 // recip_scale
    nudge = rng.choice([0, 0, 1, -1])
    bid = ask = PRICE_MAX
    price = 2 * PRICE_MAX
    beta = 2**24
    mu = price * 2**24 - beta * price - (target + nudge)
    entry = threshold if which in ("entry", "minus_entry") else rng.randint(threshold, THRESH_MAX)
    exit_level = threshold if which in ("exit", "minus_exit") else rng.randint(0, THRESH_MAX)
    hysteresis = rng.randint(0, entry)
    lane.param(row, (beta, mu, recip_scale * 2**16, entry, exit_level, hysteresis, SEL_MID, SEL_MID))
    lane.swap()
    lane.message(row, LEG_B, bid, ask, rng.randint(0, 3))
    lane.message(row, LEG_A, bid, ask, 0)


def moderate_case(rng, lane, row):
    """Random parameters chosen so that |z| lands near the Q8.16 range, inside or just past it."""
    while True:
        bid_b = rng.randint(0, PRICE_MAX)
        ask_b = rng.randint(bid_b, PRICE_MAX)
        select_b = rng.randint(0, 2)
        price_b = half_ticks(bid_b, ask_b, select_b)
        beta = rng.randint(1, BETA_MAX)
        price_a = beta * price_b // 2**24
        if price_a <= 2 * PRICE_MAX:
            break
    bid_a = price_a // 2
    ask_a = price_a - bid_a
    base = price_a * 2**24 - beta * price_b
    while True:
        recip = rng.randint(1, RECIP_MAX)
        z = Fraction(rng.randint(-140 * 2**20, 140 * 2**20), 2**20)
        r = round(z * 2**40 / recip)
        mu = base - r
        if MU_MIN <= mu <= MU_MAX:
            break
    entry = rng.randint(0, THRESH_MAX)
    param = (beta, mu, recip, entry, rng.randint(0, THRESH_MAX), rng.randint(0, entry),
             SEL_MID, select_b)
    lane.param(row, param)
    lane.swap()
    lane.message(row, LEG_B, bid_b, ask_b, rng.randint(0, 3))
    lane.message(row, LEG_A, bid_a, ask_a, rng.choice([0, 1]))


def main():
    rng = random.Random(20261220)
    lane = Lane()

    # Thresholds hit exactly at the widest prices
    for which in ("entry", "minus_entry", "exit", "minus_exit") * 6:
        threshold_case(rng, lane, rng.randrange(ROWS), which)

    # Saturation both ways
    for sign in (1, -1, 1, -1):
        row = rng.randrange(ROWS)
        lane.param(row, (sign * (2**31 - 1), 0, RECIP_MAX, 2**23, 2**22, 2**20, SEL_ASK, SEL_BID))
        lane.swap()
        lane.message(row, LEG_B, PRICE_MAX, PRICE_MAX, 1)
        lane.message(row, LEG_A, 1, 1, 0)

    # z near the reported range, where the rounding shows
    for _ in range(300):
        moderate_case(rng, lane, rng.randrange(ROWS))

    # Random parameters and prices; both legs of one datagram back to back or a few cycles apart
    for _ in range(300):
        row = rng.randrange(ROWS)
        lane.param(row, random_param(rng))
        lane.swap()
        first = rng.choice([LEG_A, LEG_B])
        lane.message(row, first, random_price(rng), random_price(rng), rng.randint(0, 3))
        lane.message(row, 1 - first, random_price(rng), random_price(rng), rng.choice([0, 0, 1, 2]))

    # A swap between the two legs of one datagram
    for _ in range(20):
        row = rng.randrange(ROWS)
        lane.param(row, random_param(rng))
        lane.message(row, LEG_B, random_price(rng), random_price(rng), 0)
        lane.swap()
        lane.message(row, LEG_A, random_price(rng), random_price(rng), 0)

    # Bursts over several rows, one message a cycle
    for _ in range(20):
        for _ in range(8):
            lane.message(rng.randrange(ROWS), rng.choice([LEG_A, LEG_B]), random_price(rng),
                         random_price(rng), 0)

    OUT.parent.mkdir(parents=True, exist_ok=True)
    header = "# Generated by dv/unit/pair_lane/gen_math_cases.py; do not edit\n"
    OUT.write_text(header + "\n".join(lane.lines) + "\n")


if __name__ == "__main__":
    main()

"""Directed FP operand pairs and random operand generators for one format."""


class Format:
    def __init__(self, exp_w, frac_w):
        self.exp_w = exp_w
        self.frac_w = frac_w
        self.width = 1 + exp_w + frac_w
        self.sig_w = frac_w + 1
        self.exp_max = (1 << exp_w) - 1
        self.frac_max = (1 << frac_w) - 1
        self.bias = (1 << (exp_w - 1)) - 1
        self.sign_bit = 1 << (exp_w + frac_w)
        self.mask = (1 << self.width) - 1

    def pack(self, sign, exp, frac):
        return (sign << (self.exp_w + self.frac_w)) | (exp << self.frac_w) | frac

    def neg(self, value):
        return value ^ self.sign_bit

    def exp_of(self, value):
        return (value >> self.frac_w) & self.exp_max


FP32 = Format(8, 23)
FP16 = Format(5, 10)


def directed_pairs(fmt):
    """Named operand pairs (old, operand) covering the edge cases."""
    p = fmt.pack
    f = fmt.frac_w
    one = p(0, fmt.bias, 0)
    one_ulp = p(0, fmt.bias, 1)
    min_sub = p(0, 0, 1)
    max_sub = p(0, 0, fmt.frac_max)
    mid_sub = p(0, 0, 1 << (f - 1))
    min_norm = p(0, 1, 0)
    max_val = p(0, fmt.exp_max - 1, fmt.frac_max)
    inf = p(0, fmt.exp_max, 0)
    qnan = p(0, fmt.exp_max, (1 << (f - 1)) | 0x15)
    qnan_other = p(1, fmt.exp_max, (1 << (f - 1)) | 0x2A)
    snan = p(0, fmt.exp_max, 0x13)
    snan_other = p(1, fmt.exp_max, 0x7)
    zero = 0
    neg = fmt.neg

    def half_ulp(exp):
        return p(0, exp - fmt.sig_w, 0)

    cases = [
        # Subnormal inputs and results
        ("min_sub+min_sub", min_sub, min_sub),
        ("max_sub+min_sub", max_sub, min_sub),
        ("max_sub+max_sub", max_sub, max_sub),
        ("mid_sub+mid_sub", mid_sub, mid_sub),
        ("max_sub-min_sub", max_sub, neg(min_sub)),
        ("min_norm-min_sub", min_norm, neg(min_sub)),
        ("min_norm-next", min_norm, neg(p(0, 1, 1))),
        ("two_min_norm-max_sub_like", p(0, 2, 0), neg(p(0, 1, fmt.frac_max))),
        ("norm-norm_to_sub", p(0, 1, 0x155), neg(p(0, 1, 0x0AA))),
        ("exp2-exp1_to_sub", p(0, 2, 3), neg(p(0, 1, fmt.frac_max - 2))),
        ("one+min_sub", one, min_sub),
        ("one-min_sub", one, neg(min_sub)),
        ("min_norm+min_sub", min_norm, min_sub),
        ("sub-sub_equal", mid_sub, neg(mid_sub)),
        # Ties and rounding
        ("one+half_ulp", one, half_ulp(fmt.bias)),
        ("one_ulp+half_ulp", one_ulp, half_ulp(fmt.bias)),
        ("one+above_half", one, p(0, fmt.bias - fmt.sig_w, 1)),
        ("one+below_half", one, p(0, fmt.bias - fmt.sig_w - 1, fmt.frac_max)),
        ("one-half_ulp_below", one, neg(p(0, fmt.bias - fmt.sig_w - 1, 0))),
        ("one-quarter_ulp", one, neg(p(0, fmt.bias - fmt.sig_w - 2, 0))),
        ("one_ulp-half_ulp_below", one_ulp, neg(p(0, fmt.bias - fmt.sig_w - 1, 0))),
        ("carry_tie_even", p(0, fmt.bias, fmt.frac_max), p(0, fmt.bias - f, 1)),
        ("carry_tie_odd", p(0, fmt.bias, fmt.frac_max), p(0, fmt.bias - f, 3)),
        ("carry_round_up", p(0, fmt.bias, fmt.frac_max), p(0, fmt.bias - f - 1, 0)),
        ("three+tie", p(0, fmt.bias + 1, 1 << (f - 1)), p(0, fmt.bias + 1 - fmt.sig_w, 0)),
        ("d1_sub_tie", p(0, fmt.bias + 1, 1), neg(p(0, fmt.bias, fmt.frac_max))),
        ("d1_sub_round", p(0, fmt.bias + 1, fmt.frac_max), neg(p(0, fmt.bias, 1))),
        ("d2_sub_sticky", p(0, fmt.bias + 2, 0), neg(p(0, fmt.bias, fmt.frac_max))),
        # Massive cancellation
        ("one_ulp-one", one_ulp, neg(one)),
        ("one-one_ulp", one, neg(one_ulp)),
        ("one-prev", one, neg(p(0, fmt.bias - 1, fmt.frac_max))),
        ("two-prev", p(0, fmt.bias + 1, 0), neg(p(0, fmt.bias, fmt.frac_max))),
        ("big_near_equal", p(0, fmt.exp_max - 1, 0x1234 & fmt.frac_max),
         neg(p(0, fmt.exp_max - 1, 0x1233 & fmt.frac_max))),
        ("mid_cancel", p(0, fmt.bias + 3, 1 << (f - 1)), neg(p(0, fmt.bias + 3, (1 << (f - 1)) - 1))),
        # Overflow
        ("max+max", max_val, max_val),
        ("max+half_ulp", max_val, half_ulp(fmt.exp_max - 1)),
        ("max+below_half", max_val, p(0, fmt.exp_max - 2 - fmt.sig_w, fmt.frac_max)),
        ("max+one", max_val, one),
        ("-max-max", neg(max_val), neg(max_val)),
        ("top+top", p(0, fmt.exp_max - 1, 0), p(0, fmt.exp_max - 1, 0)),
        ("max-half_ulp", max_val, neg(half_ulp(fmt.exp_max - 1))),
        # Infinities
        ("inf+one", inf, one),
        ("one+inf", one, inf),
        ("-inf+one", neg(inf), one),
        ("inf+inf", inf, inf),
        ("-inf-inf", neg(inf), neg(inf)),
        ("inf-inf", inf, neg(inf)),
        ("-inf+inf", neg(inf), inf),
        ("inf-max", inf, neg(max_val)),
        ("inf+sub", inf, min_sub),
        ("-inf+zero", neg(inf), zero),
        # Signed zeros
        ("+0+0", zero, zero),
        ("+0-0", zero, neg(zero)),
        ("-0+0", neg(zero), zero),
        ("-0-0", neg(zero), neg(zero)),
        ("x-x", one_ulp, neg(one_ulp)),
        ("-x+x", neg(one_ulp), one_ulp),
        ("big-big", max_val, neg(max_val)),
        ("0+sub", zero, min_sub),
        ("-0-sub", neg(zero), neg(min_sub)),
        ("-0+sub", neg(zero), min_sub),
        ("+0-sub", zero, neg(min_sub)),
        ("-0+x", neg(zero), one),
        ("x+0", one, zero),
        ("x-0", one, neg(zero)),
        # NaNs and their payloads
        ("qnan+one", qnan, one),
        ("one+qnan", one, qnan),
        ("-qnan+one", qnan_other, one),
        ("snan+one", snan, one),
        ("one+snan", one, snan),
        ("-snan+one", snan_other, one),
        ("qnan+qnan", qnan, qnan_other),
        ("qnan+snan", qnan, snan),
        ("snan+qnan", snan, qnan),
        ("snan+snan", snan, snan_other),
        ("qnan+inf", qnan, inf),
        ("inf+snan", inf, snan),
        ("qnan+zero", qnan, zero),
        ("-snan-inf", snan_other, neg(inf)),
        ("qnan_min+one", p(0, fmt.exp_max, 1 << (f - 1)), one),
        ("snan_min+one", p(1, fmt.exp_max, 1), one),
    ]
    return cases


def variants(cases, fmt):
    """Each pair, swapped, and both negated."""
    out = []
    for name, a, b in cases:
        out.append((name, a, b))
        out.append((name + " swapped", b, a))
        out.append((name + " negated", fmt.neg(a), fmt.neg(b)))
    return out


def random_operand(rng, fmt):
    """A random value, biased towards special exponents and fractions."""
    if rng.random() < 0.4:
        return rng.getrandbits(fmt.width)
    exp = rng.choice([0, 0, 1, 2, fmt.bias, fmt.exp_max - 1, fmt.exp_max,
                      rng.randrange(fmt.exp_max + 1), rng.randrange(fmt.exp_max + 1)])
    frac = rng.choice([0, 1, fmt.frac_max, 1 << (fmt.frac_w - 1), fmt.frac_max - 1,
                       rng.getrandbits(fmt.frac_w), rng.getrandbits(fmt.frac_w)])
    return fmt.pack(rng.getrandbits(1), exp, frac)


def random_partner(rng, fmt, a):
    """A second operand, often close to the first so that paths and ties are hit."""
    mode = rng.randrange(6)
    if mode == 0:
        return random_operand(rng, fmt)
    if mode == 1:
        return rng.getrandbits(fmt.width)
    if mode == 2:
        # Cancellation: the negation of a, nudged by a few ulps
        return (fmt.neg(a) + rng.randrange(-64, 65)) & fmt.mask
    if mode == 3:
        # Exponent one apart with a random fraction
        exp = min(max(fmt.exp_of(a) + rng.choice([-1, 0, 1]), 0), fmt.exp_max)
        return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))
    if mode == 4:
        # Exponent a little below, around the guard and sticky positions
        exp = fmt.exp_of(a) - rng.randrange(fmt.sig_w + 4)
        exp = min(max(exp, 0), fmt.exp_max)
        frac = rng.choice([0, 1, fmt.frac_max, rng.getrandbits(fmt.frac_w)])
        return fmt.pack(rng.getrandbits(1), exp, frac)
    # Both subnormal or at the edge of the normal range
    exp = rng.choice([0, 0, 1, 2])
    return fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.frac_w))

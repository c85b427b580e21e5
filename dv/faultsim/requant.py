"""Requantization of one accumulator as the interface specification computes it, and operand
patterns for the stuck-at campaign of one output lane."""

import random

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
THRESHOLDS = (-129, -128, -127, -1, 0, 1, 126, 127, 128)


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def requantize(acc, bias, mult, shift, relu):
    """Output byte (0 to 255) of one accumulator, with Python integers so that nothing overflows."""
    t = signed32(acc + bias)
    u = t * mult
    if shift == 0:
        v = u
    else:
        v = (u + (1 << (shift - 1))) // (1 << shift)
    if relu:
        v = max(v, 0)
    return max(-128, min(127, v)) & 0xFF


class Operands:
    __slots__ = ("acc", "bias", "mult", "shift", "kind")

    def __init__(self, acc, bias, mult, shift, kind):
        self.acc = signed32(acc)
        self.bias = signed32(bias)
        self.mult = signed32(mult)
        self.shift = shift
        self.kind = kind


def shift_for(product, spread, rng):
    """A shift that brings the product near the output range, moved by up to spread."""
    size = abs(product).bit_length()
    return max(0, min(63, size - 7 + rng.randint(-spread, spread)))


def split_sum(t, rng):
    """acc and bias whose 32-bit sum is t, the bias drawn over the whole range so that the add wraps often."""
    bias = rng.randint(INT32_MIN, INT32_MAX)
    return signed32(t - bias), bias


def random_word(rng):
    return rng.randint(INT32_MIN, INT32_MAX)


def near_range(rng):
    """Layer-like values: the output lands in or just outside -128 to 127."""
    acc = rng.randint(-(1 << 24), 1 << 24)
    bias = rng.randint(-(1 << 20), 1 << 20)
    mult = rng.choice((1, -1)) * rng.randint(1 << 29, INT32_MAX)
    shift = shift_for(signed32(acc + bias) * mult, 2, rng)
    return Operands(acc, bias, mult, shift, "near range")


def wide_near_range(rng):
    """Full-width operands with a shift that keeps the output near the range, shifts up to 63."""
    acc, bias, mult = random_word(rng), random_word(rng), random_word(rng)
    shift = shift_for(signed32(acc + bias) * mult, 2, rng)
    return Operands(acc, bias, mult, shift, "wide near range")


def uniform(rng):
    return Operands(random_word(rng), random_word(rng), random_word(rng), rng.randint(0, 63), "uniform")


def any_shift(rng):
    """Every shift from 0 to 63 with a product sized so that the output is near the range."""
    shift = rng.randint(0, 63)
    size = max(1, min(62, shift + rng.randint(4, 9)))
    mult_size = rng.randint(max(1, size - 31), min(31, size))
    mult = rng.choice((1, -1)) * rng.randint(1 << (mult_size - 1), (1 << mult_size) - 1)
    t_size = max(1, min(31, size - mult_size + 1))
    t = rng.choice((1, -1)) * rng.randint(1 << (t_size - 1), (1 << t_size) - 1)
    acc, bias = split_sum(t, rng)
    return Operands(acc, bias, mult, shift, "every shift")


def rounding_tie(rng):
    """u exactly half-way between two outputs near a saturation or ReLU edge, or one off it."""
    shift = rng.randint(1, 62)
    target = rng.choice(THRESHOLDS)
    u = target * (1 << shift) + (1 << (shift - 1)) + rng.choice((0, 0, 1, -1))
    # m a power of two that divides u, small enough that t fits in 32 bits
    low = max(0, abs(u).bit_length() - 31)
    high = min(30, shift - 1)
    if low > high:
        return rounding_tie(rng)
    power = rng.randint(low, high)
    if u % (1 << power):
        power = 0 if abs(u) <= INT32_MAX else low
    if u % (1 << power) or abs(u >> power) > INT32_MAX:
        return rounding_tie(rng)
    sign = rng.choice((1, -1))
    acc, bias = split_sum(sign * (u >> power), rng)
    return Operands(acc, bias, sign * (1 << power), shift, "rounding tie")


def saturation(rng):
    """Far above or below the range, and products at the ends of the 64-bit range."""
    t = rng.choice((INT32_MIN, INT32_MAX, INT32_MIN + 1, rng.randint(INT32_MIN, INT32_MAX)))
    mult = rng.choice((INT32_MIN, INT32_MAX, -INT32_MAX, rng.randint(INT32_MIN, INT32_MAX)))
    acc, bias = split_sum(t, rng)
    shift = rng.choice((0, 1, 31, 32, 55, 56, 61, 62, 63, rng.randint(0, 63)))
    return Operands(acc, bias, mult, shift, "saturation")


def wraparound(rng):
    """acc + bias past either end of the 32-bit range, which the 32-bit sum wraps."""
    if rng.random() < 0.5:
        acc = rng.randint(INT32_MAX - (1 << 20), INT32_MAX)
        bias = rng.randint(INT32_MAX - acc + 1, INT32_MAX)
    else:
        acc = rng.randint(INT32_MIN, INT32_MIN + (1 << 20))
        bias = rng.randint(INT32_MIN, INT32_MIN - acc - 1)
    mult = rng.choice((1, -1)) * rng.randint(1, INT32_MAX)
    shift = shift_for(signed32(acc + bias) * mult, 1, rng)
    return Operands(acc, bias, mult, shift, "wraparound")


CORNER_WORDS = (0, 1, -1, 2, INT32_MAX, INT32_MIN, INT32_MIN + 1, 1 << 30, -(1 << 30), 0x55555555, -0x55555556)
CORNER_SHIFTS = (0, 1, 2, 7, 8, 15, 16, 31, 32, 33, 47, 48, 62, 63)


def corners(rng):
    """Every pairing of the corner words for acc and mult, the bias and shift drawn from their corners."""
    found = []
    for acc in CORNER_WORDS:
        for mult in CORNER_WORDS:
            found.append(Operands(acc, rng.choice(CORNER_WORDS), mult, rng.choice(CORNER_SHIFTS), "corner"))
    return found


MIX = ((near_range, 30), (wide_near_range, 15), (any_shift, 20), (rounding_tie, 15), (saturation, 8),
       (wraparound, 7), (uniform, 5))


def patterns(count, seed):
    """Operand sets in a fixed order, the corners first."""
    rng = random.Random(seed)
    found = corners(rng)
    makers = [maker for maker, weight in MIX for _ in range(weight)]
    while len(found) < count:
        found.append(rng.choice(makers)(rng))
    return found[:count]

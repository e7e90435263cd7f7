"""Reference model of the L2 atomic ALU, written from the operation definitions.

Integer operations are plain Python arithmetic on the 32- or 64-bit word.
FP32 and FP16 sums come from softfloatpy with its default settings (round to
nearest even), so their NaN results are whatever that SoftFloat build gives.
"""

import softfloatpy as sf

AOP_ADD = 0
AOP_SMIN = 1
AOP_SMAX = 2
AOP_UMIN = 3
AOP_UMAX = 4
AOP_AND = 5
AOP_OR = 6
AOP_XOR = 7
AOP_XCHG = 8
AOP_CAS = 9
AOP_FADD32 = 10
AOP_FADD16X2 = 11

INT_OPS = {
    "add": AOP_ADD,
    "smin": AOP_SMIN,
    "smax": AOP_SMAX,
    "umin": AOP_UMIN,
    "umax": AOP_UMAX,
    "and": AOP_AND,
    "or": AOP_OR,
    "xor": AOP_XOR,
    "xchg": AOP_XCHG,
    "cas": AOP_CAS,
}

ASIZE_32 = 0
ASIZE_64 = 1
MASK32 = (1 << 32) - 1


def f32_add(a, b):
    total = sf.f32_add(sf.Float32.from_bytes(a.to_bytes(4, "big")),
                       sf.Float32.from_bytes(b.to_bytes(4, "big")))
    return int.from_bytes(total.to_bytes(), "big")


def f16_add(a, b):
    total = sf.f16_add(sf.Float16.from_bytes(a.to_bytes(2, "big")),
                       sf.Float16.from_bytes(b.to_bytes(2, "big")))
    return int.from_bytes(total.to_bytes(), "big")


def f16x2_add(a, b):
    low = f16_add(a & 0xFFFF, b & 0xFFFF)
    high = f16_add((a >> 16) & 0xFFFF, (b >> 16) & 0xFFFF)
    return (high << 16) | low


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def atomic(aop, asize, old, operand, compare):
    """New word written by one atomic, given the old word it read."""
    if aop == AOP_FADD32:
        return f32_add(old & MASK32, operand & MASK32)
    if aop == AOP_FADD16X2:
        return f16x2_add(old & MASK32, operand & MASK32)

    bits = 64 if asize == ASIZE_64 else 32
    mask = (1 << bits) - 1
    a = old & mask
    b = operand & mask
    c = compare & mask
    if aop == AOP_ADD:
        return (a + b) & mask
    if aop == AOP_SMIN:
        return a if to_signed(a, bits) <= to_signed(b, bits) else b
    if aop == AOP_SMAX:
        return a if to_signed(a, bits) >= to_signed(b, bits) else b
    if aop == AOP_UMIN:
        return min(a, b)
    if aop == AOP_UMAX:
        return max(a, b)
    if aop == AOP_AND:
        return a & b
    if aop == AOP_OR:
        return a | b
    if aop == AOP_XOR:
        return a ^ b
    if aop == AOP_XCHG:
        return b
    if aop == AOP_CAS:
        return b if a == c else a
    raise ValueError(f"reserved atomic operation {aop}")


class AtomModel:
    """The result register and its forwarding, one call per cycle."""

    def __init__(self):
        self.result = None

    def cycle(self, valid, aop, asize, forward, array_word, operand, compare):
        """Returns the expected old word (None when not defined)."""
        if forward:
            old = self.result
        else:
            old = array_word
        if valid:
            self.result = atomic(aop, asize, old, operand, compare)
        return old

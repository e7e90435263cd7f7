"""Unit tests of the L2 atomic ALU against softfloatpy and a Python model."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from atom_model import (
    AOP_CAS,
    AOP_FADD16X2,
    AOP_FADD32,
    ASIZE_32,
    ASIZE_64,
    INT_OPS,
    AtomModel,
    atomic,
    f16_add,
    f32_add,
)
from fp_cases import FP16, FP32, directed_pairs, random_operand, random_partner, variants

CLOCK_NS = 4
FP_RANDOM = int(os.environ.get("ATOM_FP_RANDOM", 100_000))
INT_RANDOM = int(os.environ.get("ATOM_INT_RANDOM", 2_000))
REPORT_LIMIT = 10


def seed_of(default):
    return int(os.environ.get("ATOM_SEED", default))


class Bench:
    """Drives one operation a cycle at the falling edge.

    The old word is combinational, so it is checked once the inputs have
    settled. The result is checked at the next falling edge, after the
    register has taken it.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = AtomModel()
        self.errors = 0
        self.checked = 0
        self.pending = None
        dut._log.info(f"seed {seed}")

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
        dut.i_rst_n.value = 0
        self.drive(0, 0, 0, 0, 0, 0, 0)
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    def drive(self, valid, aop, asize, forward, word, operand, compare):
        dut = self.dut
        dut.i_valid.value = valid
        dut.i_aop.value = aop
        dut.i_asize.value = asize
        dut.i_forward.value = forward
        dut.i_array_word.value = word
        dut.i_operand.value = operand
        dut.i_compare.value = compare

    def fail(self, text):
        self.errors += 1
        if self.errors <= REPORT_LIMIT:
            self.dut._log.error(text)

    def check_result(self):
        if self.pending is None:
            return
        got = self.dut.o_result.value.to_unsigned()
        if got != self.model.result:
            self.fail(f"result {got:#018x}, expected {self.model.result:#018x} after {self.pending}")
        self.checked += 1

    async def step(self, aop, asize, forward, word, operand, compare=0, valid=1, label=""):
        """One cycle; returns the old word the ALU showed on o_old."""
        await FallingEdge(self.dut.i_clk)
        self.check_result()
        self.drive(valid, aop, asize, forward, word, operand, compare)
        old = self.model.cycle(valid, aop, asize, forward, word, operand, compare)
        if valid:
            self.pending = (f"{label} aop {aop} asize {asize} fwd {forward} old {old:#x} "
                            f"operand {operand:#x} compare {compare:#x}")
            await ReadOnly()
            got_old = self.dut.o_old.value.to_unsigned()
            if got_old != old:
                self.fail(f"old {got_old:#x}, expected {old:#x} for {self.pending}")
            return got_old
        return None

    async def idle(self, cycles=1):
        """Cycles without an atomic, with noise on every data input."""
        for _ in range(cycles):
            rng = self.rng
            await self.step(rng.randrange(16), rng.getrandbits(1), rng.getrandbits(1),
                            rng.getrandbits(64), rng.getrandbits(64), rng.getrandbits(64),
                            valid=0, label="idle")

    async def finish(self):
        await FallingEdge(self.dut.i_clk)
        self.check_result()
        self.dut._log.info(f"{self.checked} results checked, {self.errors} errors")
        assert self.errors == 0, f"{self.errors} mismatches"


def noise_upper(rng, value):
    """Random bits above a 32-bit value, which a 32-bit atomic must ignore."""
    return (rng.getrandbits(32) << 32) | value


# FP directed cases

async def run_fp_directed(bench, fmt, aop):
    pairs = variants(directed_pairs(fmt), fmt)
    rng = bench.rng
    if aop == AOP_FADD32:
        for name, a, b in pairs:
            await bench.step(aop, ASIZE_32, 0, noise_upper(rng, a), noise_upper(rng, b),
                             label=name)
        return len(pairs)
    # Every pair runs in each lane, against a different pair in the other lane
    others = pairs[:]
    rng.shuffle(others)
    for (name, a, b), (_, c, d) in zip(pairs, others):
        await bench.step(aop, ASIZE_32, 0, noise_upper(rng, (c << 16) | a),
                         noise_upper(rng, (d << 16) | b), label=name + " low lane")
        await bench.step(aop, ASIZE_32, 0, noise_upper(rng, (a << 16) | c),
                         noise_upper(rng, (b << 16) | d), label=name + " high lane")
    return 2 * len(pairs)


@cocotb.test()
async def test_fp32_directed(dut):
    """FP32 edge cases: subnormals, ties, cancellation, overflow, infinities, zeros, NaNs."""
    bench = Bench(dut, seed_of(11))
    await bench.start()
    count = await run_fp_directed(bench, FP32, AOP_FADD32)
    dut._log.info(f"{count} directed FP32 sums")
    await bench.finish()


@cocotb.test()
async def test_fp16x2_directed(dut):
    """The same edge cases in each FP16 lane."""
    bench = Bench(dut, seed_of(12))
    await bench.start()
    count = await run_fp_directed(bench, FP16, AOP_FADD16X2)
    dut._log.info(f"{count} directed FP16x2 sums")
    await bench.finish()


@cocotb.test()
async def test_default_nan(dut):
    """The NaN results softfloatpy gives, so that the RTL matches them exactly."""
    bench = Bench(dut, seed_of(13))
    await bench.start()
    samples = {
        "f32 snan+1": f32_add(0x7F800001, 0x3F800000),
        "f32 1+qnan payload": f32_add(0x3F800000, 0xFFC12345),
        "f32 qnan+qnan": f32_add(0x7FC00001, 0xFFC00002),
        "f32 inf-inf": f32_add(0x7F800000, 0xFF800000),
        "f16 snan+1": f16_add(0x7C01, 0x3C00),
        "f16 qnan+qnan": f16_add(0x7E01, 0xFE02),
        "f16 inf-inf": f16_add(0x7C00, 0xFC00),
    }
    for name, value in samples.items():
        dut._log.info(f"softfloatpy {name} = {value:#x}")
    await bench.step(AOP_FADD32, ASIZE_32, 0, 0x7F800001, 0x3F800000, label="snan+1")
    await bench.step(AOP_FADD32, ASIZE_32, 0, 0x7F800000, 0xFF800000, label="inf-inf")
    await bench.step(AOP_FADD16X2, ASIZE_32, 0, 0x7C017E01, 0x3C00FE02, label="f16 nans")
    await bench.finish()


# FP random vectors

async def run_fp_random(bench, fmt, aop, count):
    """Random sums, a quarter of them taking the old value from the result register."""
    rng = bench.rng
    lanes = 1 if aop == AOP_FADD32 else 2
    lane_w = fmt.width
    for index in range(count):
        forward = index > 0 and rng.random() < 0.25
        old = 0
        operand = 0
        for lane in range(lanes):
            a = random_operand(rng, fmt)
            b = random_partner(rng, fmt, a)
            if rng.getrandbits(1):
                a, b = b, a
            old |= a << (lane * lane_w)
            operand |= b << (lane * lane_w)
        if forward and rng.getrandbits(1):
            # Pair the operand with the value that is forwarded
            prev = bench.model.result
            operand = 0
            for lane in range(lanes):
                a = (prev >> (lane * lane_w)) & fmt.mask
                operand |= random_partner(rng, fmt, a) << (lane * lane_w)
        await bench.step(aop, ASIZE_32, int(forward), noise_upper(rng, old),
                         noise_upper(rng, operand), label=f"random {index}")
        if rng.random() < 0.02:
            await bench.idle(rng.randrange(1, 3))


@cocotb.test()
async def test_fp32_random(dut):
    """Random FP32 sums against softfloatpy."""
    bench = Bench(dut, seed_of(21))
    await bench.start()
    await run_fp_random(bench, FP32, AOP_FADD32, FP_RANDOM)
    await bench.finish()


@cocotb.test()
async def test_fp16x2_random(dut):
    """Random FP16x2 sums against softfloatpy, both lanes at once."""
    bench = Bench(dut, seed_of(22))
    await bench.start()
    await run_fp_random(bench, FP16, AOP_FADD16X2, FP_RANDOM)
    await bench.finish()


# Integer operations

def int_edges(bits):
    top = 1 << (bits - 1)
    full = (1 << bits) - 1
    return [0, 1, 2, full, full - 1, top, top - 1, top + 1, 0x5A5A5A5A5A5A5A5A & full,
            0x80000000, 0x7FFFFFFF, 0xFFFFFFFF, 0x100000000 & full]


def int_operand(rng, bits):
    if rng.random() < 0.3:
        return rng.choice(int_edges(bits))
    return rng.getrandbits(bits)


@cocotb.test()
async def test_int_directed(dut):
    """Every integer operation in both sizes on boundary values."""
    bench = Bench(dut, seed_of(31))
    await bench.start()
    rng = bench.rng
    for name, aop in INT_OPS.items():
        for asize, bits in ((ASIZE_32, 32), (ASIZE_64, 64)):
            edges = int_edges(bits)
            for a in edges:
                for b in edges:
                    old = a if bits == 64 else noise_upper(rng, a)
                    operand = b if bits == 64 else noise_upper(rng, b)
                    compare = rng.choice([a, b])
                    if bits == 32:
                        compare = noise_upper(rng, compare)
                    await bench.step(aop, asize, 0, old, operand, compare,
                                     label=f"{name}{bits}")
    # CAS words that match only in their low half
    for _ in range(50):
        low = rng.getrandbits(32)
        old = noise_upper(rng, low)
        compare = old ^ (1 << rng.randrange(32, 64))
        await bench.step(AOP_CAS, ASIZE_64, 0, old, rng.getrandbits(64), compare,
                         label="cas64 upper differs")
        await bench.step(AOP_CAS, ASIZE_32, 0, old, rng.getrandbits(64), compare,
                         label="cas32 upper differs")
    await bench.finish()


@cocotb.test()
async def test_int_random(dut):
    """Random integer operations in both sizes, some taking the forwarded value."""
    bench = Bench(dut, seed_of(32))
    await bench.start()
    rng = bench.rng
    ops = list(INT_OPS.items())
    for index in range(INT_RANDOM * len(ops)):
        name, aop = rng.choice(ops)
        asize = rng.getrandbits(1)
        bits = 64 if asize == ASIZE_64 else 32
        forward = index > 0 and rng.random() < 0.25
        old = int_operand(rng, bits)
        operand = int_operand(rng, bits)
        prev = bench.model.result
        seen = prev if forward else old
        compare = seen if rng.getrandbits(1) else int_operand(rng, bits)
        if bits == 32:
            old = noise_upper(rng, old)
            operand = noise_upper(rng, operand)
            compare = noise_upper(rng, compare)
        await bench.step(aop, asize, int(forward), old, operand, compare,
                         label=f"{name}{bits} {index}")
    await bench.finish()


# Forwarding loop

@cocotb.test()
async def test_forward_chain(dut):
    """Back-to-back atomics to one word through the loop form a serial chain."""
    bench = Bench(dut, seed_of(41))
    await bench.start()
    rng = bench.rng
    kinds = [
        ("fp32", AOP_FADD32, ASIZE_32, lambda: random_operand(rng, FP32)),
        ("fp16x2", AOP_FADD16X2, ASIZE_32,
         lambda: (random_operand(rng, FP16) << 16) | random_operand(rng, FP16)),
        ("add64", INT_OPS["add"], ASIZE_64, lambda: rng.getrandbits(64)),
        ("add32", INT_OPS["add"], ASIZE_32, lambda: rng.getrandbits(32)),
    ]
    chains = 0
    for _ in range(200):
        name, aop, asize, draw = rng.choice(kinds)
        if name == "fp32":
            start = FP32.pack(0, FP32.bias + rng.randrange(-8, 8), rng.getrandbits(23))
        elif name == "fp16x2":
            start = (FP16.pack(0, FP16.bias, rng.getrandbits(10)) << 16) | FP16.pack(
                1, FP16.bias - 2, rng.getrandbits(10))
        else:
            start = rng.getrandbits(64 if asize == ASIZE_64 else 32)
        length = rng.randrange(2, 40)
        ops = []
        expected = []
        running = start
        for _ in range(length):
            op_aop = aop
            if not name.startswith("fp") and rng.random() < 0.15:
                # Other integer operations on the same word
                op_aop = rng.choice([INT_OPS["xor"], INT_OPS["umax"], AOP_CAS, INT_OPS["or"]])
            if op_aop in (AOP_FADD32, AOP_FADD16X2):
                operand = draw()
                # Keep the FP chain finite most of the time
                if name == "fp32" and rng.random() < 0.8:
                    operand = FP32.pack(rng.getrandbits(1), FP32.bias + rng.randrange(-10, 4),
                                        rng.getrandbits(23))
            else:
                operand = draw()
            # A CAS compares against the running word half of the time
            compare = running if rng.getrandbits(1) else draw()
            ops.append((op_aop, asize, operand, compare))
            # The serial chain, computed without the RTL
            running = atomic(op_aop, asize, running, operand, compare)
            expected.append(running)
        returned = []
        for position, (op_aop, op_size, operand, compare) in enumerate(ops):
            forward = int(position > 0)
            word = start if position == 0 else rng.getrandbits(64)
            if position > 0 and rng.random() < 0.1:
                await bench.idle(rng.randrange(1, 4))
            returned.append(await bench.step(op_aop, op_size, forward, word, operand, compare,
                                             label=f"chain {name} {position}"))
        # The old values on o_old must be the start and every word but the last
        if returned != [start] + expected[:-1]:
            bench.fail(f"chain {name}: old values do not form the serial chain")
        await bench.idle(1)
        final = dut.o_result.value.to_unsigned()
        if final != expected[-1]:
            bench.fail(f"chain {name}: left {final:#x}, serial chain gives {expected[-1]:#x}")
        chains += 1
        # An unrelated atomic to another word between chains
        await bench.step(INT_OPS["xchg"], ASIZE_64, 0, rng.getrandbits(64), rng.getrandbits(64),
                         label="other word")
    dut._log.info(f"{chains} chains")
    await bench.finish()

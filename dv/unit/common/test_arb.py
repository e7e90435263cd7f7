"""Round-robin arbiter with an age limit, checked cycle by cycle against a model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

N = 4
AGE_LIMIT = 16


class ArbiterModel:
    """Pointer starts at 0; a requester refused AGE_LIMIT cycles in a row is aged
    and the aged ones are served first, in round-robin order from the pointer."""

    def __init__(self):
        self.ptr = 0
        self.age = [0] * N

    def grant(self, req):
        aged = [i for i in range(N) if req >> i & 1 and self.age[i] == AGE_LIMIT]
        pool = aged if aged else [i for i in range(N) if req >> i & 1]
        if not pool:
            return None
        return min(pool, key=lambda i: (i - self.ptr) % N)

    def step(self, req, advance):
        winner = self.grant(req)
        for i in range(N):
            if not req >> i & 1 or (advance and i == winner):
                self.age[i] = 0
            elif self.age[i] != AGE_LIMIT:
                self.age[i] += 1
        if advance:
            self.ptr = (winner + 1) % N


async def reset(dut):
    dut.i_rst_n.value = 0
    dut.i_req.value = 0
    dut.i_advance.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


async def run_sequence(dut, seed, advance_rate, cycles):
    rng = random.Random(seed)
    model = ArbiterModel()
    for cycle in range(cycles):
        req = rng.getrandbits(N)
        winner = model.grant(req)
        advance = winner is not None and rng.random() < advance_rate
        dut.i_req.value = req
        dut.i_advance.value = int(advance)
        await ReadOnly()
        expected = 0 if winner is None else 1 << winner
        assert int(dut.o_grant.value) == expected, (
            f"cycle {cycle}: req {req:04b} grant {int(dut.o_grant.value):04b}, expected {expected:04b}")
        assert int(dut.o_valid.value) == int(winner is not None)
        model.step(req, advance)
        await RisingEdge(dut.i_clk)


@cocotb.test()
async def first_grants_after_reset(dut):
    """The pointer and the ages start from zero after reset."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    await reset(dut)
    await run_sequence(dut, seed=1, advance_rate=1.0, cycles=40)
    await reset(dut)
    await run_sequence(dut, seed=2, advance_rate=1.0, cycles=40)


@cocotb.test()
async def aging_under_stalls(dut):
    """Grants held back for long stretches make requesters age and take priority."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    await reset(dut)
    await run_sequence(dut, seed=3, advance_rate=0.05, cycles=2000)
    await reset(dut)
    await run_sequence(dut, seed=4, advance_rate=0.5, cycles=2000)


@cocotb.test()
async def aged_from_reset(dut):
    """A requester held back for exactly the age limit right after reset wins."""
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    await reset(dut)
    model = ArbiterModel()
    pattern = [(0b1000, 0)] * AGE_LIMIT + [(0b1001, 1)] * 4
    for cycle, (req, advance) in enumerate(pattern):
        dut.i_req.value = req
        dut.i_advance.value = advance
        await ReadOnly()
        expected = 1 << model.grant(req)
        assert int(dut.o_grant.value) == expected, (
            f"cycle {cycle}: req {req:04b} grant {int(dut.o_grant.value):04b}, expected {expected:04b}")
        model.step(req, advance)
        await RisingEdge(dut.i_clk)

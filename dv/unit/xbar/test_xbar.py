"""Crossbar unit tests: random traffic, aging, store lock and reset under traffic."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from xbar_model import (
    N_BANK,
    N_CU,
    XBAR_AGE_LIMIT,
    XREQ_FIELDS,
    XREQ_W,
    XRSP_W,
    OP_LOAD,
    OP_STORE,
    Phase,
    ReqBeat,
    XbarModel,
    bank_of,
    pack,
    split,
)

CLOCK_NS = 4
DRAIN_LIMIT = 2000


def seed_of(default):
    return int(os.environ.get("XBAR_SEED", default))


class Bench:
    """Drives the crossbar at falling edges, where every output is settled.

    Every output of the crossbar comes from a flop, so inputs chosen after
    sampling the outputs at the falling edge describe the same cycle.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = XbarModel(self.rng, dut._log)
        self.cycle = 0
        dut._log.info(f"seed {seed}")

    def sample(self):
        dut = self.dut
        return {
            "req_ready": dut.o_req_ready.value.to_unsigned(),
            "grant": dut.o_req_grant.value.to_unsigned(),
            "rsp_valid": [
                (dut.o_rsp_valid.value.to_unsigned() >> dst) & 1 for dst in range(N_CU)
            ],
            "rsp": split(dut.o_rsp.value.to_unsigned(), N_CU, XRSP_W),
            "bank_valid": [
                (dut.o_bank_req_valid.value.to_unsigned() >> bank) & 1 for bank in range(N_BANK)
            ],
            "bank_req": split(dut.o_bank_req.value.to_unsigned(), N_BANK, XREQ_W),
            "credit": dut.o_bank_rsp_credit.value.to_unsigned(),
        }

    def drive(self, inputs):
        dut = self.dut
        dut.i_req_valid.value = inputs["req_valid"]
        dut.i_req_bank.value = inputs["req_bank"]
        dut.i_req.value = inputs["req"]
        dut.i_rsp_ready.value = inputs["rsp_ready"]
        dut.i_bank_req_ready.value = inputs["bank_ready"]
        dut.i_bank_rsp_room.value = inputs["room"]
        dut.i_bank_rsp_valid.value = inputs["bank_rsp_valid"]
        dut.i_bank_rsp.value = inputs["bank_rsp"]

    def drive_idle(self):
        self.drive(
            {
                "req_valid": 0,
                "req_bank": 0,
                "req": 0,
                "rsp_ready": 0,
                "bank_ready": 0,
                "room": 0,
                "bank_rsp_valid": 0,
                "bank_rsp": 0,
            }
        )

    async def start(self, reset_cycles=4):
        cocotb.start_soon(Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start())
        self.dut.i_rst_n.value = 0
        self.drive_idle()
        await self.reset(reset_cycles)

    async def reset(self, cycles):
        """Hold reset, checking that every output stays quiet meanwhile."""
        self.dut.i_rst_n.value = 0
        self.drive_idle()
        # Outputs are defined once a clock edge has seen reset.
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
            self.check_quiet()
            self.drive_idle()
        self.model.reset()
        self.dut.i_rst_n.value = 1

    def check_quiet(self):
        out = self.sample()
        loud = out["req_ready"] or out["grant"] or out["credit"]
        loud = loud or any(out["rsp_valid"]) or any(out["bank_valid"])
        if loud:
            self.model.fail(self.cycle, "an output is active during reset")

    async def run(self, phase, force_ready=None):
        for _ in range(phase.cycles):
            await self.tick(phase, force_ready)

    async def tick(self, phase, force_ready=None):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self.drive(self.model.step(self.cycle, phase, self.sample(), force_ready))

    async def drain(self):
        phase = Phase(cycles=1, issue=0.0)
        for _ in range(DRAIN_LIMIT):
            if self.model.idle():
                break
            await self.tick(phase)
        else:
            self.model.fail(self.cycle, "traffic did not drain")
        # Credits come back with the last beats
        await self.tick(phase)
        for bank in range(N_BANK):
            for dst in range(N_CU):
                if self.model.credits[bank][dst] != 6:
                    self.model.fail(
                        self.cycle,
                        f"bank {bank} tile {dst} ends with {self.model.credits[bank][dst]} credits",
                    )

    def finish(self):
        stats = self.model.stats
        self.dut._log.info(
            "requests %d, request beats %d, response beats %d, bank busy %.2f per bank-cycle",
            stats["req"],
            stats["req_beats"],
            stats["rsp_beats"],
            stats["bank_busy"] / max(1, N_BANK * stats["cycles"]),
        )
        assert not self.model.errors, f"{len(self.model.errors)} errors, first: {self.model.errors[0]}"


def single_load(model, src, bank, tag):
    laddr = (tag << 8) | 0x10
    laddr ^= bank_of(laddr) ^ bank
    beat = {
        "warp": src,
        "tag": tag,
        "op": OP_LOAD,
        "laddr": laddr,
        "sectors": 0xF,
        "last": 1,
        "data": (model.next_seq() << 4) | src,
    }
    model.tiles[src].plan.append(ReqBeat(bank, pack(XREQ_FIELDS, beat), True, True))


def two_beat_store(model, src, bank, tag, gap):
    laddr = (tag << 8) | 0x20
    laddr ^= bank_of(laddr) ^ bank
    for half in (0, 1):
        beat = {
            "warp": src,
            "tag": tag,
            "op": OP_STORE,
            "laddr": laddr,
            "sectors": 0xF,
            "half": half,
            "last": half,
            "be": (1 << 64) - 1,
            "data": (model.next_seq() << 4) | src,
        }
        model.tiles[src].plan.append(
            ReqBeat(bank, pack(XREQ_FIELDS, beat), half == 0, half == 1, gap if half else 0)
        )


def first_takes(model, bank):
    return [src for _, take_bank, src, first in model.takes if take_bank == bank and first]


@cocotb.test()
async def random_traffic(dut):
    """Random traffic from four tiles to four banks through changing pressure."""
    bench = Bench(dut, seed_of(11))
    await bench.start()
    phases = [
        Phase(cycles=1500, issue=0.9),
        Phase(cycles=1500, issue=0.6, bank_ready=0.5, room=0.8, rsp_ready=0.5, bank_send=0.7),
        Phase(cycles=1500, issue=0.8, hot_bank=2, hot_share=0.8, gap=0.4, room=0.9),
        Phase(cycles=1500, issue=0.7, rsp_ready=0.15, bank_send=1.0),
        Phase(cycles=1500, issue=0.8, bank_ready=0.2, room=0.6, gap=0.3),
        Phase(cycles=1500, issue=0.5, stuck_room=((1, 0), (1, 3)), bank_ready=0.8),
        Phase(cycles=1500, issue=1.0, rsp_ready=0.9, bank_send=0.9),
    ]
    for phase in phases:
        await bench.run(phase)
    await bench.drain()
    bench.finish()


@cocotb.test()
async def aged_source_served(dut):
    """A head that waited past the age limit goes ahead of the round-robin pointer."""
    bench = Bench(dut, seed_of(12))
    model = bench.model
    await bench.start()
    quiet = Phase(cycles=1, issue=0.0)
    bank = 0

    # Source 1 is served first, so the pointer moves to source 2
    single_load(model, 1, bank, 1)
    for _ in range(3):
        await bench.tick(quiet, force_ready=0)

    # Source 0 waits well past the limit behind a stalled bank
    single_load(model, 0, bank, 2)
    for _ in range(XBAR_AGE_LIMIT + 6):
        await bench.tick(quiet, force_ready=0)
    single_load(model, 2, bank, 3)
    for _ in range(3):
        await bench.tick(quiet, force_ready=0)
    await bench.run(Phase(cycles=20, issue=0.0))
    order = first_takes(model, bank)
    assert order == [1, 0, 2], f"aged source not served first: {order}"

    # Without aging the pointer decides: source 0 is served first, pointer at 1
    model.takes.clear()
    single_load(model, 0, bank, 4)
    for _ in range(3):
        await bench.tick(quiet, force_ready=0)
    single_load(model, 3, bank, 5)
    single_load(model, 1, bank, 6)
    for _ in range(4):
        await bench.tick(quiet, force_ready=0)
    await bench.run(Phase(cycles=20, issue=0.0))
    order = first_takes(model, bank)
    assert order == [0, 1, 3], f"round robin order broken: {order}"
    await bench.drain()
    bench.finish()


@cocotb.test()
async def store_lock_across_gap(dut):
    """The two beats of a store reach the bank back to back although the tile pauses."""
    bench = Bench(dut, seed_of(13))
    model = bench.model
    await bench.start()
    quiet = Phase(cycles=1, issue=0.0)
    bank = 3
    two_beat_store(model, 2, bank, 7, gap=XBAR_AGE_LIMIT + 4)
    for _ in range(3):
        await bench.tick(quiet)
    for src in (0, 1, 3):
        single_load(model, src, bank, 8 + src)
    await bench.run(Phase(cycles=XBAR_AGE_LIMIT + 30, issue=0.0))
    beats = [(src, first) for _, take_bank, src, first in model.takes if take_bank == bank]
    assert beats[:2] == [(2, True), (2, False)], f"store split at the bank: {beats}"
    assert sorted(src for src, _ in beats[2:]) == [0, 1, 3], f"loads lost: {beats}"
    await bench.drain()
    bench.finish()


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-traffic empties every queue, and a request in the first cycle gets through."""
    bench = Bench(dut, seed_of(14))
    model = bench.model
    await bench.start()
    busy = Phase(cycles=700, issue=0.9, bank_ready=0.4, rsp_ready=0.3, gap=0.3)
    for round_idx in range(3):
        await bench.run(busy)
        await bench.reset(2 + round_idx)
        single_load(model, round_idx, round_idx + 1, 0x40 + round_idx)
        await bench.run(Phase(cycles=1, issue=0.0))
        await bench.run(busy)
    await bench.drain()
    bench.finish()



@cocotb.test()
async def reset_one_cycle_under_traffic(dut):
    """A reset of one cycle in mid-traffic empties every queue as a longer one does."""
    bench = Bench(dut, seed_of(16))
    model = bench.model
    await bench.start()
    busy = Phase(cycles=500, issue=0.9, bank_ready=0.4, rsp_ready=0.3, gap=0.3)
    for round_idx in range(4):
        await bench.run(busy)
        # rst_n low at one rising edge
        await bench.reset(0)
        single_load(model, round_idx, (round_idx + 2) % N_BANK, 0x50 + round_idx)
        await bench.run(Phase(cycles=1, issue=0.0))
    await bench.run(busy)
    await bench.drain()
    bench.finish()

@cocotb.test()
async def full_rate(dut):
    """Every bank and port always ready, tiles issuing every cycle without gaps."""
    bench = Bench(dut, seed_of(15))
    await bench.start()
    await bench.run(Phase(cycles=2000, issue=1.0, gap=0.0))
    await bench.drain()
    bench.finish()

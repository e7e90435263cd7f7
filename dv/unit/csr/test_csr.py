"""Unit tests of the APB register block."""

import logging
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from csr_model import (BY_NAME, CAUSE_DRAM_READ, CAUSE_DRAM_WB, CAUSE_HOST_READ, CAUSE_HOST_WRITE,
                       CAUSE_MALFORMED, CAUSE_NONE, CAUSES, CNT_ATOMIC, CNT_CU, CNT_CYCLES,
                       CNT_DRAM_R, CNT_DRAM_W, COUNTER_BASE, COUNTERS, CTRL_CLEAR,
                       CTRL_FREEZE, ID_VALUE, N_BANK, N_COUNTER, N_CU, N_DRAM, REGS, RO, RW_LOCKED, STATUS_BITS,
                       UNMAPPED, W1C, WIN_ENABLE, WORD_MASK, CsrModel, ErrEvent, Sample, strobe_mask)

ROOT = Path(__file__).resolve().parents[3]
N_ERR_SRC = N_CU + N_BANK + 1
SYS_SRC = N_CU + N_BANK
ADDR_W = 40
PERIOD_PS = 3125
PERIOD_HIGH_PS = 1563


def offset(name):
    return BY_NAME[name].offset


def counter_offset(index, high=False):
    return COUNTER_BASE + 8 * index + (4 if high else 0)


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, count, width):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


class Harness:
    """Clock, reset, input drivers and a scoreboard that steps CsrModel every edge."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CsrModel()
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, seednum=seed)
        logging.getLogger("cocotb.apb_host.apb").setLevel(logging.WARNING)

        # Stimulus knobs
        self.window_idle = 1
        self.count_rate = 0.0
        self.error_rate = 0.0
        self.release_rate = 0.0
        self.status_rate = 0.0
        self.next_errors = None
        self.counting = True
        # Set when a test drives the release wait inputs itself
        self.own_release = False

        # Our own tallies of what was driven
        self.tally = [0] * N_COUNTER
        self.release_seen = 0
        self.edges = 0
        self.setup_edges = []

        # Scoreboard
        self.checked = 0
        self.mismatches = []
        self.checking = False

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps", period_high=PERIOD_HIGH_PS).start(start_high=False))
        dut.rst_n.value = 0
        for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb",
                     "apb_pprot", "tile_err_valid", "tile_err_cause", "tile_err_addr",
                     "bank_err_valid", "bank_err_cause", "bank_err_addr", "sys_err_valid",
                     "sys_err_cause", "sys_err_addr", "generation", "sweep_active", "advance_wait",
                     "cu_rsp_valid", "dram_r_beat", "dram_w_beat", "atomic_done", "release_valid",
                     "release_wait", "assert_off"):
            getattr(dut, name).value = 0
        dut.window_idle.value = 1
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._monitor())
        await self.reset()

    async def reset(self, cycles=4):
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.checking = True
        await RisingEdge(self.dut.clk)

    # Inputs change only just after a rising edge, so the falling edge sees
    # what the next rising edge will sample.
    async def _drive(self):
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk)
            dut.window_idle.value = self.window_idle

            events = [ErrEvent() for _ in range(N_ERR_SRC)]
            if self.next_errors is not None:
                for source, cause, addr in self.next_errors:
                    events[source] = ErrEvent(True, cause, addr)
                self.next_errors = None
            elif self.error_rate and rng.random() < self.error_rate:
                for source in range(N_ERR_SRC):
                    if rng.random() < 0.3:
                        events[source] = ErrEvent(True, rng.choice(CAUSES), rng.getrandbits(ADDR_W))
            tiles = events[:N_CU]
            banks = events[N_CU:N_CU + N_BANK]
            system = events[SYS_SRC]
            dut.tile_err_valid.value = pack([event.valid for event in tiles], 1)
            dut.tile_err_cause.value = pack([event.cause for event in tiles], 3)
            dut.tile_err_addr.value = pack([event.addr for event in tiles], ADDR_W)
            dut.bank_err_valid.value = pack([event.valid for event in banks], 1)
            dut.bank_err_cause.value = pack([event.cause for event in banks], 3)
            dut.bank_err_addr.value = pack([event.addr for event in banks], ADDR_W)
            dut.sys_err_valid.value = int(system.valid)
            dut.sys_err_cause.value = system.cause
            dut.sys_err_addr.value = system.addr

            rate = self.count_rate if self.counting else 0.0
            pulses = [int(rng.random() < rate) for _ in range(N_COUNTER - 1)]
            for index, pulse in enumerate(pulses):
                self.tally[index + 1] += pulse
            cu = pulses[CNT_CU - 1:CNT_CU - 1 + N_CU]
            dram_r = pulses[CNT_DRAM_R - 1:CNT_DRAM_R - 1 + N_DRAM]
            dram_w = pulses[CNT_DRAM_W - 1:CNT_DRAM_W - 1 + N_DRAM]
            atomic = pulses[CNT_ATOMIC - 1:CNT_ATOMIC - 1 + N_BANK]
            dut.cu_rsp_valid.value = pack(cu, 1)
            dut.dram_r_beat.value = pack(dram_r, 1)
            dut.dram_w_beat.value = pack(dram_w, 1)
            dut.atomic_done.value = pack(atomic, 1)

            if not self.own_release:
                valid = [int(self.counting and rng.random() < self.release_rate) for _ in range(N_CU)]
                waits = [rng.getrandbits(rng.choice((4, 8, 16))) for _ in range(N_CU)]
                for cu_valid, wait in zip(valid, waits):
                    if cu_valid:
                        self.release_seen = max(self.release_seen, wait)
                dut.release_valid.value = pack(valid, 1)
                dut.release_wait.value = pack(waits, 16)

            if self.status_rate and rng.random() < self.status_rate:
                dut.generation.value = rng.getrandbits(4)
                dut.sweep_active.value = rng.getrandbits(N_BANK)
                dut.advance_wait.value = rng.getrandbits(1)

    def _sample(self):
        dut = self.dut
        errors = []
        tile_valid = unpack(dut.tile_err_valid.value.to_unsigned(), N_CU, 1)
        tile_cause = unpack(dut.tile_err_cause.value.to_unsigned(), N_CU, 3)
        tile_addr = unpack(dut.tile_err_addr.value.to_unsigned(), N_CU, ADDR_W)
        bank_valid = unpack(dut.bank_err_valid.value.to_unsigned(), N_BANK, 1)
        bank_cause = unpack(dut.bank_err_cause.value.to_unsigned(), N_BANK, 3)
        bank_addr = unpack(dut.bank_err_addr.value.to_unsigned(), N_BANK, ADDR_W)
        for valid, cause, addr in zip(tile_valid + bank_valid, tile_cause + bank_cause,
                                      tile_addr + bank_addr):
            errors.append(ErrEvent(bool(valid), cause, addr))
        errors.append(ErrEvent(bool(int(dut.sys_err_valid.value)), dut.sys_err_cause.value.to_unsigned(),
                               dut.sys_err_addr.value.to_unsigned()))
        count_events = ([1] + unpack(dut.cu_rsp_valid.value.to_unsigned(), N_CU, 1)
                        + unpack(dut.dram_r_beat.value.to_unsigned(), N_DRAM, 1)
                        + unpack(dut.dram_w_beat.value.to_unsigned(), N_DRAM, 1)
                        + unpack(dut.atomic_done.value.to_unsigned(), N_BANK, 1))
        release = list(zip(unpack(dut.release_valid.value.to_unsigned(), N_CU, 1),
                           unpack(dut.release_wait.value.to_unsigned(), N_CU, 16)))
        return Sample(
            rst_n=int(dut.rst_n.value),
            psel=int(dut.apb_psel.value),
            penable=int(dut.apb_penable.value),
            pwrite=int(dut.apb_pwrite.value),
            paddr=dut.apb_paddr.value.to_unsigned(),
            pwdata=dut.apb_pwdata.value.to_unsigned(),
            pstrb=dut.apb_pstrb.value.to_unsigned(),
            window_idle=int(dut.window_idle.value),
            errors=errors,
            generation=dut.generation.value.to_unsigned(),
            sweep_active=dut.sweep_active.value.to_unsigned(),
            advance_wait=int(dut.advance_wait.value),
            count_events=count_events,
            release=release,
        )

    def _expect(self, what, seen, wanted):
        if seen != wanted:
            message = f"edge {self.edges}: {what} is {seen:#x}, expected {wanted:#x}"
            self.mismatches.append(message)
            self.dut._log.error(message)

    async def _monitor(self):
        dut = self.dut
        model = self.model
        while True:
            await FallingEdge(dut.clk)
            sample = self._sample()
            if self.checking:
                if model.in_reset:
                    self._expect("PREADY in reset", int(dut.apb_pready.value), 0)
                else:
                    self._expect("window base", dut.window_base.value.to_unsigned(), model.base)
                    self._expect("window limit", dut.window_limit.value.to_unsigned(), model.limit)
                    self._expect("window enable", int(dut.window_enable.value), model.enable)
                    self._expect("window hold", int(dut.window_hold.value), model.hold)
                    self._expect("irq", int(dut.irq.value), model.irq)
                    if sample.psel and sample.penable:
                        self._expect("PREADY", int(dut.apb_pready.value), model.pready)
                        if model.pready:
                            self._expect(f"PSLVERR at {sample.paddr:#05x}", int(dut.apb_pslverr.value),
                                         model.pslverr)
                            self._expect(f"PRDATA at {sample.paddr:#05x}", dut.apb_prdata.value.to_unsigned(),
                                         model.prdata)
                            self.checked += 1
            if sample.rst_n and sample.psel and not sample.penable:
                self.setup_edges.append(self.edges + 1)
            model.step(sample)
            self.edges += 1

    # Bus access; the next access is predicted once the model has seen this one end

    async def read(self, address):
        refused = self.model.refused(address, False)
        data = await self.apb.read(address, error_expected=refused)
        await self.settle()
        return int.from_bytes(data, "little")

    async def write(self, address, value, strb=0xF):
        refused = self.model.refused(address, True)
        await self.apb.write(address, value & WORD_MASK, strb=strb, error_expected=refused)
        await self.settle()
        return refused

    async def settle(self):
        """Past the edge that ends the access, to where its effects can be read."""
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def read_counter(self, index):
        low = await self.read(counter_offset(index))
        high = await self.read(counter_offset(index, high=True))
        return (high << 32) | low

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def quiet(self, cycles=8):
        """Stop every event source and let the pipelines drain."""
        self.count_rate = 0.0
        self.error_rate = 0.0
        self.release_rate = 0.0
        self.status_rate = 0.0
        await self.cycles(cycles)

    def finish(self):
        assert not self.mismatches, f"{len(self.mismatches)} mismatches, first: {self.mismatches[0]}"
        assert self.checked > 0, "no APB access was checked"


async def setup(dut, seed):
    harness = Harness(dut, seed)
    await harness.start()
    return harness


def parse_header():
    text = (ROOT / "sw" / "rl_regs.h").read_text()
    defines = {}
    for name, value in re.findall(r"#define\s+(RL_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", text):
        defines[name] = int(value, 0)
    macros = {}
    for name, base, step in re.findall(r"#define\s+(RL_\w+)\(\w+\)\s+\((0x[0-9A-Fa-f]+)u \+ (\d+)u \*", text):
        macros[name] = (int(base, 0), int(step))
    return defines, macros


# Reset values and the software header


@cocotb.test()
async def test_reset_values(dut):
    harness = await setup(dut, 1)
    for reg in REGS:
        value = await harness.read(reg.offset)
        if reg.name == "CYCLES_LO":
            assert 0 < value < harness.edges, f"cycle count {value} after {harness.edges} edges"
        else:
            assert value == reg.reset, f"{reg.name} reads {value:#x} after reset, expected {reg.reset:#x}"
    assert int(dut.irq.value) == 0
    assert int(dut.window_enable.value) == 0 and int(dut.window_hold.value) == 0
    harness.finish()


@cocotb.test()
async def test_header_matches_map(dut):
    harness = await setup(dut, 2)
    defines, macros = parse_header()
    plain = {name: reg.offset for name, reg in BY_NAME.items() if not name.endswith(("_LO", "_HI"))
             or name.startswith(("WIN_", "ERR_"))}
    plain.pop("RELEASE_WAIT_MAX")
    for name, address in plain.items():
        assert defines.get(f"RL_{name}") == address, f"RL_{name} in the header differs from the map"
    assert defines["RL_RELEASE_WAIT_MAX"] == offset("RELEASE_WAIT_MAX")
    assert defines["RL_ID_VALUE"] == ID_VALUE
    assert defines["RL_CNT_CYCLES"] == counter_offset(CNT_CYCLES)
    assert defines["RL_CNT_HI"] == 4
    for macro, first in (("RL_CNT_CU_BEATS", CNT_CU), ("RL_CNT_DRAM_R_BEATS", CNT_DRAM_R),
                         ("RL_CNT_DRAM_W_BEATS", CNT_DRAM_W), ("RL_CNT_ATOMICS", CNT_ATOMIC)):
        assert macros[macro] == (counter_offset(first), 8), f"{macro} differs from the map"
    status = {"RL_ERR_MALFORMED": CAUSE_MALFORMED, "RL_ERR_DRAM_READ": CAUSE_DRAM_READ,
              "RL_ERR_DRAM_WB": CAUSE_DRAM_WB, "RL_ERR_HOST_READ": CAUSE_HOST_READ,
              "RL_ERR_HOST_WRITE": CAUSE_HOST_WRITE}
    for name, cause in status.items():
        assert defines[name] == 1 << cause
    assert defines["RL_ERR_ALL"] == STATUS_BITS
    assert defines["RL_CNT_CTRL_CLEAR"] == CTRL_CLEAR and defines["RL_CNT_CTRL_FREEZE"] == CTRL_FREEZE
    assert defines["RL_WIN_CTRL_ENABLE"] == WIN_ENABLE
    await harness.read(offset("ID"))
    harness.finish()


# Access types


@cocotb.test()
async def test_access_types(dut):
    harness = await setup(dut, 3)
    rng = harness.rng
    harness.status_rate = 0.05

    # Every register, random data and strobes, with errors set so W1C has bits to clear
    for _ in range(6):
        harness.next_errors = [(rng.randrange(N_ERR_SRC), cause, rng.getrandbits(ADDR_W)) for cause in CAUSES]
        await harness.cycles(4)
        for reg in rng.sample(REGS, len(REGS)):
            enabled = int(dut.window_enable.value)
            before = await harness.read(reg.offset)
            value = rng.getrandbits(32)
            strb = rng.randrange(16)
            refused = await harness.write(reg.offset, value, strb)
            after = await harness.read(reg.offset)
            mask = strobe_mask(strb)
            locked = reg.access == RW_LOCKED and enabled
            assert refused == (reg.access == RO or locked), f"{reg.name} write refused={refused}"
            if locked:
                assert after == before, f"refused write changed {reg.name}"
            elif reg.name in ("IRQ_ENABLE", "WIN_BASE_LO", "WIN_BASE_HI", "WIN_LIMIT_LO", "WIN_LIMIT_HI",
                              "WIN_CTRL"):
                assert after == ((before & ~mask) | (value & mask)) & reg.mask, f"{reg.name} partial write"
            elif reg.access == W1C:
                assert after == before & ~(value & mask), "status bits after a write-one-to-clear"
            elif reg.name == "CNT_CTRL":
                assert after == ((before & ~mask) | (value & mask)) & CTRL_FREEZE
            elif reg.name in ("ID", "ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI"):
                assert after == before, f"refused write changed {reg.name}"
        await harness.write(offset("WIN_CTRL"), 0)

    # PPROT is ignored
    dut.apb_pprot.value = 7
    await harness.write(offset("IRQ_ENABLE"), STATUS_BITS)
    assert await harness.read(offset("IRQ_ENABLE")) == STATUS_BITS
    harness.finish()


@cocotb.test()
async def test_unmapped(dut):
    harness = await setup(dut, 4)
    rng = harness.rng
    edges = [0x001, 0x002, 0x004, 0x00C, 0x044, 0x07C, 0x084, 0x0FC, 0x101, 0x106,
             counter_offset(N_COUNTER), counter_offset(N_COUNTER, True), 0x16C, 0x174, 0xFFC, 0xFFF]
    addresses = edges + rng.sample(UNMAPPED, 150)
    for reg in REGS:
        if reg.access != RO:
            await harness.write(reg.offset, rng.getrandbits(32))
    await harness.write(offset("WIN_CTRL"), 0)
    before = {reg.name: await harness.read(reg.offset) for reg in REGS if not reg.name.startswith("CYCLES")}
    for address in addresses:
        assert harness.model.refused(address, True) and harness.model.refused(address, False)
        await harness.write(address, rng.getrandbits(32), rng.randrange(16))
        assert await harness.read(address) == 0, f"unmapped read of {address:#05x} returned data"
    after = {reg.name: await harness.read(reg.offset) for reg in REGS if not reg.name.startswith("CYCLES")}
    changed = [name for name in before if before[name] != after[name]]
    assert not changed, f"unmapped writes changed {changed}"
    harness.finish()


# Host window


@cocotb.test()
async def test_window_refused_while_enabled(dut):
    harness = await setup(dut, 5)
    rng = harness.rng
    base = rng.getrandbits(ADDR_W) & ~0x7F
    limit = rng.getrandbits(ADDR_W) | 0x7F
    await harness.write(offset("WIN_BASE_LO"), base)
    await harness.write(offset("WIN_BASE_HI"), base >> 32)
    await harness.write(offset("WIN_LIMIT_LO"), limit)
    await harness.write(offset("WIN_LIMIT_HI"), limit >> 32)
    assert dut.window_base.value.to_unsigned() == base >> 7
    assert dut.window_limit.value.to_unsigned() == limit >> 7
    await harness.write(offset("WIN_CTRL"), WIN_ENABLE)
    assert int(dut.window_enable.value) == 1

    for name in ("WIN_BASE_LO", "WIN_BASE_HI", "WIN_LIMIT_LO", "WIN_LIMIT_HI"):
        for strb in (0xF, 0x1, 0x0):
            assert await harness.write(offset(name), rng.getrandbits(32), strb), f"{name} write accepted"
    assert dut.window_base.value.to_unsigned() == base >> 7
    assert dut.window_limit.value.to_unsigned() == limit >> 7
    assert await harness.read(offset("WIN_BASE_LO")) == base & 0xFFFF_FF80
    assert await harness.read(offset("WIN_LIMIT_HI")) == limit >> 32

    await harness.write(offset("WIN_CTRL"), 0)
    assert not await harness.write(offset("WIN_BASE_HI"), 0x5A)
    assert await harness.read(offset("WIN_BASE_HI")) == 0x5A
    harness.finish()


async def held_write(harness, value, strb, idle_after):
    """Write WIN_CTRL with window_idle low for idle_after access cycles; returns the access cycles."""
    dut = harness.dut
    if idle_after is not None:
        harness.window_idle = 0
    await RisingEdge(dut.clk)
    harness.apb.write_nowait(offset("WIN_CTRL"), value, strb=strb)
    access = 0
    idle_seen = None
    while True:
        await FallingEdge(dut.clk)
        if not (int(dut.apb_psel.value) and int(dut.apb_penable.value)):
            continue
        access += 1
        ready = int(dut.apb_pready.value)
        hold = int(dut.window_hold.value)
        if strb & 1:
            assert hold, f"window hold low in access cycle {access}"
        else:
            assert not hold, "window hold raised for a write without PSTRB[0]"
        if idle_seen is not None:
            assert ready, "PREADY still low the cycle after the window went idle"
        elif strb & 1:
            assert not ready, f"PREADY high in access cycle {access} before the window went idle"
        if ready:
            break
        if int(dut.window_idle.value) and hold:
            idle_seen = access
        # Set here so that the driver applies it just after the next edge
        if idle_after is not None and access == idle_after:
            harness.window_idle = 1
    await harness.apb.wait()
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    assert not int(dut.window_hold.value), "window hold still high after the write"
    return access


@cocotb.test()
async def test_window_enable_held(dut):
    harness = await setup(dut, 6)
    rng = harness.rng

    # Idle from the start: two access cycles
    assert await held_write(harness, WIN_ENABLE, 0xF, None) == 2
    assert int(dut.window_enable.value) == 1

    # Outstanding window traffic holds the write, both ways
    for value in (0, WIN_ENABLE, WIN_ENABLE, 0):
        wait = rng.randint(1, 40)
        cycles = await held_write(harness, value, 0xF, wait)
        assert cycles == wait + 2, f"held write took {cycles} access cycles for {wait} busy cycles"
        assert int(dut.window_enable.value) == value

    # No strobe on byte 0: nothing to change, no hold
    harness.window_idle = 0
    assert await held_write(harness, WIN_ENABLE, 0xE, None) == 1
    assert int(dut.window_enable.value) == 0
    harness.window_idle = 1

    # The window stays frozen while enabled
    await harness.write(offset("WIN_CTRL"), WIN_ENABLE)
    assert await harness.write(offset("WIN_LIMIT_LO"), 0xFFFF_FF80)
    harness.finish()


# Error log and interrupt


@cocotb.test()
async def test_error_capture(dut):
    harness = await setup(dut, 7)
    rng = harness.rng

    # One cycle, several sources: every cause is logged, tile 2 comes first
    harness.next_errors = [(N_CU + 1, CAUSE_DRAM_WB, 0x12_3456_7880),
                           (SYS_SRC, CAUSE_HOST_WRITE, 0xFF_0000_0040),
                           (2, CAUSE_MALFORMED, 0xAB_CDEF_0100),
                           (3, CAUSE_MALFORMED, 0x11_1111_1100)]
    await harness.cycles(4)
    status = (1 << CAUSE_DRAM_WB) | (1 << CAUSE_HOST_WRITE) | (1 << CAUSE_MALFORMED)
    assert await harness.read(offset("ERR_STATUS")) == status
    assert await harness.read(offset("ERR_CAUSE")) == CAUSE_MALFORMED
    assert await harness.read(offset("ERR_ADDR_LO")) == 0xCDEF_0100
    assert await harness.read(offset("ERR_ADDR_HI")) == 0xAB

    # Later errors add bits but keep the first
    harness.next_errors = [(0, CAUSE_DRAM_READ, 0x22_0000_0000)]
    await harness.cycles(4)
    assert await harness.read(offset("ERR_STATUS")) == status | (1 << CAUSE_DRAM_READ)
    assert await harness.read(offset("ERR_ADDR_HI")) == 0xAB

    # Clearing part of the status keeps the capture, clearing the rest drops it
    await harness.write(offset("ERR_STATUS"), 1 << CAUSE_MALFORMED)
    assert await harness.read(offset("ERR_CAUSE")) == CAUSE_MALFORMED
    await harness.write(offset("ERR_STATUS"), STATUS_BITS, strb=0x2)
    assert await harness.read(offset("ERR_STATUS")) != 0
    await harness.write(offset("ERR_STATUS"), WORD_MASK)
    assert await harness.read(offset("ERR_STATUS")) == 0
    assert await harness.read(offset("ERR_CAUSE")) == CAUSE_NONE
    assert await harness.read(offset("ERR_ADDR_LO")) == 0

    # A new error in the cycle the last bit is cleared starts a new capture
    await harness.write(offset("ERR_STATUS"), 0)
    harness.next_errors = [(N_CU, CAUSE_DRAM_READ, 0x01_0000_0080)]
    await harness.cycles(4)
    await raw_write_with_error(harness, offset("ERR_STATUS"), WORD_MASK,
                               [(N_CU + 3, CAUSE_HOST_READ, 0x33_4444_5500)])
    assert await harness.read(offset("ERR_STATUS")) == 1 << CAUSE_HOST_READ
    assert await harness.read(offset("ERR_CAUSE")) == CAUSE_HOST_READ
    assert await harness.read(offset("ERR_ADDR_LO")) == 0x4444_5500

    # Random events against random clears, checked by the scoreboard
    harness.error_rate = 0.1
    for _ in range(150):
        pick = rng.random()
        if pick < 0.3:
            await harness.write(offset("ERR_STATUS"), rng.getrandbits(32), rng.randrange(16))
        else:
            await harness.read(rng.choice([offset(name) for name in
                                           ("ERR_STATUS", "ERR_CAUSE", "ERR_ADDR_LO", "ERR_ADDR_HI")]))
    await harness.quiet()
    harness.finish()


async def raw_write_with_error(harness, address, value, events):
    """One APB write driven here, with error events presented in its setup cycle."""
    dut = harness.dut
    await RisingEdge(dut.clk)
    harness.next_errors = events
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = address
    dut.apb_pwdata.value = value
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    while True:
        await FallingEdge(dut.clk)
        if int(dut.apb_pready.value):
            assert not int(dut.apb_pslverr.value)
            break
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    await harness.cycles(4)


@cocotb.test()
async def test_interrupt(dut):
    harness = await setup(dut, 8)
    rng = harness.rng

    # A cause that is not enabled leaves the interrupt low
    await harness.write(offset("IRQ_ENABLE"), 1 << CAUSE_DRAM_READ)
    harness.next_errors = [(1, CAUSE_MALFORMED, 0x100)]
    await harness.cycles(6)
    assert not int(dut.irq.value)

    # An enabled cause raises it, enabling a logged cause raises it too
    harness.next_errors = [(N_CU + 2, CAUSE_DRAM_READ, 0x200)]
    await harness.cycles(6)
    assert int(dut.irq.value)
    await harness.write(offset("ERR_STATUS"), 1 << CAUSE_DRAM_READ)
    await harness.cycles(2)
    assert not int(dut.irq.value)
    await harness.write(offset("IRQ_ENABLE"), 1 << CAUSE_MALFORMED)
    await harness.cycles(2)
    assert int(dut.irq.value)
    await harness.write(offset("IRQ_ENABLE"), 0)
    await harness.cycles(2)
    assert not int(dut.irq.value)

    # Random enables, events and clears, cycle by cycle against the model
    harness.error_rate = 0.05
    for _ in range(100):
        name = rng.choice(("IRQ_ENABLE", "ERR_STATUS", "ERR_STATUS"))
        await harness.write(offset(name), rng.getrandbits(32), rng.randrange(16))
        await harness.cycles(rng.randrange(6))
    await harness.quiet()
    harness.finish()


# Counters


@cocotb.test()
async def test_counter_coherent_read(dut):
    harness = await setup(dut, 9)
    rng = harness.rng
    model = harness.model

    # Start two counters just short of a low-word wrap, then read across it
    harness.count_rate = 0.9
    targets = {CNT_CYCLES: 0x0000_0007, CNT_CU + 1: 0x1234_5677}
    for index, high in targets.items():
        # The preload is a jump the counter's own step check would flag
        await RisingEdge(dut.clk)
        dut.assert_off.value = 1
        await RisingEdge(dut.clk)
        low = WORD_MASK - 60
        counter = dut.u_csr.g_counter[index].u_counter
        counter.low_r.value = low
        counter.high_r.value = high
        model.counters[index] = (high << 32) | low
        await harness.cycles(2)
        dut.assert_off.value = 0

        previous = 0
        wrapped = False
        for _ in range(40):
            value = await harness.read_counter(index)
            assert value >= previous, f"{COUNTERS[index]} went back from {previous:#x} to {value:#x}"
            assert value >> 32 in (high, high + 1), f"{COUNTERS[index]} read {value:#x}"
            wrapped |= value >> 32 == high + 1
            previous = value
        assert wrapped, f"{COUNTERS[index]} did not wrap its low word during the test"
        assert previous >> 32 == high + 1 and previous & WORD_MASK < 1000

    # A high-word read returns the word latched by the last low-word read
    cycles_low = await harness.read(counter_offset(CNT_CYCLES))
    await harness.cycles(rng.randrange(1, 20))
    assert await harness.read(counter_offset(CNT_CU + 3, high=True)) == targets[CNT_CYCLES] + 1
    assert cycles_low != 0
    await harness.quiet()
    harness.finish()


@cocotb.test()
async def test_counter_clear_freeze(dut):
    harness = await setup(dut, 10)
    rng = harness.rng
    harness.count_rate = 0.5
    harness.release_rate = 0.3
    await harness.cycles(200)

    # Frozen counters do not move
    await harness.write(offset("CNT_CTRL"), CTRL_FREEZE)
    first = [await harness.read_counter(index) for index in range(N_COUNTER)]
    first_wait = await harness.read(offset("RELEASE_WAIT_MAX"))
    await harness.cycles(50)
    second = [await harness.read_counter(index) for index in range(N_COUNTER)]
    assert first == second, "a frozen counter moved"
    assert await harness.read(offset("RELEASE_WAIT_MAX")) == first_wait
    assert await harness.read(offset("CNT_CTRL")) == CTRL_FREEZE

    # Clear while frozen leaves zeros
    await harness.write(offset("CNT_CTRL"), CTRL_CLEAR | CTRL_FREEZE)
    assert await harness.read(offset("CNT_CTRL")) == CTRL_FREEZE
    cleared = [await harness.read_counter(index) for index in range(N_COUNTER)]
    assert cleared == [0] * N_COUNTER, f"counters after clear: {cleared}"
    assert await harness.read(offset("RELEASE_WAIT_MAX")) == 0

    # Running again, then a clear on the run; a clear write without strobe 0 does nothing
    await harness.write(offset("CNT_CTRL"), 0)
    await harness.cycles(100)
    running = await harness.read_counter(CNT_CYCLES)
    assert running > 100
    await harness.write(offset("CNT_CTRL"), CTRL_CLEAR, strb=0xE)
    assert await harness.read_counter(CNT_CYCLES) > running
    await harness.write(offset("CNT_CTRL"), CTRL_CLEAR)
    assert await harness.read_counter(CNT_CYCLES) < 20

    # Random freeze and clear writes among reads, checked by the scoreboard
    for _ in range(80):
        if rng.random() < 0.25:
            await harness.write(offset("CNT_CTRL"), rng.getrandbits(2), rng.randrange(16))
        else:
            await harness.read(counter_offset(rng.randrange(N_COUNTER), rng.random() < 0.5))
        await harness.cycles(rng.randrange(4))
    await harness.quiet()
    harness.finish()


@cocotb.test()
async def test_counters_measured(dut):
    harness = await setup(dut, 11)

    # Counting window opened and closed with freeze, events only inside it
    await harness.write(offset("CNT_CTRL"), CTRL_CLEAR | CTRL_FREEZE)
    await harness.cycles(4)
    harness.tally = [0] * N_COUNTER
    harness.release_seen = 0
    await harness.write(offset("CNT_CTRL"), 0)
    await harness.cycles(4)
    harness.count_rate = 0.4
    harness.release_rate = 0.2
    await harness.cycles(3000)
    await harness.quiet()
    await harness.write(offset("CNT_CTRL"), CTRL_FREEZE)

    for index in range(1, N_COUNTER):
        value = await harness.read_counter(index)
        assert value == harness.tally[index], (
            f"{COUNTERS[index]} counted {value}, the testbench drove {harness.tally[index]}")
    assert sum(harness.tally) > 10000
    assert await harness.read(offset("RELEASE_WAIT_MAX")) == harness.release_seen
    assert harness.release_seen > 0

    # Cycles between two low-word reads equal the clock edges between their setup cycles
    await harness.write(offset("CNT_CTRL"), 0)
    harness.setup_edges.clear()
    first = await harness.read(counter_offset(CNT_CYCLES))
    await harness.cycles(harness.rng.randrange(10, 500))
    second = await harness.read(counter_offset(CNT_CYCLES))
    assert second - first == harness.setup_edges[-1] - harness.setup_edges[0]
    harness.finish()


def present_waits(dut, reports):
    """Drive one cycle of release wait reports, a list of (CU, wait)."""
    valid = [0] * N_CU
    waits = [0] * N_CU
    for cu, wait in reports:
        valid[cu] = 1
        waits[cu] = wait
    dut.release_valid.value = pack(valid, 1)
    dut.release_wait.value = pack(waits, 16)


async def ctrl_write_with_waits(harness, value, before, during, after):
    """One CNT_CTRL write driven here, with release waits reported in the cycle
    before its last access cycle, in that cycle and in the cycle after it."""
    dut = harness.dut
    await RisingEdge(dut.clk)
    present_waits(dut, [])
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = offset("CNT_CTRL")
    dut.apb_pwdata.value = value
    dut.apb_pstrb.value = 0xF
    present_waits(dut, before)
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    present_waits(dut, during)
    await FallingEdge(dut.clk)
    assert int(dut.apb_pready.value), "CNT_CTRL write took more than one access cycle"
    assert not int(dut.apb_pslverr.value)
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    present_waits(dut, after)
    await RisingEdge(dut.clk)
    present_waits(dut, [])
    await harness.cycles(4)


async def waits_for(harness, cycles, reports):
    """Report the same waits in each of a number of cycles, then nothing."""
    for _ in range(cycles):
        await RisingEdge(harness.dut.clk)
        present_waits(harness.dut, reports)
    await RisingEdge(harness.dut.clk)
    present_waits(harness.dut, [])
    await harness.cycles(4)


@cocotb.test()
async def test_freeze_holds_release_wait(dut):
    """FREEZE holds RELEASE_WAIT_MAX like the counters: waits reported from the
    last access cycle of the write that sets it are dropped, those of the cycle
    before are still taken, and dropped waits are not taken when FREEZE clears.
    Expected values follow the Counters rules of the interface specification."""
    harness = await setup(dut, 14)
    harness.own_release = True
    wait_max = offset("RELEASE_WAIT_MAX")
    await harness.write(offset("CNT_CTRL"), CTRL_CLEAR)
    await harness.cycles(4)
    assert await harness.read(wait_max) == 0

    # Running: a wait is taken
    await waits_for(harness, 1, [(1, 100)])
    assert await harness.read(wait_max) == 100

    # Setting FREEZE: the cycle before counts, its own last access cycle does not
    await ctrl_write_with_waits(harness, CTRL_FREEZE, [(0, 300)], [(2, 5000)], [(3, 6000)])
    assert await harness.read(wait_max) == 300
    assert await harness.read(offset("CNT_CTRL")) == CTRL_FREEZE

    # Frozen: larger waits on every tile for a while change nothing, nor do the counters
    cycles_frozen = await harness.read_counter(CNT_CYCLES)
    await waits_for(harness, 40, [(cu, 0xFFFF - cu) for cu in range(N_CU)])
    assert await harness.read(wait_max) == 300
    assert await harness.read_counter(CNT_CYCLES) == cycles_frozen

    # Clearing FREEZE: the cycle before is still frozen, its own last access cycle counts
    await ctrl_write_with_waits(harness, 0, [(3, 7000)], [(1, 400)], [])
    assert await harness.read(wait_max) == 400
    assert await harness.read_counter(CNT_CYCLES) > cycles_frozen

    # Running again: the maximum grows only with larger waits
    await waits_for(harness, 3, [(2, 200)])
    assert await harness.read(wait_max) == 400
    await waits_for(harness, 1, [(0, 450), (3, 449)])
    assert await harness.read(wait_max) == 450

    # FREEZE and CLEAR together: zero, and it stays zero while frozen
    await ctrl_write_with_waits(harness, CTRL_FREEZE | CTRL_CLEAR, [(0, 900)], [(1, 950)], [(2, 990)])
    assert await harness.read(wait_max) == 0
    await waits_for(harness, 10, [(3, 1234)])
    assert await harness.read(wait_max) == 0

    # CLEAR alone loses the waits of its last access cycle and the one before,
    # and takes the one after
    await harness.write(offset("CNT_CTRL"), 0)
    await waits_for(harness, 1, [(1, 600)])
    assert await harness.read(wait_max) == 600
    await ctrl_write_with_waits(harness, CTRL_CLEAR, [(0, 800)], [(2, 850)], [(3, 50)])
    assert await harness.read(wait_max) == 50
    harness.finish()


async def read_cycles_at(dut, settle):
    """One CYCLES low-word read driven here, whose setup cycle begins after
    settle more rising edges. Returns PRDATA."""
    for _ in range(settle):
        await RisingEdge(dut.clk)
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = counter_offset(CNT_CYCLES)
    await RisingEdge(dut.clk)
    dut.apb_penable.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.apb_pready.value), "CYCLES read took more than one access cycle"
    assert not int(dut.apb_pslverr.value)
    value = dut.apb_prdata.value.to_unsigned()
    await RisingEdge(dut.clk)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    return value


async def count_high_edges(dut, counts):
    """Rising edges that sampled rst_n high since it was last sampled low."""
    while True:
        await FallingEdge(dut.clk)
        level = int(dut.rst_n.value)
        await RisingEdge(dut.clk)
        counts[0] = counts[0] + 1 if level else 0


@cocotb.test()
async def test_cycles_from_reset(dut):
    """The first cycle out of reset counts in CYCLES. A read whose setup cycle
    begins after k rising edges that sampled rst_n high returns k - 1 (0 when
    k is 0), as the Counters section of the interface specification states."""
    harness = await setup(dut, 15)
    rng = harness.rng
    high_edges = [0]
    cocotb.start_soon(count_high_edges(dut, high_edges))

    settles = [0, 1, 2, 3, rng.randrange(4, 40), rng.randrange(100, 400)]
    for settle in settles:
        # Reset of a few cycles, released just after an edge
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for _ in range(rng.randrange(1, 6)):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

        first = await read_cycles_at(dut, settle)
        assert first == max(settle - 1, 0), (
            f"CYCLES read {first} with its setup cycle after {settle} edges out of reset")

        # A second read later on, against the edges counted independently
        gap = rng.randrange(0, 30)
        for _ in range(gap):
            await RisingEdge(dut.clk)
        # Counted mid-cycle, so the setup cycle begins one edge later
        await FallingEdge(dut.clk)
        edges = high_edges[0] + 1
        second = await read_cycles_at(dut, 1)
        assert edges == settle + 3 + gap, f"{edges} edges out of reset, the test drove {settle + 3 + gap}"
        assert second == edges - 1, f"CYCLES read {second} with its setup cycle after {edges} edges out of reset"

    assert await harness.read(counter_offset(CNT_CYCLES, high=True)) == 0
    harness.finish()


@cocotb.test()
async def test_status_inputs(dut):
    harness = await setup(dut, 12)
    for generation, sweep, advance in ((0xA, 0x5, 1), (0x3, 0xC, 0), (0xF, 0xF, 1)):
        await RisingEdge(dut.clk)
        dut.generation.value = generation
        dut.sweep_active.value = sweep
        dut.advance_wait.value = advance
        await harness.cycles(2)
        assert await harness.read(offset("GENERATION")) == generation
        assert await harness.read(offset("SCRUB_STATUS")) == sweep | (advance << 8)
    harness.status_rate = 0.5
    for _ in range(40):
        await harness.read(harness.rng.choice((offset("GENERATION"), offset("SCRUB_STATUS"))))
    await harness.quiet()
    harness.finish()


# Interrupt across a reset


@cocotb.test()
async def test_irq_low_in_reset(dut):
    """The first reset edge clears ERR_STATUS and IRQ_ENABLE, and o_irq follows
    them one cycle later, so it is low from the second reset edge on."""
    harness = await setup(dut, 13)
    await harness.write(offset("IRQ_ENABLE"), 1 << CAUSE_MALFORMED)
    harness.next_errors = [(0, CAUSE_MALFORMED, 0x300)]
    await harness.cycles(6)
    assert int(dut.irq.value), "the interrupt did not rise before reset"

    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    levels = []
    for _ in range(6):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        levels.append(int(dut.irq.value))
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        levels.append(int(dut.irq.value))
    assert not any(levels[1:]), f"o_irq after each reset edge and then after reset: {levels}"

    # Still raised by a new enabled error
    await harness.write(offset("IRQ_ENABLE"), 1 << CAUSE_MALFORMED)
    harness.next_errors = [(2, CAUSE_MALFORMED, 0x340)]
    await harness.cycles(6)
    assert int(dut.irq.value)
    await harness.quiet()
    harness.finish()

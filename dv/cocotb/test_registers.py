"""Rillet-L2 register block tests at the top."""

import re
from pathlib import Path

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.apb.constants import ApbProt

from rl_env import N_DRAM, WATCHDOG_CYCLES, Env, fence, line_of, load, store
from rl_types import LINE_BYTES, N_BANK, N_CU, N_WARP, Op, Scope, Sem, bank_of
from test_top import l2_set_mates, lines_from, random_atomic, random_store

ROOT = Path(__file__).resolve().parents[2]

# Register map of the interface specification (Registers)
ID = 0x000
WIN_BASE_LO = 0x010
WIN_BASE_HI = 0x014
WIN_LIMIT_LO = 0x018
WIN_LIMIT_HI = 0x01C
WIN_CTRL = 0x020
GENERATION = 0x024
SCRUB_STATUS = 0x028
ERR_STATUS = 0x030
ERR_CAUSE = 0x034
ERR_ADDR_LO = 0x038
ERR_ADDR_HI = 0x03C
IRQ_ENABLE = 0x040
CNT_CTRL = 0x080
CNT_CYCLES = 0x100
RELEASE_WAIT_MAX = 0x170

ID_VALUE = 0x524C0100
WIN_LO_MASK = 0xFFFFFF80
WIN_HI_MASK = 0xFF
ERR_MASK = 0x3E
CNT_CLEAR = 0x1
CNT_FREEZE = 0x2

CAUSE_MALFORMED = 1
CAUSE_DRAM_READ = 2
CAUSE_DRAM_WB = 3
CAUSE_HOST_READ = 4
CAUSE_HOST_WRITE = 5



def cu_beats(cu):
    return 0x108 + 8 * cu


def dram_r_beats(port):
    return 0x128 + 8 * port


def dram_w_beats(port):
    return 0x138 + 8 * port


def atomics_of(bank):
    return 0x148 + 8 * bank


# Offset to (name, kind, reset value, readable mask). Kinds: RO read-only, RW, WIN (refused
# while the window is enabled), HELD (WIN_CTRL), W1C, CTRL (CNT_CTRL), COUNT (64-bit counter
# word, read-only and live)
REGISTERS = {
    ID: ("ID", "RO", ID_VALUE, 0xFFFFFFFF),
    WIN_BASE_LO: ("WIN_BASE_LO", "WIN", 0, WIN_LO_MASK),
    WIN_BASE_HI: ("WIN_BASE_HI", "WIN", 0, WIN_HI_MASK),
    WIN_LIMIT_LO: ("WIN_LIMIT_LO", "WIN", 0, WIN_LO_MASK),
    WIN_LIMIT_HI: ("WIN_LIMIT_HI", "WIN", 0, WIN_HI_MASK),
    WIN_CTRL: ("WIN_CTRL", "HELD", 0, 0x1),
    GENERATION: ("GENERATION", "RO", 0, 0xF),
    SCRUB_STATUS: ("SCRUB_STATUS", "RO", 0, 0x10F),
    ERR_STATUS: ("ERR_STATUS", "W1C", 0, ERR_MASK),
    ERR_CAUSE: ("ERR_CAUSE", "RO", 0, 0x7),
    ERR_ADDR_LO: ("ERR_ADDR_LO", "RO", 0, 0xFFFFFFFF),
    ERR_ADDR_HI: ("ERR_ADDR_HI", "RO", 0, 0xFF),
    IRQ_ENABLE: ("IRQ_ENABLE", "RW", 0, ERR_MASK),
    CNT_CTRL: ("CNT_CTRL", "CTRL", 0, CNT_FREEZE),
    RELEASE_WAIT_MAX: ("RELEASE_WAIT_MAX", "RO", 0, 0xFFFF),
}
COUNTER_NAMES = (["CYCLES"] + [f"CU_BEATS{cu}" for cu in range(N_CU)]
                 + [f"DRAM_R_BEATS{port}" for port in range(N_DRAM)]
                 + [f"DRAM_W_BEATS{port}" for port in range(N_DRAM)]
                 + [f"ATOMICS{bank}" for bank in range(N_BANK)])
for number, name in enumerate(COUNTER_NAMES):
    REGISTERS[CNT_CYCLES + 8 * number] = (name + "_LO", "COUNT", 0, 0xFFFFFFFF)
    REGISTERS[CNT_CYCLES + 8 * number + 4] = (name + "_HI", "COUNT", 0, 0xFFFFFFFF)

# Events and reads on the port are exact, but the specification places the release wait
# inside the scope engine, so its start can trail acceptance by a few pipeline stages
RELEASE_SLACK = 8


def name_of(offset):
    entry = REGISTERS.get(offset)
    return entry[0] if entry else f"{offset:#05x}"


def strobe_mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


# Port monitor


class Transfer:
    __slots__ = ("write", "addr", "wdata", "strb", "setup", "end", "access", "slverr", "rdata")


class PortMonitor:
    """Counts edges and samples, at every rising edge, the APB transfers, o_irq and the events
    the counters count. Edge numbers start at the first edge after the monitor starts."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.dut = dut
        self.edge = 0
        self.first_out_of_reset = None
        self.transfers = []
        self.done = Event()
        self.faults = []
        self.setup = None
        self.waited = 0
        self.issued = 0
        self.irq = []
        # Cumulative event counts: one list per counter, indexed by edge
        self.cumulative = {name: [0] for name in COUNTER_NAMES if not name.startswith("ATOMICS")}
        self.rst_n = []
        self.hooks = []
        # PSLVERR is checked here, where the register is known
        env.apb.pslverr_present = False

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        clk = dut.clk
        cumulative = self.cumulative
        cu_names = [f"CU_BEATS{cu}" for cu in range(N_CU)]
        while True:
            await RisingEdge(clk)
            self.edge += 1
            edge = self.edge
            rst_n = int(dut.rst_n.value)
            self.rst_n.append(rst_n)
            if rst_n and self.first_out_of_reset is None:
                self.first_out_of_reset = edge
            self.irq.append(int(dut.irq.value))

            rsp = dut.cu_rsp_valid.value.to_unsigned() if rst_n else 0
            r_beats = dut.dram_rvalid.value.to_unsigned() & dut.dram_rready.value.to_unsigned() if rst_n else 0
            w_beats = dut.dram_wvalid.value.to_unsigned() & dut.dram_wready.value.to_unsigned() if rst_n else 0
            cumulative["CYCLES"].append(cumulative["CYCLES"][-1] + rst_n)
            for cu in range(N_CU):
                values = cumulative[cu_names[cu]]
                values.append(values[-1] + (rsp >> cu & 1))
            for port in range(N_DRAM):
                values = cumulative[f"DRAM_R_BEATS{port}"]
                values.append(values[-1] + (r_beats >> port & 1))
                values = cumulative[f"DRAM_W_BEATS{port}"]
                values.append(values[-1] + (w_beats >> port & 1))

            for hook in self.hooks:
                hook(edge)

            psel = int(dut.apb_psel.value)
            penable = int(dut.apb_penable.value)
            if psel and not penable:
                self.setup = edge
                self.waited = 0
            elif psel and penable:
                self.waited += 1
                if int(dut.apb_pready.value):
                    self._complete(edge)

    def _complete(self, edge):
        dut = self.dut
        transfer = Transfer()
        transfer.write = int(dut.apb_pwrite.value)
        transfer.addr = int(dut.apb_paddr.value)
        transfer.wdata = int(dut.apb_pwdata.value)
        transfer.strb = int(dut.apb_pstrb.value)
        transfer.setup = self.setup
        transfer.end = edge
        transfer.access = self.waited
        transfer.slverr = int(dut.apb_pslverr.value)
        transfer.rdata = int(dut.apb_prdata.value)
        what = f"APB {'write' if transfer.write else 'read'} of {name_of(transfer.addr)} ending at edge {edge}"
        if (transfer.write or transfer.slverr) and transfer.rdata:
            self.faults.append(f"{what}: PRDATA {transfer.rdata:#x}, expected zero")
        self.transfers.append(transfer)
        self.done.set()

    def check(self):
        assert not self.faults, "; ".join(self.faults[:4])

    # Accesses

    async def access(self, write, addr, data=0, strb=0xF, prot=ApbProt.NONSECURE):
        apb = self.env.apb
        index = self.issued
        self.issued += 1
        if write:
            apb.write_nowait(addr, data, strb, prot)
        else:
            apb.read_nowait(addr, prot=prot)
        while len(self.transfers) <= index:
            self.done.clear()
            await self.done.wait()
        apb.queue_rx.clear()
        transfer = self.transfers[index]
        assert transfer.addr == addr and transfer.write == int(write), (
            f"APB transfer {index} went to {transfer.addr:#x}, expected {addr:#x}")
        return transfer

    async def read(self, addr, expect_err=False, prot=ApbProt.NONSECURE):
        transfer = await self.access(False, addr, prot=prot)
        assert transfer.slverr == int(expect_err), (
            f"read of {name_of(addr)}: PSLVERR {transfer.slverr}, expected {int(expect_err)}")
        assert transfer.access == 1, f"read of {name_of(addr)} took {transfer.access} access cycles"
        return transfer.rdata

    async def write(self, addr, data, strb=0xF, expect_err=False, prot=ApbProt.NONSECURE, held=False):
        transfer = await self.access(True, addr, data, strb, prot)
        assert transfer.slverr == int(expect_err), (
            f"write of {data:#x} to {name_of(addr)} with PSTRB {strb:#x}: PSLVERR {transfer.slverr}, "
            f"expected {int(expect_err)}")
        if held:
            assert transfer.access >= 2, f"held write to {name_of(addr)} took {transfer.access} access cycle"
        else:
            assert transfer.access == 1, f"write to {name_of(addr)} took {transfer.access} access cycles"
        return transfer

    async def read_counter(self, offset):
        """Low word, then high word; returns the value and the low word's transfer."""
        low_transfer = await self.access(False, offset)
        high = await self.read(offset + 4)
        assert not low_transfer.slverr and low_transfer.access == 1, f"read of {name_of(offset)} failed"
        return high << 32 | low_transfer.rdata, low_transfer

    # Expected counts

    def events(self, name, first, end):
        """Events of one counter at edges first to end - 1."""
        values = self.cumulative[name]
        return values[end - 1] - values[first - 1] if end > first else 0

    def irq_at(self, edge):
        return self.irq[edge - 1]


async def setup(dut, seed, latency=0):
    env = Env(dut, seed)
    monitor = PortMonitor(env)
    monitor.start()
    await env.start(latency)
    return env, monitor


def header_defines():
    """Name to value of every numeric define in the software register header."""
    text = (ROOT / "sw" / "rl_regs.h").read_text()
    defines = {}
    for name, value in re.findall(r"^#define\s+(RL_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u", text, re.MULTILINE):
        defines[name] = int(value, 0)
    return defines


# Register map


@cocotb.test()
async def test_register_map(dut):
    env, mon = await setup(dut, 501)
    rng = env.rng

    # The header agrees with the register map
    header = header_defines()
    expected = {
        "RL_ID": ID, "RL_ID_VALUE": ID_VALUE, "RL_WIN_BASE_LO": WIN_BASE_LO, "RL_WIN_BASE_HI": WIN_BASE_HI,
        "RL_WIN_LIMIT_LO": WIN_LIMIT_LO, "RL_WIN_LIMIT_HI": WIN_LIMIT_HI, "RL_WIN_LO_ADDR_MASK": WIN_LO_MASK,
        "RL_WIN_HI_ADDR_MASK": WIN_HI_MASK, "RL_WIN_CTRL": WIN_CTRL, "RL_WIN_CTRL_ENABLE": 1,
        "RL_GENERATION": GENERATION, "RL_GENERATION_MASK": 0xF, "RL_SCRUB_STATUS": SCRUB_STATUS,
        "RL_SCRUB_SWEEP_MASK": 0xF, "RL_SCRUB_ADVANCE_WAIT": 0x100, "RL_ERR_STATUS": ERR_STATUS,
        "RL_ERR_MALFORMED": 1 << CAUSE_MALFORMED, "RL_ERR_DRAM_READ": 1 << CAUSE_DRAM_READ,
        "RL_ERR_DRAM_WB": 1 << CAUSE_DRAM_WB, "RL_ERR_HOST_READ": 1 << CAUSE_HOST_READ,
        "RL_ERR_HOST_WRITE": 1 << CAUSE_HOST_WRITE, "RL_ERR_ALL": ERR_MASK, "RL_ERR_CAUSE": ERR_CAUSE,
        "RL_ERR_CAUSE_MASK": 0x7, "RL_ERR_ADDR_LO": ERR_ADDR_LO, "RL_ERR_ADDR_HI": ERR_ADDR_HI,
        "RL_ERR_ADDR_HI_MASK": 0xFF, "RL_IRQ_ENABLE": IRQ_ENABLE, "RL_CNT_CTRL": CNT_CTRL,
        "RL_CNT_CTRL_CLEAR": CNT_CLEAR, "RL_CNT_CTRL_FREEZE": CNT_FREEZE, "RL_CNT_HI": 4,
        "RL_CNT_CYCLES": CNT_CYCLES, "RL_RELEASE_WAIT_MAX": RELEASE_WAIT_MAX,
    }
    wrong = {name: (header.get(name), value) for name, value in expected.items() if header.get(name) != value}
    assert not wrong, f"register header differs from the register map (header, map): {wrong}"

    # Reset values, with the live counters at zero except the cycle counter
    for offset, (name, kind, reset, _) in sorted(REGISTERS.items()):
        value = await mon.read(offset, prot=ApbProt(rng.randrange(8)))
        if offset in (CNT_CYCLES, CNT_CYCLES + 4):
            continue
        assert value == reset, f"{name} reads {value:#x} after reset, expected {reset:#x}"

    # The cycle counter counts every cycle out of reset, the first one included
    value, transfer = await mon.read_counter(CNT_CYCLES)
    since = cycles_expected(mon, transfer)
    assert value == since, f"CYCLES reads {value}, expected {since}"

    # Every aligned address that holds no register
    for offset in range(0, 1 << 12, 4):
        if offset in REGISTERS:
            continue
        value = await mon.read(offset, expect_err=True, prot=ApbProt(rng.randrange(8)))
        assert value == 0, f"read of unmapped {offset:#x} returned {value:#x}"
        await mon.write(offset, rng.getrandbits(32), strb=rng.randrange(16), expect_err=True)

    # Unaligned addresses next to every register
    for offset in sorted(REGISTERS):
        for low in (1, 2, 3):
            await mon.read(offset + low, expect_err=True)
            await mon.write(offset + low, rng.getrandbits(32), strb=rng.randrange(1, 16), expect_err=True)

    # Read-only registers refuse writes, whatever the strobes
    for offset, (name, kind, reset, _) in sorted(REGISTERS.items()):
        if kind not in ("RO", "COUNT"):
            continue
        await mon.write(offset, rng.getrandbits(32), strb=rng.randrange(16), expect_err=True)
        if kind == "RO":
            value = await mon.read(offset)
            assert value == reset, f"{name} reads {value:#x} after a refused write"
    first, _ = await mon.read_counter(CNT_CYCLES)
    await mon.write(CNT_CYCLES, 0, expect_err=True)
    second, _ = await mon.read_counter(CNT_CYCLES)
    assert second > first, f"CYCLES went from {first} to {second} across a refused write"

    # Byte writes and reserved bits of the writable registers
    shadow = {offset: 0 for offset in (WIN_BASE_LO, WIN_BASE_HI, WIN_LIMIT_LO, WIN_LIMIT_HI, IRQ_ENABLE)}
    for _ in range(300):
        offset = rng.choice(list(shadow))
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        await mon.write(offset, data, strb=strb, prot=ApbProt(rng.randrange(8)))
        bytes_written = strobe_mask(strb)
        mask = REGISTERS[offset][3]
        shadow[offset] = (shadow[offset] & ~bytes_written | data & bytes_written) & mask
        check = rng.choice(list(shadow))
        value = await mon.read(check)
        assert value == shadow[check], (
            f"{name_of(check)} reads {value:#x}, expected {shadow[check]:#x} after writing {data:#x} "
            f"with PSTRB {strb:#x} to {name_of(offset)}")

    # CNT_CTRL: CLEAR reads as zero, FREEZE is kept
    freeze = 0
    for _ in range(40):
        data = rng.getrandbits(32)
        strb = rng.randrange(16)
        await mon.write(CNT_CTRL, data, strb=strb)
        if strb & 1:
            freeze = data & CNT_FREEZE
        value = await mon.read(CNT_CTRL)
        assert value == freeze, f"CNT_CTRL reads {value:#x}, expected {freeze:#x}"
    await mon.write(CNT_CTRL, 0)

    # ERR_STATUS with nothing logged: writes are taken and change nothing
    for _ in range(8):
        await mon.write(ERR_STATUS, rng.getrandbits(32), strb=rng.randrange(16))
        assert await mon.read(ERR_STATUS) == 0, "ERR_STATUS set by a write"

    # Writes to unmapped and unaligned addresses changed nothing
    for offset, value in shadow.items():
        read = await mon.read(offset)
        assert read == value, f"{name_of(offset)} reads {read:#x}, expected {value:#x}"
    for offset, (name, kind, reset, _) in REGISTERS.items():
        if kind in ("RO", "HELD", "W1C"):
            assert await mon.read(offset) == reset, f"{name} changed"
    mon.check()
    await env.finish()


@cocotb.test()
async def test_window_registers(dut):
    env, mon = await setup(dut, 502, latency=30)
    rng = env.rng

    base_lo = rng.getrandbits(32) & WIN_LO_MASK
    base_hi = rng.randrange(1, 256)
    limit_lo = rng.getrandbits(32) & WIN_LO_MASK
    limit_hi = rng.getrandbits(8)
    for offset, value in ((WIN_BASE_LO, base_lo), (WIN_BASE_HI, base_hi), (WIN_LIMIT_LO, limit_lo),
                          (WIN_LIMIT_HI, limit_hi)):
        await mon.write(offset, value | rng.getrandbits(32) & ~REGISTERS[offset][3])
    expected = {WIN_BASE_LO: base_lo, WIN_BASE_HI: base_hi, WIN_LIMIT_LO: limit_lo, WIN_LIMIT_HI: limit_hi}

    # DRAM traffic beside the register accesses; the window lies far above these lines
    lines = lines_from(0x3000, 8)
    env.fill_random(lines)
    for _ in range(200):
        env.submit(rng.randrange(N_CU), random_store(rng, rng.randrange(N_WARP), rng.choice(lines)))
        env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), rng.choice(lines), scope=Scope.DEVICE))

    for round_index in range(6):
        # Enabling is held for at least two access cycles
        await mon.write(WIN_CTRL, 1 | rng.getrandbits(31) << 1, strb=1 | rng.randrange(16), held=True)
        assert await mon.read(WIN_CTRL) == 1, "WIN_CTRL.ENABLE not set"

        # Base and limit refused while enabled, whatever the strobes
        for offset in expected:
            await mon.write(offset, rng.getrandbits(32), strb=rng.randrange(16), expect_err=True)
        for offset, value in expected.items():
            read = await mon.read(offset)
            assert read == value, f"{name_of(offset)} reads {read:#x} after a refused write, expected {value:#x}"

        # A WIN_CTRL write without PSTRB bit 0 changes nothing and is not held
        await mon.write(WIN_CTRL, 0, strb=rng.choice((0, 2, 4, 8, 0xE)))
        assert await mon.read(WIN_CTRL) == 1, "WIN_CTRL changed by a write without PSTRB bit 0"

        # Disabling is held as well, and base and limit take writes again
        await mon.write(WIN_CTRL, rng.getrandbits(31) << 1, strb=1 | rng.randrange(16), held=True)
        assert await mon.read(WIN_CTRL) == 0, "WIN_CTRL.ENABLE not cleared"
        await mon.write(WIN_CTRL, 1, strb=0xE)
        assert await mon.read(WIN_CTRL) == 0, "WIN_CTRL changed by a write without PSTRB bit 0"
        offset = rng.choice(list(expected))
        value = rng.getrandbits(32) & REGISTERS[offset][3]
        if offset == WIN_BASE_HI:
            value |= 1
        await mon.write(offset, value)
        expected[offset] = value
        for offset, value in expected.items():
            assert await mon.read(offset) == value, f"{name_of(offset)} does not hold its write"
        if round_index % 2:
            await env.drain()

    # An empty window: the limit below the base
    await mon.write(WIN_BASE_HI, 0x20)
    await mon.write(WIN_LIMIT_HI, 0x10)
    await mon.write(WIN_CTRL, 1, held=True)
    await mon.write(WIN_CTRL, 0, held=True)
    await env.drain()
    mon.check()
    await env.finish()


# Errors and interrupt


def malformed_load(warp, addr):
    """A load with the reserved scope 3."""
    return load(warp, addr, scope=3)


async def read_error_state(mon):
    status = await mon.read(ERR_STATUS)
    cause = await mon.read(ERR_CAUSE)
    low = await mon.read(ERR_ADDR_LO)
    high = await mon.read(ERR_ADDR_HI)
    return status, cause, high << 32 | low


async def expect_error_state(mon, status, cause, addr, what):
    seen = await read_error_state(mon)
    assert seen == (status, cause, addr), (
        f"{what}: ERR_STATUS {seen[0]:#x}, ERR_CAUSE {seen[1]}, ERR_ADDR {seen[2]:#012x}; "
        f"expected {status:#x}, {cause}, {addr:#012x}")


async def settle(env, cycles=8):
    """The status is set one cycle after the report; the report's own delay after the
    response is not specified, so we give it a few cycles."""
    await env.cycles(cycles)


@cocotb.test()
async def test_error_capture(dut):
    env, mon = await setup(dut, 503, latency=20)
    rng = env.rng
    await expect_error_state(mon, 0, 0, 0, "after reset")

    # A malformed request at tile 2, above 4 GiB so the high word is used
    address = 0x5A_1234_5680
    response = await env.run(2, malformed_load(7, address), expect_err=True)
    assert response.err, "malformed load answered without err"
    await settle(env)
    await expect_error_state(mon, 1 << CAUSE_MALFORMED, CAUSE_MALFORMED, address, "malformed load")

    # A DRAM read error sets its bit and keeps the first capture
    bad_line = line_of(0x4100)
    env.fill_random([bad_line])
    env.read_error_lines.add(bad_line)
    responses = [env.submit(cu, load(cu + 3, bad_line | 0x44, scope=Scope.DEVICE)) for cu in range(N_CU)]
    for issue in responses:
        assert (await issue.wait()).err, "load of a line with a read error answered without err"
    await settle(env)
    both = 1 << CAUSE_MALFORMED | 1 << CAUSE_DRAM_READ
    await expect_error_state(mon, both, CAUSE_MALFORMED, address, "DRAM read error after the malformed load")

    # Clearing one bit keeps the capture, a write without PSTRB bit 0 clears nothing, and
    # clearing the last bit clears the capture
    await mon.write(ERR_STATUS, 1 << CAUSE_MALFORMED)
    await expect_error_state(mon, 1 << CAUSE_DRAM_READ, CAUSE_MALFORMED, address, "one bit cleared")
    await mon.write(ERR_STATUS, ERR_MASK, strb=0xE)
    await expect_error_state(mon, 1 << CAUSE_DRAM_READ, CAUSE_MALFORMED, address, "write without PSTRB bit 0")
    await mon.write(ERR_STATUS, 0xFFFFFFFF & ~(1 << CAUSE_DRAM_READ))
    await expect_error_state(mon, 1 << CAUSE_DRAM_READ, CAUSE_MALFORMED, address, "other bits written")
    await mon.write(ERR_STATUS, 1 << CAUSE_DRAM_READ)
    await expect_error_state(mon, 0, 0, 0, "every bit cleared")

    # A DRAM read error first: the line address is captured
    responses = [env.submit(cu, load(cu, bad_line, scope=Scope.SYSTEM, sectors=0x4)) for cu in range(2)]
    for issue in responses:
        assert (await issue.wait()).err, "load of a line with a read error answered without err"
    await settle(env)
    await expect_error_state(mon, 1 << CAUSE_DRAM_READ, CAUSE_DRAM_READ, bad_line, "DRAM read error")
    env.read_error_lines.discard(bad_line)
    response = await env.run(1, load(9, bad_line, scope=Scope.DEVICE))
    assert not response.err, "load after the read error was lifted answered with err"
    await mon.write(ERR_STATUS, ERR_MASK)

    # A write-back error: a dirty line is evicted by its set mates
    victim = line_of(0x4200)
    mates = l2_set_mates(victim, 20)
    env.fill_random([victim] + mates)
    env.write_error_lines.add(victim)
    response = await env.run(0, store(4, victim, 0xFF << 8, rng.randbytes(LINE_BYTES)))
    assert not response.err, "store answered with err"
    for mate in mates:
        env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), mate, scope=Scope.DEVICE))
    await env.drain()
    for _ in range(200):
        if env.monitor.writes_of(victim) and env.monitor.writes_of(victim)[-1]["resp"] is not None:
            break
        await RisingEdge(dut.clk)
    writes = env.monitor.writes_of(victim)
    assert writes and writes[-1]["resp"] is not None, "the dirty line was not written back"
    await settle(env)
    await expect_error_state(mon, 1 << CAUSE_DRAM_WB, CAUSE_DRAM_WB, victim, "write-back error")
    await mon.write(ERR_STATUS, 1 << CAUSE_DRAM_WB)
    env.write_error_lines.discard(victim)

    # Malformed requests at all four tiles in one cycle: tile 0 is captured
    addresses = [0x11_0000_0000 + 0x1000 * (cu + 1) for cu in range(N_CU)]
    await env.drain()
    await RisingEdge(dut.clk)
    issues = [env.submit(cu, malformed_load(20 + cu, addresses[cu]), expect_err=True) for cu in range(N_CU)]
    for issue in issues:
        await issue.wait()
    accepted = {issue.accept_cycle for issue in issues}
    assert len(accepted) == 1, f"the four malformed loads were accepted in cycles {sorted(accepted)}"
    await settle(env)
    await expect_error_state(mon, 1 << CAUSE_MALFORMED, CAUSE_MALFORMED, addresses[0],
                             "malformed loads at every tile in one cycle")
    await mon.write(ERR_STATUS, ERR_MASK)
    await expect_error_state(mon, 0, 0, 0, "cleared")
    mon.check()
    await env.finish()


@cocotb.test()
async def test_error_irq(dut):
    env, mon = await setup(dut, 504, latency=10)

    def irq_change(edge, before, after, what):
        assert mon.irq_at(edge + 1) == before and mon.irq_at(edge + 2) == after, (
            f"{what} ending at edge {edge}: o_irq {mon.irq_at(edge + 1)} then {mon.irq_at(edge + 2)}, "
            f"expected {before} then {after}")

    # A logged error without its enable bit leaves o_irq low
    response = await env.run(1, malformed_load(3, 0x8000), expect_err=True)
    assert response.err
    await settle(env)
    transfer = await mon.write(IRQ_ENABLE, ERR_MASK & ~(1 << CAUSE_MALFORMED))
    await env.cycles(4)
    assert not any(mon.irq[transfer.end:]), "o_irq high without a matching enable bit"

    # o_irq follows IRQ_ENABLE one cycle later, both ways
    transfer = await mon.write(IRQ_ENABLE, 1 << CAUSE_MALFORMED)
    await env.cycles(4)
    irq_change(transfer.end, 0, 1, "IRQ_ENABLE write")
    transfer = await mon.write(IRQ_ENABLE, 0, strb=0x2)
    await env.cycles(4)
    assert all(mon.irq[transfer.end:]), "o_irq changed on a write whose strobes miss the enable byte"
    transfer = await mon.write(IRQ_ENABLE, 0)
    await env.cycles(4)
    irq_change(transfer.end, 1, 0, "IRQ_ENABLE cleared")
    transfer = await mon.write(IRQ_ENABLE, ERR_MASK)
    await env.cycles(4)
    irq_change(transfer.end, 0, 1, "IRQ_ENABLE set again")

    # ... and ERR_STATUS one cycle later when the bit is cleared
    transfer = await mon.write(ERR_STATUS, 1 << CAUSE_MALFORMED)
    await env.cycles(4)
    irq_change(transfer.end, 1, 0, "ERR_STATUS cleared")

    # A new error raises o_irq no later than one cycle after the status shows it
    bad_line = line_of(0x5100)
    env.fill_random([bad_line])
    env.read_error_lines.add(bad_line)
    response = await env.run(3, load(5, bad_line, scope=Scope.DEVICE))
    assert response.err, "load of a line with a read error answered without err"
    for _ in range(50):
        value = await mon.read(ERR_STATUS)
        if value:
            break
    assert value == 1 << CAUSE_DRAM_READ, f"ERR_STATUS reads {value:#x}"
    transfer = mon.transfers[-1]
    await env.cycles(4)
    assert mon.irq_at(transfer.setup + 1), "o_irq low one cycle after ERR_STATUS showed the error"
    transfer = await mon.write(IRQ_ENABLE, 1 << CAUSE_MALFORMED)
    await env.cycles(4)
    irq_change(transfer.end, 1, 0, "enable bit of the logged cause cleared")
    await mon.write(ERR_STATUS, ERR_MASK)
    await mon.write(IRQ_ENABLE, 0)
    env.read_error_lines.discard(bad_line)
    mon.check()
    await env.finish()


# Counters


def counter_offsets():
    offsets = {"CYCLES": CNT_CYCLES}
    for cu in range(N_CU):
        offsets[f"CU_BEATS{cu}"] = cu_beats(cu)
    for port in range(N_DRAM):
        offsets[f"DRAM_R_BEATS{port}"] = dram_r_beats(port)
        offsets[f"DRAM_W_BEATS{port}"] = dram_w_beats(port)
    for bank in range(N_BANK):
        offsets[f"ATOMICS{bank}"] = atomics_of(bank)
    return offsets


async def read_counters(mon):
    values = {}
    for name, offset in counter_offsets().items():
        values[name], _ = await mon.read_counter(offset)
    return values


class TrafficLog:
    """Acceptance and response cycles of every request, for the release waits."""

    def __init__(self, env):
        self.env = env
        self.issues = []
        self.answered = {}
        env.sb.add_listener(self._answer)

    def _answer(self, cu, cycle, req, response):
        self.answered[id(req)] = (cycle, response.err)

    def submit(self, cu, req):
        issue = self.env.submit(cu, req)
        self.issues.append(issue)
        return issue

    def atomics_per_bank(self):
        counts = [0] * N_BANK
        for issue in self.issues:
            if issue.req.op == Op.ATOMIC and not self.answered[id(issue.req)][1]:
                counts[bank_of(issue.req.line())] += 1
        return counts

    def release_bounds(self):
        """Longest port-level release wait (acceptance to response) and the longest wait for
        older acknowledgments of the same warp, over every release."""
        upper = 0
        lower = 0
        history = {}
        for issue in sorted(self.issues, key=lambda item: item.accept_cycle):
            req = issue.req
            key = (issue.cu, req.warp)
            older = history.setdefault(key, [])
            if req.sem in (Sem.RELEASE, Sem.ACQ_REL):
                answered, _ = self.answered[id(req)]
                upper = max(upper, answered - issue.accept_cycle)
                acks = [self.answered[id(item.req)][0] for item in older if item.req.op in (Op.STORE, Op.ATOMIC)]
                if acks:
                    lower = max(lower, max(acks) - issue.accept_cycle)
            older.append(issue)
        return lower, upper



def random_request(rng, warp, line, atomics=True):
    pick = rng.random()
    if pick < 0.40:
        scope = rng.choice((Scope.WG, Scope.WG, Scope.DEVICE, Scope.SYSTEM))
        return load(warp, line | rng.randrange(LINE_BYTES), scope=scope, sectors=rng.randint(1, 15))
    if pick < 0.75:
        return random_store(rng, warp, line)
    if pick < 0.82:
        req = random_store(rng, warp, line)
        req.sem = Sem.RELEASE
        req.scope = rng.choice((Scope.WG, Scope.DEVICE))
        return req
    if pick < 0.88:
        return fence(warp, sem=rng.choice((Sem.RELEASE, Sem.ACQ_REL)), scope=rng.choice((Scope.WG, Scope.DEVICE)))
    if pick < 0.91:
        return load(warp, line, scope=Scope.DEVICE, sem=Sem.ACQUIRE, sectors=rng.randint(1, 15))
    if atomics:
        req = random_atomic(rng, warp, line)
        if rng.random() < 0.2:
            req.sem = rng.choice((Sem.RELEASE, Sem.ACQ_REL))
            req.scope = Scope.DEVICE
        return req
    return random_store(rng, warp, line)


def traffic_lines(base):
    hot = lines_from(base, 6)
    spread = []
    for line in lines_from(base + 0x400, 4):
        spread += [line] + l2_set_mates(line, 19)
    return hot, spread


def compare_counters(values, expected, what):
    wrong = {name: (values[name], expected[name]) for name in expected if values[name] != expected[name]}
    assert not wrong, f"{what}: counters differ (read, expected): {wrong}"


@cocotb.test()
async def test_counters_random(dut):
    env, mon = await setup(dut, 505, latency=40)
    rng = env.rng
    hot, spread = traffic_lines(0x20000)
    env.fill_random(hot + spread)
    env.set_axi_pauses(0.1)
    env.set_cu_delays(0.2, gap_max=6)
    cocotb.start_soon(env.vary_latency(500, 0, 150))
    log = TrafficLog(env)

    # Phase 1: cleared and frozen while idle, so every counter is exact
    clear = await mon.write(CNT_CTRL, CNT_CLEAR)
    for _ in range(2500):
        line = rng.choice(hot) if rng.random() < 0.4 else rng.choice(spread)
        log.submit(rng.randrange(N_CU), random_request(rng, rng.randrange(N_WARP), line))
    await env.drain()
    await env.cycles(30)
    freeze = await mon.write(CNT_CTRL, CNT_FREEZE)
    values = await read_counters(mon)
    expected = {name: mon.events(name, clear.end + 1, freeze.end) for name in mon.cumulative}
    for bank, count in enumerate(log.atomics_per_bank()):
        expected[f"ATOMICS{bank}"] = count
    compare_counters(values, expected, "idle clear to idle freeze")
    env.log.info("counters after the idle phase: %s", values)
    for name in expected:
        assert expected[name], f"the traffic made no {name} event"

    # Release wait against the waits seen at the CU ports
    wait_max = await mon.read(RELEASE_WAIT_MAX)
    lower, upper = log.release_bounds()
    env.log.info("RELEASE_WAIT_MAX %d; longest wait for older acknowledgments %d, longest release %d",
                 wait_max, lower, upper)
    assert max(0, lower - RELEASE_SLACK) <= wait_max <= upper, (
        f"RELEASE_WAIT_MAX {wait_max}, expected between {max(0, lower - RELEASE_SLACK)} (older acknowledgments) "
        f"and {upper} (longest release acceptance to response)")

    # Frozen counters hold
    await env.cycles(100)
    again = await read_counters(mon)
    compare_counters(again, values, "frozen")

    # Phase 2: clear, freeze and release while traffic runs, without atomics
    await mon.write(CNT_CTRL, CNT_CLEAR)
    for _ in range(2500):
        line = rng.choice(hot) if rng.random() < 0.4 else rng.choice(spread)
        log.submit(rng.randrange(N_CU), random_request(rng, rng.randrange(N_WARP), line, atomics=False))
    await env.cycles(600)

    # A live read includes the events of cycles up to two before its setup cycle
    clear = await mon.write(CNT_CTRL, CNT_CLEAR)
    await env.cycles(rng.randrange(50, 200))
    for name, offset in counter_offsets().items():
        if name.startswith("ATOMICS"):
            continue
        value, transfer = await mon.read_counter(offset)
        expected_value = mon.events(name, clear.end + 1, transfer.setup - 1)
        assert value == expected_value, f"live {name} reads {value}, expected {expected_value}"

    freeze = await mon.write(CNT_CTRL, CNT_FREEZE)
    await env.cycles(rng.randrange(50, 200))
    resume = await mon.write(CNT_CTRL, 0)
    await env.cycles(rng.randrange(300, 600))
    second_freeze = await mon.write(CNT_CTRL, CNT_FREEZE | CNT_FREEZE << 8)
    assert env.busy(), "traffic ended before the second freeze; the test needs more requests"
    values = await read_counters(mon)
    expected = {name: mon.events(name, clear.end + 1, freeze.end) + mon.events(name, resume.end, second_freeze.end)
                for name in mon.cumulative}
    for bank in range(N_BANK):
        expected[f"ATOMICS{bank}"] = 0
    compare_counters(values, expected, "clear, freeze and release under traffic")

    # Clear and freeze together leave every counter at zero
    await mon.write(CNT_CTRL, CNT_CLEAR | CNT_FREEZE)
    await env.cycles(50)
    values = await read_counters(mon)
    compare_counters(values, {name: 0 for name in values}, "cleared and frozen")
    assert await mon.read(RELEASE_WAIT_MAX) == 0, "RELEASE_WAIT_MAX not cleared"
    await mon.write(CNT_CTRL, 0)
    await env.drain()
    mon.check()
    await env.finish()


@cocotb.test()
async def test_counter_coherent_read(dut):
    env, mon = await setup(dut, 506, latency=60)
    rng = env.rng
    lines = lines_from(0x31000, 64)
    env.fill_random(lines)
    for line in lines:
        env.submit(rng.randrange(N_CU), load(rng.randrange(N_WARP), line, scope=Scope.DEVICE))

    # High words before any low read, then the shadow rule: a high word returns the high half
    # taken with the last low read, whichever counter it belongs to. Every count here is far
    # below 2^32, so the shadow reads zero; the wrap example of the interface specification
    # (Counters) needs 2^32 events and is not reached in simulation.
    for offset in sorted(counter_offsets().values()):
        assert await mon.read(offset + 4) == 0, f"{name_of(offset + 4)} nonzero"
    previous = 0
    for _ in range(40):
        offset = rng.choice(list(counter_offsets().values()))
        low = await mon.read(offset)
        await env.cycles(rng.randrange(0, 20))
        other = rng.choice(list(counter_offsets().values()))
        high = await mon.read(other + 4)
        assert high == 0, f"{name_of(other + 4)} after a read of {name_of(offset)} returned {high:#x}"
        if offset == CNT_CYCLES:
            assert low > previous, "CYCLES did not advance"
            previous = low

    # Consecutive reads of the cycle counter differ by the cycles between their setup cycles
    for _ in range(20):
        first, first_transfer = await mon.read_counter(CNT_CYCLES)
        await env.cycles(rng.randrange(0, 30))
        second, second_transfer = await mon.read_counter(CNT_CYCLES)
        assert second - first == second_transfer.setup - first_transfer.setup, (
            f"CYCLES advanced by {second - first} between reads {second_transfer.setup - first_transfer.setup} "
            "cycles apart")
    await env.drain()
    mon.check()
    await env.finish()


# Cycle counter after reset and release waits under FREEZE


def cycles_expected(mon, transfer):
    """CYCLES for a read with no CNT_CTRL write since the last reset: one less than the edges
    that sampled reset released before the read's setup cycle began."""
    released = 0
    for edge in range(transfer.setup - 1, 0, -1):
        if not mon.rst_n[edge - 1]:
            break
        released += 1
    return max(0, released - 1)


@cocotb.test()
async def test_cycles_after_reset(dut):
    env, mon = await setup(dut, 507)
    rng = env.rng
    for round_index in range(3):
        if round_index:
            await env.reset_assert()
            await env.reset_release(rng.randint(2, 12))
        reads = []
        for _ in range(12):
            value, transfer = await mon.read_counter(CNT_CYCLES)
            reads.append((transfer.setup, value))
            expected = cycles_expected(mon, transfer)
            assert value == expected, (f"reset {round_index}: CYCLES read with its setup cycle ending at edge "
                                       f"{transfer.setup} returned {value}, expected {expected}")
            await env.cycles(rng.choice((0, 0, 1, 2, rng.randrange(3, 200))))
        env.log.info("reset %d: CYCLES reads (setup edge, value) %s", round_index, reads[:4])
        assert reads[0][1] <= 2, f"reset {round_index}: first read came {reads[0][1]} cycles after reset"
    mon.check()
    await env.finish()


WAIT_WINDOW_BASE = 0x80_0000_0000
RELEASE_WAIT_FULL = 0xFFFF


async def held_release(env, log, warp, line, hold, store_release=False):
    """A window store and then a release of the same warp on CU 0, with the host's write
    responses held for hold cycles after the release was accepted."""
    env.hold_host_write_responses(True)
    log.submit(0, store(warp, line, 0xFF, bytes(range(LINE_BYTES)), scope=Scope.DEVICE))
    if store_release:
        release = store(warp, line_of(0x50000 + warp), 0xF0, bytes(LINE_BYTES), scope=Scope.DEVICE,
                        sem=Sem.RELEASE)
    else:
        release = fence(warp, sem=Sem.RELEASE, scope=Scope.DEVICE)
    issue = log.submit(0, release)
    while issue.accept_cycle is None:
        await RisingEdge(env.dut.clk)
    await env.cycles(hold)
    env.hold_host_write_responses(False)
    await issue.wait()
    await env.cycles(10)
    return issue


def wait_bounds(log, issue):
    """Port-level bounds of one release's wait: its older acknowledgments, less the path into
    the scope engine, and its acceptance to response."""
    answered, _ = log.answered[id(issue.req)]
    older = [item for item in log.issues if item.cu == issue.cu and item.req.warp == issue.req.warp
             and item.accept_cycle < issue.accept_cycle and item.req.op in (Op.STORE, Op.ATOMIC)]
    acks = [log.answered[id(item.req)][0] for item in older]
    return max(0, max(acks) - issue.accept_cycle - RELEASE_SLACK), answered - issue.accept_cycle


async def wait_window(env, mon):
    """Opens a window of 512 lines and returns four of them, with host and DRAM contents set."""
    await env.cycles(80)
    env.set_host_latency(10)
    base = WAIT_WINDOW_BASE
    await mon.write(WIN_BASE_LO, base & WIN_LO_MASK)
    await mon.write(WIN_BASE_HI, base >> 32 & WIN_HI_MASK)
    await mon.write(WIN_LIMIT_LO, (base + 0xFF80) & WIN_LO_MASK)
    await mon.write(WIN_LIMIT_HI, base >> 32 & WIN_HI_MASK)
    await mon.write(WIN_CTRL, 1, held=True)
    env.window = (base >> 7, (base + 0xFF80) >> 7)
    lines = [line_of((base >> 7) + index) for index in range(4)]
    env.host_fill_random(lines)
    env.fill_random([line_of(0x50000 + warp) for warp in range(48)])
    return lines


@cocotb.test()
async def test_release_wait_freeze(dut):
    env, mon = await setup(dut, 508, latency=20)
    lines = await wait_window(env, mon)
    log = TrafficLog(env)
    await mon.write(CNT_CTRL, CNT_CLEAR)

    # Counted: a release that waits about 150 cycles
    first = await held_release(env, log, 1, lines[0], 150)
    lower, upper = wait_bounds(log, first)
    taken = await mon.read(RELEASE_WAIT_MAX)
    assert lower <= taken <= upper, f"RELEASE_WAIT_MAX {taken} after a release wait of {lower} to {upper} cycles"

    # Frozen: longer waits of a fence and a store-release are dropped
    await mon.write(CNT_CTRL, CNT_FREEZE)
    frozen = [await held_release(env, log, 2, lines[1], 450),
              await held_release(env, log, 3, lines[2], 400, store_release=True)]
    frozen_lower = min(wait_bounds(log, issue)[0] for issue in frozen)
    value = await mon.read(RELEASE_WAIT_MAX)
    assert value == taken, (f"RELEASE_WAIT_MAX moved from {taken} to {value} while FREEZE was set, across "
                            f"releases that waited at least {frozen_lower} cycles")

    # Released: the dropped waits stay dropped, and new waits are taken again
    await mon.write(CNT_CTRL, 0)
    await env.cycles(20)
    value = await mon.read(RELEASE_WAIT_MAX)
    assert value == taken, f"RELEASE_WAIT_MAX moved from {taken} to {value} when FREEZE was cleared"
    last = await held_release(env, log, 4, lines[3], 280)
    lower, upper = wait_bounds(log, last)
    assert upper < frozen_lower, "the test needs the frozen waits to be the longest"
    value = await mon.read(RELEASE_WAIT_MAX)
    assert lower <= value <= upper, (f"RELEASE_WAIT_MAX {value} after FREEZE was cleared and a release waited "
                                     f"{lower} to {upper} cycles (frozen waits of at least {frozen_lower} "
                                     "must not count)")
    env.log.info("RELEASE_WAIT_MAX: %d counted, %d after the frozen waits of at least %d, %d after FREEZE",
                 taken, taken, frozen_lower, value)
    await env.drain()
    mon.check()
    await env.finish()


@cocotb.test()
async def test_release_wait_saturates(dut):
    """A release that waits more than twice the register's range reads as 65,535."""
    env, mon = await setup(dut, 509, latency=20)
    lines = await wait_window(env, mon)
    log = TrafficLog(env)
    await mon.write(CNT_CTRL, CNT_CLEAR)

    # The store and the fence stay outstanding for the whole hold
    env.watchdog = None
    issue = await held_release(env, log, 1, lines[0], 131_100)
    env.watchdog = WATCHDOG_CYCLES
    lower, upper = wait_bounds(log, issue)
    assert lower > RELEASE_WAIT_FULL, f"the release waited only {lower} to {upper} cycles"
    value = await mon.read(RELEASE_WAIT_MAX)
    env.log.info("RELEASE_WAIT_MAX %d after a release wait of %d to %d cycles", value, lower, upper)
    assert value == RELEASE_WAIT_FULL, (f"RELEASE_WAIT_MAX {value} after a release wait of {lower} to {upper} "
                                        f"cycles, expected {RELEASE_WAIT_FULL}")
    await env.drain()
    mon.check()
    await env.finish()

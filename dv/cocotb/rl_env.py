"""Rillet-L2 top-level testbench environment."""

import json
import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus, AxiRam, AxiResp
from cocotbext.axi.sparse_memory import SparseMemory

from rl_scoreboard import Scoreboard
from rl_types import (
    BEAT_BYTES,
    LINE_BYTES,
    N_CU,
    SECTOR_BYTES,
    Op,
    Request,
    Response,
    RspBeat,
    Scope,
    Sem,
    bank_of,
)

N_DRAM = 2
N_TAG = 256
WARP_IDS = 64
INIT_CYCLES = 64
AXI_BYTES = 32
ADDR_BYTES = 1 << 40
HOST_BYTES = 1 << 20
LATENCY_MAX = 200
HOST_LATENCY_MAX = 1000
WATCHDOG_CYCLES = 4000

# Host port addresses are checked against every window that was in effect this many cycles
# around them, because the environment learns of a window change after the register write
WINDOW_SLACK = 8

# 320 MHz; the high phase is rounded to whole picoseconds
CLOCK_PS = 3125
CLOCK_HIGH_PS = 1563

BEAT_MASK = (1 << BEAT_BYTES) - 1
LINE_MASK = ~(LINE_BYTES - 1)
SECTOR_MASK = ~(SECTOR_BYTES - 1)
AXI_CACHE = 0b0011
AXI_INCR = 1
AXI_SIZE_32B = 5

# Register offsets of the host window
REG_WIN_BASE_LO = 0x010
REG_WIN_BASE_HI = 0x014
REG_WIN_LIMIT_LO = 0x018
REG_WIN_LIMIT_HI = 0x01C
REG_WIN_CTRL = 0x020
REG_GENERATION = 0x024
REG_SCRUB_STATUS = 0x028

# Scope engine and atomic unit presence
SCOPE_ENGINE_BUILT = True
ATOMIC_UNIT_BUILT = True


def record_figure(label, value, required, unit, bound="at least"):
    """Keep a measured target figure for the run summary. bound is "at least" or "at most"."""
    path = os.environ.get("RL_FIGURES")
    if not path:
        return
    figures = {}
    if os.path.exists(path):
        with open(path) as handle:
            figures = json.load(handle)
    figures[label] = {"value": value, "required": required, "unit": unit, "bound": bound}
    with open(path, "w") as handle:
        json.dump(figures, handle)


def line_of(la):
    """Byte address of line address LA."""
    return la << 7


def popcount(value):
    return bin(value).count("1")


def blocks_warp(req):
    """CU contract: a warp waits for the response of an acquire or a fence."""
    return req.op == Op.FENCE or req.sem in (Sem.ACQUIRE, Sem.ACQ_REL)


# Request builders


def load(warp, addr, scope=Scope.WG, sectors=0xF, sem=Sem.RELAXED, tag=None):
    return Request(warp=warp, tag=tag, op=Op.LOAD, scope=scope, sem=sem, addr=addr, sectors=sectors)


def store(warp, addr, be, data, sectors=None, scope=Scope.WG, sem=Sem.RELAXED, tag=None):
    """Store of the bytes under the 128-bit line mask be; sectors default to those be touches."""
    if sectors is None:
        sectors = 0
        for sector in range(4):
            if be >> (SECTOR_BYTES * sector) & ((1 << SECTOR_BYTES) - 1):
                sectors |= 1 << sector
    return Request(warp=warp, tag=tag, op=Op.STORE, scope=scope, sem=sem, addr=addr,
                   sectors=sectors, be=be, data=bytes(data))


def atomic(warp, addr, offset, aop, operand, asize=0, compare=0, scope=Scope.DEVICE,
           sem=Sem.RELAXED, tag=None):
    """Atomic on the naturally aligned word at byte offset of the line at addr."""
    size = 8 if asize else 4
    sector = offset // SECTOR_BYTES
    data = bytearray(LINE_BYTES)
    data[offset:offset + size] = operand.to_bytes(size, "little")
    other = offset ^ SECTOR_BYTES
    data[other:other + size] = compare.to_bytes(size, "little")
    be = ((1 << size) - 1) << offset
    return Request(warp=warp, tag=tag, op=Op.ATOMIC, aop=aop, asize=asize, scope=scope, sem=sem,
                   addr=addr, sectors=1 << sector, be=be, data=bytes(data))


def fence(warp, sem=Sem.RELEASE, scope=Scope.DEVICE, tag=None):
    return Request(warp=warp, tag=tag, op=Op.FENCE, scope=scope, sem=sem)


class Issue:
    """One request handed to a CU driver, and what became of it."""

    def __init__(self, cu, req, expect_err, halves):
        self.cu = cu
        self.req = req
        self.expect_err = expect_err
        self.halves = halves
        self.accept_cycle = None
        self.response = None
        self.abandoned = False
        self.auto_tag = req.tag is None
        self.done = Event()

    async def wait(self):
        await self.done.wait()
        return self.response


class CuDriver:
    """Drives one CU request port and collects its response beats."""

    FIELDS = ("warp", "tag", "op", "aop", "asize", "scope", "sem", "addr", "sectors",
              "half", "last", "be", "data")

    def __init__(self, env, cu):
        self.env = env
        self.cu = cu
        dut = env.dut
        self.req = {name: getattr(dut, f"cu{cu}_req_{name}") for name in ("valid",) + self.FIELDS}
        self.rsp = {name: getattr(dut, f"cu{cu}_rsp_{name}")
                    for name in ("warp", "tag", "half", "err", "last", "data")}
        self.rng = random.Random(env.rng.getrandbits(32))
        self.queue = deque()
        self.outstanding = {}
        self.blocked = {}
        self.next_tag = [0] * WARP_IDS
        self.current = None
        self.beat = 0
        self.presenting = False
        self.gap = 0
        self.gap_prob = 0.0
        self.gap_max = 0
        self.beat_gap_prob = 0.0
        self.beats_in = 0
        self.rsp_beats = {}
        self.req["valid"].value = 0

    def clear(self, keep_queue=False):
        for issue in list(self.outstanding.values()):
            issue.abandoned = True
        if self.current is not None:
            self.current.abandoned = True
        if not keep_queue:
            for issue in self.queue:
                issue.abandoned = True
            self.queue.clear()
        self.outstanding.clear()
        self.blocked.clear()
        self.rsp_beats.clear()
        self.current = None
        self.presenting = False
        self.gap = 0
        self.req["valid"].value = 0

    def busy(self):
        return bool(self.queue or self.outstanding or self.current is not None)

    def _free_tag(self, warp):
        for step in range(N_TAG):
            tag = (self.next_tag[warp] + step) % N_TAG
            if (warp, tag) not in self.outstanding:
                self.next_tag[warp] = (tag + 1) % N_TAG
                return tag
        return None

    def _take_next(self):
        if not self.queue:
            return None
        issue = self.queue[0]
        req = issue.req
        warp = req.warp
        if warp in self.blocked:
            return None
        if issue.auto_tag:
            tag = self._free_tag(warp)
            if tag is None:
                return None
            req.tag = tag
        elif (warp, req.tag) in self.outstanding:
            return None
        self.queue.popleft()
        return issue

    def _drive_beat(self):
        issue = self.current
        req = issue.req
        half = issue.halves[self.beat]
        last = self.beat == len(issue.halves) - 1
        sig = self.req
        sig["warp"].value = req.warp
        sig["tag"].value = req.tag
        sig["op"].value = req.op
        sig["aop"].value = req.aop
        sig["asize"].value = req.asize
        sig["scope"].value = req.scope
        sig["sem"].value = req.sem
        sig["addr"].value = req.addr
        sig["sectors"].value = req.sectors
        sig["half"].value = half
        sig["last"].value = int(last)
        sig["be"].value = (req.be >> (BEAT_BYTES * half)) & BEAT_MASK
        sig["data"].value = int.from_bytes(req.data[BEAT_BYTES * half:BEAT_BYTES * (half + 1)], "little")
        sig["valid"].value = 1
        self.presenting = True

    def step_request(self, cycle, ready):
        """Handshake of the beat presented at this edge, then the next beat."""
        if self.presenting and ready:
            self.presenting = False
            self.env.progress(cycle)
            issue = self.current
            if self.beat == len(issue.halves) - 1:
                self._accept(cycle, issue)
                self.current = None
                if self.gap_prob and self.rng.random() < self.gap_prob:
                    self.gap = self.rng.randint(1, self.gap_max)
            else:
                self.beat += 1
                if self.beat_gap_prob and self.rng.random() < self.beat_gap_prob:
                    self.gap = self.rng.randint(1, 3)

        if self.presenting:
            return
        if self.gap:
            self.gap -= 1
        elif self.current is None:
            self.current = self._take_next()
            self.beat = 0
        if self.current is not None and not self.gap:
            self._drive_beat()
        else:
            self.req["valid"].value = 0

    def _accept(self, cycle, issue):
        req = issue.req
        issue.accept_cycle = cycle
        key = (req.warp, req.tag)
        self.outstanding[key] = issue
        if blocks_warp(req):
            self.blocked[req.warp] = issue
        if issue.expect_err:
            self.env.sb.expect_error(self.cu, req.warp, req.tag)
        self.env.sb.on_accept(self.cu, cycle, req)
        self.env.accepted += 1

    def step_response(self, cycle):
        rsp = self.rsp
        beat = RspBeat(
            warp=int(rsp["warp"].value),
            tag=int(rsp["tag"].value),
            half=int(rsp["half"].value),
            err=int(rsp["err"].value),
            last=int(rsp["last"].value),
            data=rsp["data"].value.to_unsigned().to_bytes(BEAT_BYTES, "little"),
        )
        self.env.progress(cycle)
        self.env.sb.on_beat(self.cu, cycle, beat)
        key = (beat.warp, beat.tag)
        issue = self.outstanding.get(key)
        if issue is None:
            raise AssertionError(f"cu {self.cu}: response beat for warp {beat.warp} tag {beat.tag} "
                                 "with nothing outstanding")
        beats = self.rsp_beats.setdefault(key, [])
        beats.append(beat)
        req = issue.req
        if not beat.err and req.op == Op.LOAD:
            sectors = (req.sectors >> (2 * beat.half)) & 0x3
            self.env.load_bytes += SECTOR_BYTES * popcount(sectors)
        if beat.err:
            self.env.error_beats += 1
        if beat.last:
            del self.outstanding[key]
            del self.rsp_beats[key]
            if self.blocked.get(req.warp) is issue:
                del self.blocked[req.warp]
            issue.response = Response(warp=beat.warp, tag=beat.tag,
                                      err=int(any(b.err for b in beats)), beats=beats)
            self.env.completed += 1
            issue.done.set()


class DramMonitor:
    """Checks the DRAM ports against the specification and counts their traffic."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.sig = {name: getattr(dut, f"dram_{name}") for name in (
            "arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst", "arlock",
            "arcache", "arprot", "arqos",
            "awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock",
            "awcache", "awprot", "awqos",
            "wvalid", "wready", "wstrb", "wlast", "wdata",
            "rvalid", "rready", "rid", "rresp", "rlast",
            "bvalid", "bready", "bid", "bresp")}
        self.reads = []
        self.writes = []
        self.r_busy = [0] * N_DRAM
        self.r_first = [None] * N_DRAM
        self.r_last = [None] * N_DRAM
        self.clear()

    def clear(self):
        self.read_open = [{} for _ in range(N_DRAM)]
        # Cycle in which each port's waiting AR was first valid
        self.ar_since = [None] * N_DRAM
        self.write_open = [deque() for _ in range(N_DRAM)]
        self.write_data = [deque() for _ in range(N_DRAM)]
        self.write_beats = [deque() for _ in range(N_DRAM)]

    def reset_counters(self):
        self.r_busy = [0] * N_DRAM
        self.r_first = [None] * N_DRAM
        self.r_last = [None] * N_DRAM

    def reads_of(self, line):
        return [entry for entry in self.reads if entry["addr"] & LINE_MASK == line]

    def writes_of(self, line):
        return [entry for entry in self.writes if entry["addr"] == line]

    def _field(self, name, port, width):
        return (self.sig[name].value.to_unsigned() >> (width * port)) & ((1 << width) - 1)

    def _check(self, ok, message):
        if not ok:
            raise AssertionError(message)

    def _address_beat(self, kind, port, cycle, since=None):
        prefix = "ar" if kind == "read" else "aw"
        beat = {
            "cycle": cycle,
            "port": port,
            "id": self._field(prefix + "id", port, 6),
            "addr": self._field(prefix + "addr", port, 40),
            "len": self._field(prefix + "len", port, 8),
        }
        where = f"DRAM port {port} {prefix.upper()} id {beat['id']:#x} addr {beat['addr']:#012x}"
        line = beat["addr"] & LINE_MASK
        bank = bank_of(line)
        self._check(bank >> 1 == port, f"{where}: line of bank {bank} on the wrong port")
        self._check(self._field(prefix + "size", port, 3) == AXI_SIZE_32B, f"{where}: size is not 32 B")
        self._check(self._field(prefix + "burst", port, 2) == AXI_INCR, f"{where}: burst is not INCR")
        self._check(self._field(prefix + "lock", port, 1) == 0, f"{where}: lock set")
        self._check(self._field(prefix + "cache", port, 4) == AXI_CACHE, f"{where}: cache is not 0011")
        self._check(self._field(prefix + "prot", port, 3) == 0, f"{where}: prot set")
        self._check(self._field(prefix + "qos", port, 4) == 0, f"{where}: qos set")
        self._check(beat["id"] >> 5 == bank & 1, f"{where}: ID bit 5 is not bank bit 0")
        if kind == "read":
            # The read counts from its first valid cycle, since the environment's own
            # ARREADY pauses can hold it past the window change
            self._check(not self.env.settled_in_window(line, since - WINDOW_SLACK),
                        f"{where}: read of a window line from DRAM")
            self._check(beat["addr"] % AXI_BYTES == 0, f"{where}: not sector aligned")
            self._check(beat["len"] <= 3, f"{where}: length {beat['len']} beyond one line")
            end = (beat["addr"] - line) // AXI_BYTES + beat["len"]
            self._check(end <= 3, f"{where}: burst crosses the line end")
            open_writes = [entry for entry in self.write_open[port] if entry["addr"] == line]
            self._check(not open_writes, f"{where}: read of a line whose write is outstanding")
            same_id = self.read_open[port].get(beat["id"])
            if same_id:
                self._check(same_id[0]["addr"] & LINE_MASK == line,
                            f"{where}: ID already in use by a read of another line")
            beat["beats_left"] = beat["len"] + 1
            beat["resp"] = []
            self.read_open[port].setdefault(beat["id"], deque()).append(beat)
            self.reads.append(beat)
        else:
            self._check(beat["addr"] == line, f"{where}: write does not start at the line base")
            self._check(beat["len"] == 3, f"{where}: write is not four beats")
            self._check(beat["id"] & 0x1C == 0, f"{where}: write ID bits 4 to 2 are not zero")
            beat["strb"] = []
            beat["data"] = []
            beat["resp"] = None
            self.write_open[port].append(beat)
            self.write_data[port].append(beat)
            self.writes.append(beat)
            self._match_write_data(port)

    def step(self, cycle):
        sig = self.sig
        valid = sig["arvalid"].value.to_unsigned()
        handshake = valid & sig["arready"].value.to_unsigned()
        for port in range(N_DRAM):
            if valid >> port & 1 and self.ar_since[port] is None:
                self.ar_since[port] = cycle
            if handshake >> port & 1:
                self._address_beat("read", port, cycle, self.ar_since[port])
                self.ar_since[port] = None

        handshake = sig["awvalid"].value.to_unsigned() & sig["awready"].value.to_unsigned()
        for port in range(N_DRAM):
            if handshake >> port & 1:
                self._address_beat("write", port, cycle)

        handshake = sig["wvalid"].value.to_unsigned() & sig["wready"].value.to_unsigned()
        for port in range(N_DRAM):
            if handshake >> port & 1:
                self._w_beat(port)

        handshake = sig["rvalid"].value.to_unsigned() & sig["rready"].value.to_unsigned()
        for port in range(N_DRAM):
            if handshake >> port & 1:
                self._r_beat(port, cycle)

        handshake = sig["bvalid"].value.to_unsigned() & sig["bready"].value.to_unsigned()
        for port in range(N_DRAM):
            if handshake >> port & 1:
                self._b_beat(port)

    def _w_beat(self, port):
        beat = (self._field("wstrb", port, AXI_BYTES), self._field("wdata", port, 8 * AXI_BYTES),
                self._field("wlast", port, 1))
        self.write_beats[port].append(beat)
        self._match_write_data(port)

    def _match_write_data(self, port):
        # W can run ahead of AW, so beats are matched to bursts in order
        beats = self.write_beats[port]
        bursts = self.write_data[port]
        while beats and bursts:
            strb, data, last = beats.popleft()
            burst = bursts[0]
            burst["strb"].append(strb)
            burst["data"].append(data)
            count = len(burst["strb"])
            self._check(bool(last) == (count == 4),
                        f"DRAM port {port} write {burst['addr']:#012x}: WLAST wrong on beat {count}")
            if count == 4:
                bursts.popleft()

    def _r_beat(self, port, cycle):
        self.r_busy[port] += 1
        if self.r_first[port] is None:
            self.r_first[port] = cycle
        self.r_last[port] = cycle
        rid = self._field("rid", port, 6)
        open_reads = self.read_open[port].get(rid)
        self._check(bool(open_reads), f"DRAM port {port}: R beat for id {rid:#x} with no read open")
        burst = open_reads[0]
        burst["resp"].append(self._field("rresp", port, 2))
        burst["beats_left"] -= 1
        if burst["beats_left"] == 0:
            open_reads.popleft()
            if not open_reads:
                del self.read_open[port][rid]

    def _b_beat(self, port):
        bid = self._field("bid", port, 6)
        for entry in self.write_open[port]:
            if entry["id"] == bid:
                entry["resp"] = self._field("bresp", port, 2)
                self.write_open[port].remove(entry)
                return
        raise AssertionError(f"DRAM port {port}: B for id {bid:#x} with no write open")


class HostMonitor:
    """Checks the host port against the specification and records its fetches and
    write-throughs. Addresses and write beats are taken on the block side of the latency
    stages, responses at the host model."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.sig = {name: getattr(dut, f"block_host_{name}") for name in (
            "arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst", "arlock", "arcache",
            "arprot", "arqos",
            "awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache",
            "awprot", "awqos",
            "wvalid", "wready", "wstrb", "wlast", "wdata")}
        for name in ("rvalid", "rready", "rid", "rresp", "rlast", "bvalid", "bready", "bid", "bresp"):
            self.sig[name] = getattr(dut, f"host_{name}")
        self.reads = []
        self.writes = []
        self.faults = []
        self.window_checks = deque()
        self.clear()

    def clear(self):
        self.window_checks = deque()
        self.read_open = {}
        self.write_open = deque()
        self.write_data = deque()
        self.write_beats = deque()

    def reads_of(self, line):
        return [entry for entry in self.reads if entry["addr"] & LINE_MASK == line]

    def writes_of(self, line):
        return [entry for entry in self.writes if entry["line"] == line]

    def open_writes(self):
        return len(self.write_open)

    def _value(self, name):
        value = self.sig[name].value
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    def _check(self, ok, message):
        if not ok:
            self.faults.append(message)
            raise AssertionError(message)

    def _common(self, prefix, where):
        self._check(self._value(prefix + "size") == AXI_SIZE_32B, f"{where}: size is not 32 B")
        self._check(self._value(prefix + "burst") == AXI_INCR, f"{where}: burst is not INCR")
        self._check(self._value(prefix + "lock") == 0, f"{where}: lock set")
        self._check(self._value(prefix + "cache") == AXI_CACHE, f"{where}: cache is not 0011")
        self._check(self._value(prefix + "prot") == 0, f"{where}: prot set")
        self._check(self._value(prefix + "qos") == 0, f"{where}: qos set")

    def step(self, cycle):
        while self.window_checks and self.window_checks[0][0] + WINDOW_SLACK < cycle:
            issued, line, where = self.window_checks.popleft()
            self._check(self.env.was_in_window(line, issued - WINDOW_SLACK), f"{where}: line outside the host window")

        # A write response in the cycle of a fetch of its line counts as returned
        if self._value("bvalid") and self._value("bready"):
            self._b_beat(cycle)
        if self._value("arvalid") and self._value("arready"):
            self._read_address(cycle)
        if self._value("awvalid") and self._value("awready"):
            self._write_address(cycle)
        if self._value("wvalid") and self._value("wready"):
            self.write_beats.append((self._value("wstrb"), self._value("wdata"), self._value("wlast")))
            self._match_write_data()
        if self._value("rvalid") and self._value("rready"):
            self._r_beat(cycle)

    def _read_address(self, cycle):
        beat = {"cycle": cycle, "id": self._value("arid"), "addr": self._value("araddr"),
                "len": self._value("arlen"), "resp": [], "done": None}
        where = f"host AR id {beat['id']:#x} addr {beat['addr']:#012x} at cycle {cycle}"
        line = beat["addr"] & LINE_MASK
        bank = bank_of(line)
        beat["bank"] = bank
        self._common("ar", where)
        self.window_checks.append((cycle, line, where))
        self._check(beat["id"] >> 5 == bank, f"{where}: ID bits 6 to 5 are not bank {bank}")
        self._check(beat["addr"] % AXI_BYTES == 0, f"{where}: not sector aligned")
        end = (beat["addr"] - line) // AXI_BYTES + beat["len"]
        self._check(end <= 3, f"{where}: burst crosses the line end")
        waiting = [entry for entry in self.write_open if entry["line"] == line]
        self._check(not waiting, f"{where}: fetch while a write-through of the line waits for its response")
        same_id = self.read_open.get(beat["id"])
        if same_id:
            self._check(same_id[0]["addr"] & LINE_MASK == line, f"{where}: ID already in use by another line")
        beat["beats_left"] = beat["len"] + 1
        self.read_open.setdefault(beat["id"], deque()).append(beat)
        self.reads.append(beat)

    def _write_address(self, cycle):
        addr = self._value("awaddr")
        line = addr & LINE_MASK
        bank = bank_of(line)
        entry = {"cycle": cycle, "id": self._value("awid"), "addr": addr, "line": line, "bank": bank,
                 "strb": 0, "data": bytearray(LINE_BYTES), "beats": 0, "b_cycle": None, "bresp": None,
                 "index": len(self.writes)}
        where = f"host AW id {entry['id']:#x} addr {addr:#012x} at cycle {cycle}"
        self._common("aw", where)
        self.window_checks.append((cycle, line, where))
        self._check(addr == line, f"{where}: write does not start at the line base")
        self._check(self._value("awlen") == 3, f"{where}: write is not four beats")
        self._check(entry["id"] == bank << 5, f"{where}: ID is not {{bank {bank}, 5'b00000}}")
        self.write_open.append(entry)
        self.write_data.append(entry)
        self.writes.append(entry)
        self._match_write_data()

    def _match_write_data(self):
        # W can run ahead of AW, so beats are matched to bursts in order
        while self.write_beats and self.write_data:
            strb, data, last = self.write_beats.popleft()
            entry = self.write_data[0]
            beat = entry["beats"]
            entry["strb"] |= strb << (AXI_BYTES * beat)
            for lane in range(AXI_BYTES):
                if strb >> lane & 1:
                    entry["data"][AXI_BYTES * beat + lane] = data >> (8 * lane) & 0xFF
            entry["beats"] = beat + 1
            self._check(bool(last) == (beat == 3),
                        f"host write {entry['line']:#012x}: WLAST wrong on beat {beat + 1}")
            if beat == 3:
                self.write_data.popleft()

    def _r_beat(self, cycle):
        rid = self._value("rid")
        open_reads = self.read_open.get(rid)
        self._check(bool(open_reads), f"host R beat for id {rid:#x} with no read open at cycle {cycle}")
        burst = open_reads[0]
        burst["resp"].append(self._value("rresp"))
        burst["beats_left"] -= 1
        if burst["beats_left"] == 0:
            burst["done"] = cycle
            open_reads.popleft()
            if not open_reads:
                del self.read_open[rid]

    def _b_beat(self, cycle):
        bid = self._value("bid")
        for entry in self.write_open:
            if entry["id"] == bid:
                entry["b_cycle"] = cycle
                entry["bresp"] = self._value("bresp")
                self.write_open.remove(entry)
                return
        self._check(False, f"host B for id {bid:#x} with no write open at cycle {cycle}")


class Env:
    """Clock, reset, CU drivers, memory models and scoreboard of one test."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        self.accepted = 0
        self.completed = 0
        self.error_beats = 0
        self.load_bytes = 0
        self.last_progress = 0
        self.watchdog = WATCHDOG_CYCLES
        # Cycles after reset in which o_cu_req_ready must stay low; 0 leaves them unchecked
        self.init_cycles = INIT_CYCLES
        self.in_reset = True
        self.reset_edges = 0
        self.since_release = 0
        self.read_error_lines = set()
        self.read_error_sectors = set()
        self.failed_lines = set()
        self.write_error_lines = set()
        self.reset_faults = []
        self.rst_low_at_edge = False

        dut.rst_n.value = 0
        dut.mem_latency.value = 0
        dut.host_latency.value = 0
        self.window_history = [(0, None)]
        self.hold_task = None
        self.read_hold_ports = 0
        self.host_hold_task = None
        self.host_holds = {"ar": False, "aw": False, "w": False}
        self._set_holds(0, 0, 0)
        self._set_host_holds(0, 0, 0)
        for name in ("dram0", "dram1", "host"):
            logging.getLogger(f"cocotb.{dut._name}.{name}").setLevel(logging.WARNING)
        logging.getLogger("cocotb.apb_host.apb").setLevel(logging.WARNING)
        self.memory = SparseMemory(ADDR_BYTES)
        self.dram = [
            AxiRam(AxiBus.from_prefix(dut, f"dram{port}"), dut.clk, dut.rst_n,
                   reset_active_level=False, mem=self.memory)
            for port in range(N_DRAM)
        ]
        # Host addresses wrap at HOST_BYTES, as in the host model
        self.host_memory = SparseMemory(HOST_BYTES)
        self.host = AxiRam(AxiBus.from_prefix(dut, "host"), dut.clk, dut.rst_n,
                           reset_active_level=False, mem=self.host_memory)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "apb"), dut.clk, seednum=seed)
        for ram in self.dram + [self.host]:
            self._inject_errors(ram)

        self.sb = Scoreboard(self.read_byte, scope_built=SCOPE_ENGINE_BUILT, atomics_built=ATOMIC_UNIT_BUILT,
                             read_error_lines=self.read_error_lines, failed_lines=self.failed_lines)
        self.cus = [CuDriver(self, cu) for cu in range(N_CU)]
        self.monitor = DramMonitor(self)
        self.host_monitor = HostMonitor(self)
        self.ready_sig = dut.cu_req_ready
        self.rsp_valid_sig = dut.cu_rsp_valid
        self.idle_event = Event()

    # Memory

    @property
    def window(self):
        """First and last line address of the window as last programmed, or None. Tests that
        write the window registers themselves keep it up to date."""
        return self.window_history[-1][1]

    @window.setter
    def window(self, lines):
        self.window_history.append((self.cycle, lines))

    def in_window(self, addr):
        """The line of addr lies in the host window as last programmed."""
        window = self.window
        return window is not None and window[0] <= addr >> 7 <= window[1]

    def was_in_window(self, addr, since):
        """The line of addr lay in some window in effect from cycle since on."""
        for index, (start, window) in enumerate(self.window_history):
            ended = index + 1 < len(self.window_history) and self.window_history[index + 1][0] < since
            if not ended and window is not None and window[0] <= addr >> 7 <= window[1]:
                return True
        return False

    def settled_in_window(self, addr, since):
        """The line of addr lies in the window, which has not changed from cycle since on."""
        return self.window_history[-1][0] < since and self.in_window(addr)

    def read_byte(self, addr):
        if self.in_window(addr):
            memory = self.host_memory
            addr %= HOST_BYTES
        else:
            memory = self.memory
        block = memory.segs.get(addr & ~0xFFF)
        return block[addr & 0xFFF] if block is not None else 0

    def read_line(self, addr):
        return self.memory.read(addr & LINE_MASK, LINE_BYTES)

    def fill_random(self, lines):
        for line in lines:
            self.memory.write(line & LINE_MASK, self.rng.randbytes(LINE_BYTES))

    # Host memory, as the host sees it

    def host_write(self, addr, data):
        """Write host memory directly, as the host does. The scoreboard learns of it first."""
        data = bytes(data)
        self.sb.on_host_write(self.cycle, addr, data)
        self.host_memory.write(addr % HOST_BYTES, data)

    def host_read(self, addr, length, check=True):
        """Read host memory directly, as the host does, and check it against the scoreboard."""
        data = self.host_memory.read(addr % HOST_BYTES, length)
        if check:
            self.sb.check_host_read(self.cycle, addr, data)
        return data

    def host_fill_random(self, lines):
        """Random initial bytes in host memory, before any compute unit touches the lines."""
        for line in lines:
            self.host_memory.write((line & LINE_MASK) % HOST_BYTES, self.rng.randbytes(LINE_BYTES))

    # Registers

    async def read_register(self, offset):
        value = await self.apb.read(offset, error_expected=False)
        return int.from_bytes(value, "little")

    async def write_register(self, offset, value, error_expected=False):
        await self.apb.write(offset, value, error_expected=error_expected)

    async def program_window(self, base, limit):
        """Map the lines from byte address base to the line holding limit to the host port and
        enable the window. The window must be disabled."""
        base &= LINE_MASK
        limit &= LINE_MASK
        await self.write_register(REG_WIN_BASE_LO, base & 0xFFFF_FF80)
        await self.write_register(REG_WIN_BASE_HI, base >> 32 & 0xFF)
        await self.write_register(REG_WIN_LIMIT_LO, limit & 0xFFFF_FF80)
        await self.write_register(REG_WIN_LIMIT_HI, limit >> 32 & 0xFF)
        await self.write_register(REG_WIN_CTRL, 1)
        self.window = (base >> 7, limit >> 7)

    async def disable_window(self):
        await self.write_register(REG_WIN_CTRL, 0)
        self.window = None

    async def generation(self):
        return await self.read_register(REG_GENERATION) & 0xF

    def _inject_errors(self, ram):
        env = self
        read_if = ram.read_if
        write_if = ram.write_if
        plain_read = read_if._read
        plain_write = write_if._write
        plain_send = write_if.b_channel.send
        write_if.error_pending = False

        # Loads of a line that had a read error may fail for the rest of the test
        async def read(address, length):
            line = address & LINE_MASK
            if line in env.read_error_lines or address & SECTOR_MASK in env.read_error_sectors:
                env.failed_lines.add(line)
                raise IOError(f"injected read error at {address:#x}")
            return await plain_read(address, length)

        # The data is still written, so later reads see what the block sent
        async def write(address, data):
            await plain_write(address, data)
            if address & LINE_MASK in env.write_error_lines:
                write_if.error_pending = True

        async def send(beat):
            if write_if.error_pending:
                beat.bresp = AxiResp.SLVERR
                write_if.error_pending = False
            await plain_send(beat)

        read_if._read = read
        write_if._write = write
        write_if.b_channel.send = send

    # Knobs

    def set_latency(self, cycles):
        assert 0 <= cycles <= LATENCY_MAX
        self.dut.mem_latency.value = cycles

    def set_host_latency(self, cycles):
        """Cycles each host read and write address waits in its latency stage."""
        assert 0 <= cycles <= HOST_LATENCY_MAX
        self.dut.host_latency.value = cycles

    async def vary_host_latency(self, period, low=0, high=LATENCY_MAX):
        rng = random.Random(self.rng.getrandbits(32))
        while True:
            self.set_host_latency(rng.randint(low, high))
            for _ in range(period):
                await RisingEdge(self.dut.clk)

    def hold_host_reads(self, hold):
        """Stop the host model from taking read addresses. The fetches the block issues wait in
        the latency stage and stay outstanding."""
        channel = self.host.read_if.ar_channel
        channel.clear_pause_generator()
        channel.pause = hold

    def hold_host_write_responses(self, hold):
        """Hold the host model's write responses. Host memory is written, the B beats wait."""
        channel = self.host.write_if.b_channel
        channel.clear_pause_generator()
        channel.pause = hold

    async def vary_latency(self, period, low=0, high=LATENCY_MAX):
        rng = random.Random(self.rng.getrandbits(32))
        while True:
            self.set_latency(rng.randint(low, high))
            for _ in range(period):
                await RisingEdge(self.dut.clk)

    def set_cu_delays(self, gap_prob, gap_max=8, beat_gap_prob=0.0):
        for cu in self.cus:
            cu.gap_prob = gap_prob
            cu.gap_max = gap_max
            cu.beat_gap_prob = beat_gap_prob

    def set_axi_pauses(self, prob):
        """Random ready and valid gaps on every channel of the DRAM and host ports."""
        rams = self.dram + [self.host]
        for ram in rams:
            for channel in (ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel,
                            ram.read_if.ar_channel, ram.read_if.r_channel):
                if prob:
                    channel.set_pause_generator(self._pauses(prob))
                else:
                    channel.clear_pause_generator()
        if self.hold_task is not None:
            self.hold_task.cancel()
            self.hold_task = None
        if self.host_hold_task is not None:
            self.host_hold_task.cancel()
            self.host_hold_task = None
        if prob:
            self.hold_task = cocotb.start_soon(self._drive_holds(prob))
            self.host_hold_task = cocotb.start_soon(self._drive_host_holds(prob))
        else:
            self._set_holds(0, 0, 0)
            self._set_host_holds(0, 0, 0)

    def _set_holds(self, ar, aw, w):
        self.dut.ar_hold.value = ar | self.read_hold_ports
        self.dut.aw_hold.value = aw
        self.dut.w_hold.value = w

    async def _drive_holds(self, prob):
        # The latency stages take the block's address and write beats, so their
        # ready outputs are where the block sees DRAM backpressure
        generators = [self._pauses(prob) for _ in range(3 * N_DRAM)]
        while True:
            bits = [int(next(generator)) for generator in generators]
            self._set_holds(bits[0] | bits[1] << 1, bits[2] | bits[3] << 1, bits[4] | bits[5] << 1)
            await RisingEdge(self.dut.clk)

    def _set_host_holds(self, ar, aw, w):
        dut = self.dut
        dut.host_ar_hold.value = ar
        dut.host_aw_hold.value = aw
        dut.host_w_hold.value = w

    async def _drive_host_holds(self, prob):
        # Own generators, so that the DRAM stalls of a seed stay as they were before the host
        # stages existed
        rng = random.Random(self.seed ^ 0x4057)
        generators = [self._pauses(prob, rng) for _ in range(3)]
        while True:
            self._set_host_holds(*(int(next(generator)) for generator in generators))
            await RisingEdge(self.dut.clk)

    def _pauses(self, prob, source=None):
        rng = random.Random((source or self.rng).getrandbits(32))
        while True:
            if rng.random() < prob:
                for _ in range(rng.randint(1, 6)):
                    yield True
            else:
                yield False

    def hold_dram_reads(self, ports):
        """Hold the read addresses of the DRAM ports in the bit mask at the latency stages, on top of
        any random stalls. The misses of their banks stay in flight and fill the banks."""
        self.read_hold_ports = ports
        if self.hold_task is None:
            self.dut.ar_hold.value = ports

    def hold_reads(self, hold):
        """Stop the DRAM models from taking read addresses, so fetches stay in flight."""
        for ram in self.dram:
            ram.read_if.ar_channel.pause = hold
        self.watchdog = None if hold else WATCHDOG_CYCLES

    # Clock, reset and the per-cycle loop

    async def start(self, latency=0, reset_cycles=8):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_PS, unit="ps", period_high=CLOCK_HIGH_PS).start())
        self.set_latency(latency)
        cocotb.start_soon(self._loop())
        await self.reset_assert()
        await self.reset_release(reset_cycles)

    async def reset_assert(self):
        """Assert reset; everything in flight is abandoned."""
        self.dut.rst_n.value = 0
        self.in_reset = True
        self.reset_edges = 0
        for cu in self.cus:
            cu.clear()
        await RisingEdge(self.dut.clk)
        self.monitor.clear()
        self.host_monitor.clear()

        # The window registers are reset with the block
        self.window = None
        self.sb.on_reset(self.cycle, self.read_byte)

    async def reset_release(self, cycles=8):
        """Hold reset for the given cycles, then release it. Requests queued now are
        presented in the first cycle after reset."""
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.since_release = 0
        self.in_reset = False
        self.dut.rst_n.value = 1
        for cu in self.cus:
            cu.step_request(self.cycle, 0)
        self.last_progress = self.cycle

    def progress(self, cycle):
        self.last_progress = cycle

    def _check_reset_readies(self):
        dut = self.dut
        high = []
        if self.ready_sig.value.to_unsigned():
            high.append("cu_req_ready")
        if dut.dram_rready.value.to_unsigned() or dut.dram_bready.value.to_unsigned():
            high.append("dram rready/bready")
        if int(dut.host_rready.value) or int(dut.host_bready.value):
            high.append("host rready/bready")
        if int(dut.apb_pready.value):
            high.append("apb_pready")
        if high:
            self.reset_faults.append(f"cycle {self.cycle}: {', '.join(high)} high during reset")

    async def _loop(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            cycle = self.cycle
            rst_sampled_low = self.rst_low_at_edge
            self.rst_low_at_edge = not int(self.dut.rst_n.value)
            if self.in_reset:
                self.reset_edges += 1
                # Synchronous reset: readies must be low once an edge has sampled it
                if rst_sampled_low:
                    self._check_reset_readies()
                continue

            self.since_release += 1
            ready = self.ready_sig.value.to_unsigned()
            if ready and self.since_release <= self.init_cycles:
                self.reset_faults.append(f"cycle {cycle}: o_cu_req_ready high {self.since_release} cycles "
                                         f"after reset, before the {self.init_cycles}-cycle tag clear ended")
            for cu in self.cus:
                cu.step_request(cycle, ready >> cu.cu & 1)

            valid = self.rsp_valid_sig.value.to_unsigned()
            if valid:
                for cu in self.cus:
                    if valid >> cu.cu & 1:
                        cu.step_response(cycle)

            self.monitor.step(cycle)
            self.host_monitor.step(cycle)

            if not self.busy():
                self.idle_event.set()
            elif self.watchdog and cycle - self.last_progress > self.watchdog:
                waiting = sum(len(cu.outstanding) for cu in self.cus)
                queued = sum(len(cu.queue) + (cu.current is not None) for cu in self.cus)
                raise AssertionError(f"watchdog: nothing accepted or answered for {self.watchdog} cycles "
                                     f"({waiting} outstanding, {queued} waiting to issue)")

    # Traffic

    def submit(self, cu, req, expect_err=False, halves=None):
        """Queue a request on a CU port. A tag of None is chosen when the request issues, and
        expect_err declares that the request must be answered with an error."""
        if halves is None:
            halves = self._halves(req)
        issue = Issue(cu, req, expect_err, halves)
        self.cus[cu].queue.append(issue)
        self.idle_event.clear()
        return issue

    @staticmethod
    def _halves(req):
        if req.op == Op.STORE:
            return req.halves() or [0]
        if req.op == Op.ATOMIC and req.sectors & 0xC and not req.sectors & 0x3:
            return [1]
        return [0]

    async def run(self, cu, req, expect_err=False):
        issue = self.submit(cu, req, expect_err)
        return await issue.wait()

    def busy(self):
        return any(cu.busy() for cu in self.cus)

    async def drain(self):
        """Wait until every queued request has been answered."""
        while self.busy():
            self.idle_event.clear()
            await self.idle_event.wait()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def check_reset_faults(self):
        """Ready outputs seen high during reset or during the tag clear after it."""
        assert not self.reset_faults, "; ".join(self.reset_faults[:4]) + (
            f" ({len(self.reset_faults)} in all)" if len(self.reset_faults) > 4 else "")

    async def finish(self):
        await self.drain()
        await self.cycles(20)
        self.sb.final_check()
        self.log.info("accepted %d, completed %d, error beats %d, DRAM reads %d, DRAM writes %d",
                      self.accepted, self.completed, self.error_beats, len(self.monitor.reads),
                      len(self.monitor.writes))
        self.log.info("scoreboard %s", self.sb.stats)
        if self.host_monitor.reads or self.host_monitor.writes:
            self.log.info("host reads %d, host write-throughs %d", len(self.host_monitor.reads),
                          len(self.host_monitor.writes))
        if self.reset_faults:
            self.log.warning("reset faults, checked by the reset tests: %s", self.reset_faults[0])

"""Transfer types shared by the Rillet-L2 testbench, its scoreboard and its reference model."""

from dataclasses import dataclass, field
from enum import IntEnum

N_CU = 4
N_BANK = 4
N_WARP = 48
LINE_BYTES = 128
SECTOR_BYTES = 32
BEAT_BYTES = 64


class Op(IntEnum):
    LOAD = 0
    STORE = 1
    ATOMIC = 2
    FENCE = 3


class Aop(IntEnum):
    ADD = 0
    SMIN = 1
    SMAX = 2
    UMIN = 3
    UMAX = 4
    AND = 5
    OR = 6
    XOR = 7
    XCHG = 8
    CAS = 9
    FADD32 = 10
    FADD16X2 = 11


class Scope(IntEnum):
    WG = 0
    DEVICE = 1
    SYSTEM = 2


class Sem(IntEnum):
    RELAXED = 0
    ACQUIRE = 1
    RELEASE = 2
    ACQ_REL = 3


@dataclass
class Request:
    """One compute-unit request as the CU issued it (all beats folded together).

    addr is the 40-bit address with bits [6:0] as driven; line() gives the line
    base. be is the 128-bit byte mask over the line, data the 128 line bytes
    (only bytes under be matter for stores; for an atomic the operand sits in
    its word's lanes and the CAS compare value at the same offset in the other
    sector of the same half).
    """

    warp: int
    tag: int
    op: int
    aop: int = 0
    asize: int = 0
    scope: int = Scope.WG
    sem: int = Sem.RELAXED
    addr: int = 0
    sectors: int = 0
    be: int = 0
    data: bytes = bytes(LINE_BYTES)

    def line(self) -> int:
        return self.addr & ~(LINE_BYTES - 1)

    def halves(self) -> list:
        out = []
        if self.sectors & 0x3:
            out.append(0)
        if self.sectors & 0xC:
            out.append(1)
        return out


@dataclass
class RspBeat:
    """One response beat seen on a compute-unit port."""

    warp: int
    tag: int
    half: int
    err: int
    last: int
    data: bytes = bytes(BEAT_BYTES)


@dataclass
class Response:
    """All beats of one response, folded into line bytes by half."""

    warp: int
    tag: int
    err: int
    beats: list = field(default_factory=list)

    def line_bytes(self) -> bytearray:
        out = bytearray(LINE_BYTES)
        for beat in self.beats:
            out[beat.half * BEAT_BYTES:(beat.half + 1) * BEAT_BYTES] = beat.data
        return out


def bank_of(line_addr: int) -> int:
    """Bank of a line: LA[1:0] xor every higher pair of LA = addr[39:7]."""
    la = (line_addr >> 7) & ((1 << 33) - 1)
    fold = 0
    for pair in range(16):
        fold ^= (la >> (2 * pair)) & 0x3
    fold ^= (la >> 32) & 0x1
    return fold

"""Register map of the APB block and a clock-by-clock model of its behaviour."""

from dataclasses import dataclass, field

N_CU = 4
N_BANK = 4
N_DRAM = 2
ADDR_BYTES = 1 << 12
WORD_MASK = 0xFFFF_FFFF
COUNTER_MASK = (1 << 64) - 1
ADDR_MASK = (1 << 40) - 1

ID_VALUE = 0x524C_0100

# Error causes; status bit n belongs to cause n
CAUSE_NONE = 0
CAUSE_MALFORMED = 1
CAUSE_DRAM_READ = 2
CAUSE_DRAM_WB = 3
CAUSE_HOST_READ = 4
CAUSE_HOST_WRITE = 5
CAUSES = (CAUSE_MALFORMED, CAUSE_DRAM_READ, CAUSE_DRAM_WB, CAUSE_HOST_READ, CAUSE_HOST_WRITE)
STATUS_BITS = sum(1 << cause for cause in CAUSES)

# Access types
RO = "ro"
RW = "rw"
RW_LOCKED = "rw, refused while the window is enabled"
RW_HELD = "rw, held until the window is idle"
W1C = "w1c"
CTRL = "rw, clear bit self-clearing"


@dataclass(frozen=True)
class Reg:
    name: str
    offset: int
    access: str
    mask: int
    reset: int = 0


# The register table of the interface specification
REGS = [
    Reg("ID", 0x000, RO, WORD_MASK, ID_VALUE),
    Reg("WIN_BASE_LO", 0x010, RW_LOCKED, 0xFFFF_FF80),
    Reg("WIN_BASE_HI", 0x014, RW_LOCKED, 0xFF),
    Reg("WIN_LIMIT_LO", 0x018, RW_LOCKED, 0xFFFF_FF80),
    Reg("WIN_LIMIT_HI", 0x01C, RW_LOCKED, 0xFF),
    Reg("WIN_CTRL", 0x020, RW_HELD, 0x1),
    Reg("GENERATION", 0x024, RO, 0xF),
    Reg("SCRUB_STATUS", 0x028, RO, 0x10F),
    Reg("ERR_STATUS", 0x030, W1C, STATUS_BITS),
    Reg("ERR_CAUSE", 0x034, RO, 0x7),
    Reg("ERR_ADDR_LO", 0x038, RO, WORD_MASK),
    Reg("ERR_ADDR_HI", 0x03C, RO, 0xFF),
    Reg("IRQ_ENABLE", 0x040, RW, STATUS_BITS),
    Reg("CNT_CTRL", 0x080, CTRL, 0x3),
    Reg("RELEASE_WAIT_MAX", 0x170, RO, 0xFFFF),
]

# 64-bit counters, low word at the offset and high word four bytes above
COUNTER_BASE = 0x100
COUNTERS = (["CYCLES"] + [f"CU{cu}_BEATS" for cu in range(N_CU)]
            + [f"DRAM{port}_R_BEATS" for port in range(N_DRAM)]
            + [f"DRAM{port}_W_BEATS" for port in range(N_DRAM)]
            + [f"BANK{bank}_ATOMICS" for bank in range(N_BANK)])
N_COUNTER = len(COUNTERS)
CNT_CYCLES = 0
CNT_CU = 1
CNT_DRAM_R = CNT_CU + N_CU
CNT_DRAM_W = CNT_DRAM_R + N_DRAM
CNT_ATOMIC = CNT_DRAM_W + N_DRAM

for index, name in enumerate(COUNTERS):
    REGS.append(Reg(f"{name}_LO", COUNTER_BASE + 8 * index, RO, WORD_MASK))
    REGS.append(Reg(f"{name}_HI", COUNTER_BASE + 8 * index + 4, RO, WORD_MASK))

BY_NAME = {reg.name: reg for reg in REGS}
BY_OFFSET = {reg.offset: reg for reg in REGS}
UNMAPPED = [addr for addr in range(ADDR_BYTES) if addr not in BY_OFFSET]

CTRL_CLEAR = 0x1
CTRL_FREEZE = 0x2
WIN_ENABLE = 0x1


def counter_of(offset):
    """Counter index and high-word flag of a counter offset, or None."""
    if COUNTER_BASE <= offset < COUNTER_BASE + 8 * N_COUNTER and offset % 4 == 0:
        return (offset - COUNTER_BASE) // 8, bool(offset & 4)
    return None


def strobe_mask(strb):
    return sum(0xFF << (8 * lane) for lane in range(4) if (strb >> lane) & 1)


@dataclass
class ErrEvent:
    valid: bool = False
    cause: int = 0
    addr: int = 0


@dataclass
class Sample:
    """Inputs of the block as seen at one rising clock edge."""
    rst_n: int = 1
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0
    window_idle: int = 1
    errors: list = field(default_factory=list)
    generation: int = 0
    sweep_active: int = 0
    advance_wait: int = 0
    count_events: list = field(default_factory=list)
    release: list = field(default_factory=list)


class CsrModel:
    """Follows the register table and the timing rules of the specification.

    Inputs are registered once: an event seen at edge n is counted (or sets its
    status bit) at edge n+1, under the FREEZE and CLEAR values in force before
    that edge. A release wait reaches the maximum one edge later. A read returns
    the state before its setup edge. A write takes effect at the edge that ends
    its last access cycle, and a counter clear one edge later.
    """

    def __init__(self):
        self.in_reset = True
        self.reset()

    def reset(self):
        self.base = 0
        self.limit = 0
        self.enable = 0
        self.irq_enable = 0
        self.freeze = 0
        self.clear = 0
        self.status = 0
        self.first_cause = CAUSE_NONE
        self.first_addr = 0
        self.irq = 0
        self.counters = [0] * N_COUNTER
        self.shadow = 0
        self.release_in = [0] * N_CU
        self.release_pairs = [0] * (N_CU // 2)
        self.release_max = 0
        self.errors_in = []
        self.count_in = [0] * N_COUNTER
        self.generation = 0
        self.sweep_active = 0
        self.advance_wait = 0
        self.prdata = 0
        self.pslverr = 0
        self.pready = 0
        self.hold = 0

    # Register view

    def read_word(self, offset):
        """(value, mapped, read_only, window register) of an address."""
        reg = BY_OFFSET.get(offset)
        if reg is None:
            return 0, False, True, False
        counter = counter_of(offset)
        if counter is not None:
            index, high = counter
            value = self.shadow if high else self.counters[index] & WORD_MASK
            return value, True, True, False
        name = reg.name
        value = {
            "ID": ID_VALUE,
            "WIN_BASE_LO": (self.base << 7) & WORD_MASK,
            "WIN_BASE_HI": self.base >> 25,
            "WIN_LIMIT_LO": (self.limit << 7) & WORD_MASK,
            "WIN_LIMIT_HI": self.limit >> 25,
            "WIN_CTRL": self.enable,
            "GENERATION": self.generation,
            "SCRUB_STATUS": self.sweep_active | (self.advance_wait << 8),
            "ERR_STATUS": self.status,
            "ERR_CAUSE": self.first_cause,
            "ERR_ADDR_LO": self.first_addr & WORD_MASK,
            "ERR_ADDR_HI": self.first_addr >> 32,
            "IRQ_ENABLE": self.irq_enable,
            "CNT_CTRL": self.freeze << 1,
            "RELEASE_WAIT_MAX": self.release_max,
        }[name]
        return value, True, reg.access == RO, reg.access == RW_LOCKED

    def refused(self, offset, write):
        _, mapped, read_only, window = self.read_word(offset)
        return (not mapped) or (write and (read_only or (window and self.enable)))

    @staticmethod
    def held(offset, write, strb):
        return bool(write and offset == BY_NAME["WIN_CTRL"].offset and (strb & 1))

    # One rising edge

    def step(self, s):
        if not s.rst_n:
            self.in_reset = True
            self.reset()
            return
        self.in_reset = False

        setup = s.psel and not s.penable
        access = s.psel and s.penable
        done = access and self.pready

        # Bus response
        prdata, pslverr, pready, hold, shadow = self.prdata, self.pslverr, self.pready, self.hold, self.shadow
        if setup:
            value, _, _, _ = self.read_word(s.paddr)
            refused = self.refused(s.paddr, s.pwrite)
            prdata = 0 if (s.pwrite or refused) else value
            pslverr = int(refused)
            hold = int(self.held(s.paddr, s.pwrite, s.pstrb))
            pready = int(not hold)
            counter = counter_of(s.paddr)
            if not s.pwrite and counter is not None and not counter[1]:
                shadow = self.counters[counter[0]] >> 32
        elif done:
            pready = 0
            hold = 0
        elif self.hold and s.window_idle:
            pready = 1

        # Register writes
        base, limit, enable = self.base, self.limit, self.enable
        irq_enable, freeze, clear = self.irq_enable, self.freeze, 0
        status_clear = 0
        if done and s.pwrite and not self.pslverr:
            mask = strobe_mask(s.pstrb)
            old, _, _, _ = self.read_word(s.paddr)
            merged = (old & ~mask) | (s.pwdata & mask)
            name = BY_OFFSET[s.paddr].name
            if name == "WIN_BASE_LO":
                base = (base & ~((1 << 25) - 1)) | (merged >> 7)
            elif name == "WIN_BASE_HI":
                base = (base & ((1 << 25) - 1)) | ((merged & 0xFF) << 25)
            elif name == "WIN_LIMIT_LO":
                limit = (limit & ~((1 << 25) - 1)) | (merged >> 7)
            elif name == "WIN_LIMIT_HI":
                limit = (limit & ((1 << 25) - 1)) | ((merged & 0xFF) << 25)
            elif name == "WIN_CTRL":
                enable = merged & WIN_ENABLE
            elif name == "ERR_STATUS":
                status_clear = s.pwdata & mask & STATUS_BITS
            elif name == "IRQ_ENABLE":
                irq_enable = merged & STATUS_BITS
            elif name == "CNT_CTRL":
                freeze = (merged >> 1) & 1
                clear = int(bool(s.pwdata & mask & CTRL_CLEAR))

        # Error log: every cause sets its bit, the first source in order is logged
        event_bits = 0
        first = None
        for event in self.errors_in:
            if event.valid:
                event_bits |= 1 << event.cause
                if first is None:
                    first = event
        event_bits &= STATUS_BITS
        kept = self.status & ~status_clear
        status = kept | event_bits
        first_cause, first_addr = self.first_cause, self.first_addr
        if kept == 0:
            if event_bits:
                first_cause, first_addr = first.cause, first.addr
            else:
                first_cause, first_addr = CAUSE_NONE, 0
        irq = int(bool(self.status & self.irq_enable))

        # Counters
        counters = list(self.counters)
        for index in range(N_COUNTER):
            if self.clear:
                counters[index] = 0
            elif not self.freeze and self.count_in[index]:
                counters[index] = (counters[index] + 1) & COUNTER_MASK
        # A wait reaches the maximum one edge after a counter would take it,
        # and clear and freeze act on it at the counter's edge
        release_max = 0 if self.clear else max([self.release_max] + self.release_pairs)
        release_pairs = [0 if (self.clear or self.freeze)
                         else max(self.release_in[2 * pair], self.release_in[2 * pair + 1])
                         for pair in range(N_CU // 2)]
        release_in = [wait if valid else 0 for valid, wait in s.release]

        # Commit
        self.prdata, self.pslverr, self.pready, self.hold, self.shadow = prdata, pslverr, pready, hold, shadow
        self.base, self.limit, self.enable = base, limit, enable
        self.irq_enable, self.freeze, self.clear = irq_enable, freeze, clear
        self.status, self.first_cause, self.first_addr, self.irq = status, first_cause, first_addr, irq
        self.counters = counters
        self.release_max, self.release_pairs, self.release_in = release_max, release_pairs, release_in
        self.errors_in = list(s.errors)
        self.count_in = list(s.count_events)
        self.generation, self.sweep_active, self.advance_wait = s.generation, s.sweep_active, s.advance_wait

Atomic ALU (rl_l2_atom)
=======================

Each L2 bank has one atomic ALU, which the bank pipeline runs at P4. The ALU
takes the old word that P3 read from the data array, or the result of the
atomic just ahead when both name the same word with the same size, applies the
operation and places the new word in a 64-bit result register. The merge of
that word into its 32 B sector happens after the register, outside the ALU, so
the loop from the result register back to itself is one cycle and one word
wide. One address can therefore take one atomic a cycle.

The ALU holds four blocks that work side by side on the same old word and
operand:

* ``rl_l2_atom_int`` for add, signed and unsigned min and max, and, or, xor,
  exchange and CAS, in 32 and 64 bits,
* ``rl_l2_atom_fadd`` with FP32 parameters for FP32 add,
* two more ``rl_l2_atom_fadd`` with FP16 parameters, one per lane of FP16x2
  add.

A one-hot AND-OR at the end picks one result, or keeps the register when no
atomic is in P4. Its selects come straight from ``i_aop`` and ``i_valid``, so
only one level of logic sits between the adders and the register.

The operations and their results are defined in the *Rillet-L2 interface
specification* (section "Requests", table of atomic operations). FP results
round to nearest even and keep subnormals, and every NaN result is the default
NaN (``0x7FC00000`` and ``0x7E00``), as SoftFloat 3 gives it when built for
RISC-V. Payloads never propagate, and exception flags are not produced.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_valid``
     - 1
     - An atomic is in P4 this cycle
   * - ``i_aop``
     - 4
     - Operation (``atomic_op_e``)
   * - ``i_asize``
     - 1
     - 0 for 32 bits, 1 for 64 bits. The FP operations ignore it and are
       always 32 bits
   * - ``i_forward``
     - 1
     - Take the old word from the result register instead of the array
   * - ``i_array_word``
     - 64
     - Old word read at P3, aligned to bit 0 (a 32-bit atomic uses bits 31:0)
   * - ``i_operand``
     - 64
     - Operand, or the swap value of a CAS
   * - ``i_compare``
     - 64
     - Compare value of a CAS
   * - ``o_old``
     - 64
     - Old word the ALU sees this cycle, returned to the requester
   * - ``o_result``
     - 64
     - New word of the last atomic, from the result register

``o_old`` is combinational. It is the forward multiplexer's output, so for a
32-bit atomic that reads the array, bits 63:32 are whatever the array word
held there. A 32-bit or FP atomic leaves bits 63:32 of ``o_result`` at zero.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Reset
     - Meaning
   * - ``result_r``
     - 64
     - none
     - New word of the last atomic, loaded only when ``i_valid`` is high

The result register holds data only and is not reset. The pipeline must raise
``i_forward`` only when the atomic just ahead in P4 or P5 wrote the same word
with the same size, which also means the register has been loaded since
reset. An idle cycle between two such atomics is fine, because the register
keeps its value while ``i_valid`` is low. Forwarding from an older atomic that
has already left P5 is not allowed, because a store or fill may have changed
the word since.

FP adder
--------

``rl_l2_atom_fadd`` is a dual-path adder with parameters ``EXP_W`` and
``FRAC_W``, so the same code serves binary32 and binary16. Every operand is
first given an effective exponent (1 for a subnormal) and a significand with
its hidden bit, and effective subtraction is the XOR of the signs. Both paths
run in parallel and the result picks one of them, or an infinity or the
default NaN when an operand is one.

The far path handles every effective addition, and every effective
subtraction whose exponents are two or more apart. Both significands are
shifted right by the exponent difference in each direction before the larger
operand is known, and the sign of the difference then picks the larger
operand and the aligned smaller one. Bits shifted out below the guard position
collapse into one sticky bit. We place a subtraction's operands one bit higher
than an addition's, so both produce a sum in [1, 4) in the same window and
need at most a one-bit right shift.

Rounding does not use an incrementer after the adder. The upper bits are added
twice, as the sum and the sum plus one, while a 3-bit adder on the low bits
adds the half-ulp for both possible normalisations. Its two carries pick the
upper sum for the [1, 2) case and for the [2, 4) case, and the top bit of the
first choice says which case holds. A tie is detected from the low bits alone
and clears the result's last bit. When rounding carries the significand to 2,
the [2, 4) case takes over and the exponent rises by one. An exponent that
reaches the all-ones value gives an infinity. For example, FP32
``0x3F800000 + 0x33800000`` (1.0 plus half an ulp) is an exact tie, the low
bits carry nothing, the last bit is already even, and the sum is
``0x3F800000``.

The near path handles effective subtractions with exponents at most one
apart, where most bits can cancel. It guesses which operand has the larger
exponent from the two low exponent bits alone, which is right whenever the
distance really is at most one. It computes both differences, a - b and b - a,
and for each a leading-one prediction from the operand bits, whose count may
be one short. The sign of a - b picks one difference and one count, the
difference is shifted left by the count, and one more position is taken when
the top bit is still clear. A mark at the position of the smaller exponent
limits the count, so a result that would go below the smallest normal
exponent stops there as a subnormal. The near path is exact and needs no
rounding. When the exponents are one apart and little cancels, the far path
is used instead, which rounds. For example, FP32
``0x3F800000 - 0x3F7FFFFF`` (1.0 minus the value just below it) leaves a
difference of one unit in the last place of the smaller operand, the count is
23 or 24, and the result is ``0x33800000``.

Exactly cancelling operands give +0, and -0 + -0 gives -0.

Timing
------

The loop runs from ``result_r`` through the forward multiplexer, the FP32 far
path and the result select back to ``result_r``. The figures below are from
the 1.0 sources, synthesized alone with ``make synth
SYN_DESIGN=rl_l2_atom`` (see *Synthesis and timing*). ``syn/report.py`` prints
the worst path of the design and of the output ports, but not the loop, so we
read the loop from the same netlist (``1_2_yosys.v``) and SDC with OpenSTA at
the slow corner (RVT, SS), by hand. It is the worst path of ``report_checks``
from the clock pins of every register, through the pins of ``u_fadd32``, to
the data pins of every register. In the netlist ``result_r`` is named after
the port it drives (``o_result[<bit>]$_DFF_P_``).

.. list-table::
   :header-rows: 1

   * - Path
     - Arrival (ps)
     - Slack (ps)
   * - ``result_r`` to ``result_r`` through the FP32 adder (the loop)
     - 1,652.6
     - +1,453.5
   * - ``i_forward`` to ``result_r`` through the FP32 adder (worst path)
     - 2,592.1
     - +514.0
   * - ``i_forward`` to ``o_old``
     - 1,152.8
     - +1,034.7

The worst path starts at an input because the constraints give every input
937.5 ps of external delay. In the bank, ``i_forward`` and the operands come
from P4 registers, and the array word comes from a macro with a registered
read, so these inputs will arrive much earlier than that. The loop has 33
cells and the worst path 35. The netlist has 9,112 cells, no macro and no
failing endpoint. These figures have no wire delay, so the margin has to be
checked again after placement.

Integration
-----------

``rl_l2_pipe_data`` instantiates the ALU once per bank, and the bank pipeline
note describes how atomics move through P0 to P5. Every control input is a
P4 register or a small decode of one, and the forward decision is taken at P2
and registered twice, so the integration adds nothing to the loop from
``result_r`` back to itself.

.. list-table::
   :header-rows: 1

   * - Port
     - Connected to
   * - ``i_valid``
     - The pass in P4 is an atomic that was performed (``ACT_ATOMIC``)
   * - ``i_aop``, ``i_asize``
     - The P4 descriptor
   * - ``i_forward``
     - ``forward`` of the P4 pass, set at P2 when the pass right ahead (now
       in P5) is a performed atomic on the same line, word and size
   * - ``i_array_word``
     - The sector column read at P3, through a sector and a word multiplexer
       whose selects are P4 registers
   * - ``i_operand``, ``i_compare``
     - Two 64-bit registers loaded at P3 from the payload, the compare value
       from the other sector of the half
   * - ``o_old``
     - The response register, placed in the word's lanes
   * - ``o_result``
     - Merged into the sector at P5, in front of the macro's write data

The pipeline forwards only from the atomic right ahead. It never relies on the
register keeping its value over an idle cycle, because by then the older
atomic has written the array and the next one reads the array instead.

Inside the bank the array word passes the most logic on its way to the ALU.
It starts at the row select register of the data macro wrapper (``rl_ram_sp``) and
passes the wrapper's 4:1 macro multiplexer and the sector and word
multiplexers of ``rl_l2_pipe_data`` before the forward multiplexer. The paths
around the ALU have not been timed inside ``rl_l2_bank`` on the release
sources. ``make synth SYN_DESIGN=rl_l2_bank`` reports only the bank's worst
path (see *Synthesis and timing*).

Assertions
----------

``rl_l2_atom`` checks that a valid atomic has a defined operation and known
controls, that ``i_forward`` is raised only after the register has been
loaded, that the register holds without ``i_valid``, and that 32-bit and FP
results leave the upper half at zero. ``rl_l2_atom_fadd`` checks, once its
inputs have settled, that a near result is normalised unless it is subnormal
and lost no bit, that a far result's hidden bit agrees with its exponent, and
that every NaN it produces is the default NaN.

Verification
------------

The unit testbench is cocotb on Verilator with assertions on and random
initial state. It drives one operation a cycle, checks ``o_old`` once the
inputs have settled and ``o_result`` after the clock edge, and feeds noise into
bits 63:32 of every 32-bit operand and into every input of idle cycles. FP
sums are expected from softfloatpy with its default settings, and integer
results from a Python model written from the operation definitions.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``test_fp32_directed``
     - 81 FP32 edge cases, each also swapped and negated: subnormal inputs
       and results, ties, massive cancellation, overflow to infinity,
       infinities of both signs, signed zeros, quiet and signalling NaNs with
       payloads
   * - ``test_fp16x2_directed``
     - The same cases in binary16, each run once in each lane
   * - ``test_default_nan``
     - Logs the NaN patterns softfloatpy gives and runs them through the ALU
   * - ``test_fp32_random``
     - 100,000 FP32 sums with operands biased towards near cancellation,
       alignment edges and subnormals, a quarter of them forwarded
   * - ``test_fp16x2_random``
     - 100,000 FP16x2 sums with both lanes random, a quarter forwarded
   * - ``test_int_directed``
     - Every integer operation in both sizes on boundary values, and CAS
       words that match only in their low half
   * - ``test_int_random``
     - 20,000 random integer operations in both sizes, a quarter forwarded
   * - ``test_forward_chain``
     - 200 chains of up to 40 back-to-back atomics to one word, with idle
       gaps, whose old values must equal a serial chain computed without the
       RTL

``make unit-atom`` runs them. The seeds are fixed, ``ATOM_SEED`` overrides
them, and ``ATOM_FP_RANDOM`` and ``ATOM_INT_RANDOM`` set the number of random
vectors.

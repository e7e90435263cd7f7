Synthesis and timing
====================

We synthesize Rillet-L2 with OpenROAD-flow-scripts (ORFS) on ASAP7 and time
the netlist at the slow corner before placement. The design has one clock,
``i_clk`` at 320 MHz (3125 ps), and ASAP7 works in picoseconds, so every figure
below is in ps. The goal at this stage is to find long paths early, while they
can still be pipelined in the RTL. Failing paths are fixed in the RTL and never
by relaxing the clock.

Running it
----------

``make synth`` runs the stock ORFS synthesis on the whole top and then prints
cell count, macro count and worst setup slack for every unit. A single unit is
synthesized alone by naming it, for example ``make synth SYN_DESIGN=rl_l2_bank``.
The flow reads the sources listed in ``rtl/rl.f`` with ``SYNTHESIS`` defined,
so the RAM wrappers build their arrays from macros.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``SYN_DESIGN``
     - ``rl_top``
     - Module to synthesize, passed to ORFS as ``DESIGN_NAME``
   * - ``SYN_BUILD``
     - ``$(BUILD)/synth``
     - ORFS work folder (results, reports, logs)
   * - ``SYN_CORES``
     - 2
     - Threads given to the flow

``syn/config.mk`` is the ORFS design configuration. It takes the repository
root from ``RL_ROOT`` and the platform files from ``PLATFORM_DIR``, so it holds
no paths of its own. ``RL_FILE_LIST`` can point it at another source list with
the same relative paths, which is handy for a unit not yet listed in
``rtl/rl.f``.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Why
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL is SystemVerilog with packages and packed structs
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - Logic is mapped once, by the ORFS ABC pass at the clock period
   * - ``SYNTH_HIERARCHICAL``
     - 1
     - Units keep their boundaries, so timing can be grouped by instance
   * - ``ADDER_MAP_FILE``
     - empty
     - Adders are left to the generic Yosys mapping
   * - ``CORNER`` / ``CORNERS``
     - ``WC`` / ``WC BC``
     - Synthesis and timing at the slow corner, fast corner kept for hold
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - fakeram7_256x256, fakeram_256x128, fakeregfile_64x64
     - Macro views from the platform's ``lef`` and ``lib/NLDM`` folders
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - Keep-out around macros (µm) for layout
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The fake macros have no layout

With ``SYNTH_HIERARCHICAL`` set, ORFS keeps every module above the platform's
keep size (1,000 NAND2 equivalents) and flattens the rest into its parent. The
tiles, the crossbar, the banks and the port multiplexers are all above it.
``syn/asap7_macros.sv`` is not given to the flow, because ORFS black-boxes the
macros from their Liberty files.

The RAM wrappers pick macros by shape. For example, ``rl_ram_sp`` with 1024
words of 256 bits becomes four fakeram7_256x256 macros behind a 256-bit, 4:1
read multiplexer of about 2,000 cells.

Constraints
-----------

``syn/constraints.sdc`` serves the whole top and every unit, because it only
names ``i_clk`` and ``i_rst_n`` and finds the other ports itself.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
     - Reason
   * - Clock ``i_clk``
     - 3125 ps
     - 320 MHz
   * - Input delay, max
     - 30 % (937.5 ps)
     - The neighbor launches from a flop and keeps 30 % of the cycle for its
       clock-to-Q, wiring and a level of logic
   * - Input delay, min
     - 5 % (156.25 ps)
     - Earliest change is the neighbor's clock-to-Q plus a short wire
   * - Output delay, max
     - 30 % (937.5 ps)
     - The neighbor captures at a flop after the same 30 % of its own, which
       leaves 40 % for a path straight through a unit
   * - Output delay, min
     - -2 % (-62.5 ps)
     - The neighbor's hold time plus the clock skew between blocks

Delays apply to every data port. The clock and reset ports get none.

There is one timing exception. ``i_rst_n`` is a false path. The reset reaches
every control register and gets its buffer tree only during placement, so its
delay in an unplaced netlist means nothing. Note that this exception is carried
into the layout SDC, where the buffered reset has to be timed again.

Before placement there is no wire delay and no clock skew, so a small positive
slack here is no promise for layout.

Reading the reports
-------------------

``syn/report.py`` runs after the flow. It loads the synthesized netlist
(``1_2_yosys.v``) and the synthesis SDC into OpenSTA with the slow-corner
Liberty files, which it takes from the ``vars.tcl`` that ORFS writes. It then
groups every timing endpoint (register and macro data pins) by the top-level
instance that holds it and runs ``report_checks -to`` on each group. Output
ports form a group of their own, and registers that sit in the top module
itself form another. The full paths go to ``rl_timing.rpt`` next to the ORFS
reports.

Yosys maps each kept module on its own, so a net that leaves one module and
fans out inside a child is not buffered before placement. A write mask that
reaches 256 macro pins inside ``rl_ram_1r1w`` is an example, and it can show
several nanoseconds of delay on a single stage. The script prints the largest
fanout on every worst path, so that such a path can be told apart from a deep
one. Placement buffers these nets.

Cell and macro counts come from the Yosys statistics (``synth_stat.txt``). The
script adds up each unit's submodules and checks the sum against the Yosys
hierarchy total. It prints one row per unit and the worst path of each group,
with its start point, end point, logic depth and the units it passes through.

The script fails when a report is missing or a section cannot be read, and
``make synth`` passes ``--expect`` so that it also fails if a tile, the
crossbar, a bank or a port multiplexer was flattened away. A negative slack is
printed but does not fail the run.

Results
-------

Figures are from ``make synth SYN_DESIGN=<unit>`` at the slow corner before
placement. Every unit is synthesized alone, with its ports constrained as if
they were the ports of the top.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Macros
     - Worst setup slack (ps)
   * - ``rl_l1``
     - 117,693
     - 6
     - 1110.2
   * - ``rl_xbar``
     - 520,146
     - 0
     - 1506.9
   * - ``rl_l2_bank``
     - 222,089
     - 39
     - -3335.6
   * - ``rl_mem_mux``
     - 3,260
     - 0
     - 1032.1

L2 bank
~~~~~~~

The bank row comes from ``make synth SYN_DESIGN=rl_l2_bank``. Like every
figure here it is taken before placement and covers setup checks at register
and macro data pins and at the output ports. Hold was not checked. The report
splits it by unit as follows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Worst setup slack (ps)
   * - ``u_pipe``
     - 137,615
     - 31
     - 627.0
   * - ``u_mshr``
     - 64,413
     - 8
     - -3335.6
   * - ``u_wt``
     - 20,060
     - 0
     - 1926.2
   * - Output ports
     -
     -
     - 1691.8

The negative slack is an unbuffered-fanout artefact. All 384 failing endpoints
(256 write-mask pins of the fill storage macros and 128 MSHR state bits) lie
behind one net. Fill storage writes one 256-bit sector into a 512-bit row, so
its write mask is just the low bit of the beat's sector and the inverse of
that bit, and each of the two drives 256 mask pins inside ``rl_ram_1r1w``.
Yosys leaves both nets unbuffered, and their two driving cells take 1409 ps
and 3477 ps. The state bits fail only because Yosys feeds them from the same
two cells. ``report.py`` shows a largest fanout of 263 on this path, while no
other path of the bank comes close to failing.

We checked the artefact in two ways, both by hand outside ``make synth``:

* In OpenSTA, with the 512 mask pins disconnected from their nets as if an
  ideal buffer tree drove them, nothing fails. The worst slack is 578.6 ps and
  the total negative slack is zero. The mask bit is ready at 1364 ps, and the
  macro needs it 50 ps before the clock edge, which leaves about 1.7 ns for its
  buffer tree and wires.
* OpenROAD's ``repair_design`` with a maximum fanout of 16, run on the
  synthesized netlist with every cell placed at one point so that wires cost
  nothing, inserts 2,924 buffers. The worst slack becomes 198.6 ps, still on
  the mask, and the total negative slack is zero. With every load in one spot
  the resizer builds a chain of about 20 buffers instead of a tree, so this
  figure overstates what buffering costs.

Note that the path starts at ``i_r_valid`` with the 30 % input delay. In the
top, ``i_r`` comes from the R register of the DRAM port multiplexer, so the
real path has more room.

The worst real path starts at ``i_gen`` and runs through the generation
checks and the P2 decision into the MSHR state. It has 35 cells, a largest
fanout of 10 and 578.6 ps of slack. The worst path between registers starts at
the P2 line address, goes through the lookup of the 32 MSHRs, the decision and
the allocation, and ends at the MSHR state. It has 46 cells and 852.7 ps of
slack. These margins are before wiring, and they are what placement has to
keep.

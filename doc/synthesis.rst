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
   * - ``SYN_SIZE``
     - empty (the product)
     - Reduced size set of ``rl_pkg``, for example ``RL_LAYOUT`` (see Layout
       sizes), passed to ``syn/config.mk`` as ``RL_SIZE``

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
keep size (1,000 NAND2 equivalents) and flattens the rest into its parent.
A kept child does not count towards its parent's size, so a wrapper with
little logic of its own is flattened even when its children are kept. In the
whole top this happens to ``rl_l1``, ``rl_xbar`` and ``rl_l2_bank``. Their
children stay, for example ``g_tile[0].u_l1.u_core`` or
``u_xbar.g_rsp_port[2].u_rsp_port``, and ``syn/report.py`` gathers them again
into their unit. The port multiplexers and ``rl_csr`` are kept as they are.
``syn/asap7_macros.sv`` is not given to the flow, because ORFS black-boxes the
macros from their Liberty files.

The RAM wrappers build an array of more than 4,096 bits from macros and keep a
smaller one in flops. They pick macros by shape. For example, ``rl_ram_sp``
with 1024 words of 256 bits becomes four fakeram7_256x256 macros behind a
256-bit, 4:1 read multiplexer.

Constraints
-----------

``syn/constraints.sdc`` serves the whole top and every unit, because it only
names ``i_clk`` and ``i_rst_n`` and finds the other ports itself. The blocks
of ``make pnr`` also read their seam budgets from a table (see Seam budgets).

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
     - 5 % (156.25 ps), from the clock tree on plus the tree latency
     - Earliest change is the neighbor's clock-to-Q plus a short wire, and in
       layout also the latency of the clock tree that the neighbor's flop
       shares with the block
   * - Output delay, max
     - 30 % (937.5 ps)
     - The neighbor captures at a flop after the same 30 % of its own, which
       leaves 40 % for a path straight through a unit
   * - Output delay, min
     - -2 % (-62.5 ps)
     - The neighbor's hold time plus the clock skew between blocks

Delays apply to every data port. The clock port gets none, and the reset port
gets them only in layout.

In layout the clock is propagated, so a block's flops capture a tree latency
after the ideal edge from which the port delays count. A neighbor's flop hangs
off the same tree and launches that much later as well. Without that latency
on the inputs, the hold repair after the clock tree would buffer every input
bit for all of it. ``make pnr`` therefore runs the clock tree step's timing
repair itself (``SKIP_CTS_REPAIR_TIMING`` and the flow's ``POST_CTS_TCL``
hook, ``syn/pnr_cts.tcl``). Before the repair it adds three quarters of the
smallest clock latency at the block's flops, over both corners and rounded
down to a whole picosecond, to the earliest change of every input that comes
from outside the unit, and writes
that latency to ``4_rl_io_latency.rpt``. The quarter left is room for routing,
which still changes the tree. Setup checks and the outputs to outside the
unit are unchanged. The seams to other blocks count from the clock at the
block's earliest register instead (see Seam budgets). A block without registers (``rl_l2_pipe_decide``) has no
tree, and its ports get no latency.

Routing can still shorten the tree by more than that quarter. The final report
step therefore times hold once more with the routed parasitics, with every
input from outside the unit changing 5 % of the period plus the smaller of
two latencies after the edge: the one given after the clock tree and the
smallest latency of the routed tree over both corners. A block must have no negative hold slack at
either corner in that timing as well. When the routed tree is the longer one,
the timing is that of the flow's own final report, so the check is never
looser than the latency the repair used.

There is one timing exception, and it applies before placement only.
``i_rst_n`` is a false path in synthesis, because the reset reaches every
control register and gets its buffer tree only during placement, so its delay
in an unplaced netlist means nothing. ``make pnr`` sets ``RL_RESET_TIMED``, and
the same SDC then gives the reset the input delays of a data port instead, so
from the floorplan on it is timed like any other input.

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
fans out over every macro column of an ``rl_ram_1r1w`` is an example. The
script prints the largest fanout on every worst path, so that such a path can
be told apart from a deep one. Placement buffers these nets. The fill storage
of the L2 MSHR file avoids them by design: every beat writes a whole row of
one column under that column's write enable, with no mask.

Cell and macro counts come from the Yosys statistics (``synth_stat.txt``). The
script adds up each unit's submodules and checks the sum against the Yosys
hierarchy total. It prints one row per unit, where a unit gathers the kept
instances under one flattened wrapper (``g_tile[0].u_l1`` holds
``g_tile[0].u_l1.u_check``, ``.u_scope`` and ``.u_core``) and takes the worst
slack among them. Then comes the worst path of each group, with its start
point, end point, logic depth and the instances it passes through.

Below that come every endpoint with negative slack, each with the start point
of its worst path and its slack (``report_checks -slack_max 0 -format
summary``), and a table of every kept module in hierarchy order. The table
gives each module's own cells, flops and macros, which exclude its kept
submodules, and then the totals with them. Flops are the ASAP7 ``DFF``,
``SDF``, ``ASYNC_DFF``, ``DHL`` and ``DLL`` cells. With the slang front end
every instance of a module becomes a module of its own, named after its
instance path (for example ``rl_l1_mshr$rl_l1.u_core.u_mshr``), so the table
also reads as an instance tree.

The script fails when a report is missing, a section cannot be read, a line
of the failing-endpoint list cannot be parsed, or the worst slack is negative
while no failing endpoint is listed. For the whole top ``make synth`` passes
``--expect``, so that the script also fails if no kept instance is left of a
tile, the crossbar, a bank, a port multiplexer or the register block. A
negative slack is printed but does not fail the run.

Layout
------

``make pnr`` lays out one L2 bank and one L1 tile block by block, at the
reduced sizes described below. Each block goes through the rest of the stock
ORFS flow on its own: floorplan with automatic macro placement, placement,
clock tree, global and detailed routing, and the flow's final report, which
times the block at both corners with parasitics extracted by OpenRCX. Every
block reads the same ``syn/config.mk`` and ``syn/constraints.sdc`` as ``make
synth``, and the SDC adds the block's seam budgets (see Seam budgets). After
synthesis every path from an input of the block to an output must fit
between its budgets before the layout starts (see Seam budgets). The target
runs outside CI, tries every block even after one has failed, and fails at
the end if any block failed its flow, that check or its figures. No GDS is
written.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PNR_DESIGN``
     - The blocks of the bank, then those of the tile (see Blocks)
     - Modules laid out, one after the other
   * - ``PNR_BUILD``
     - ``$(BUILD)/pnr``
     - Work folder, with one subfolder per block
   * - ``PNR_CORES``
     - 2
     - Threads given to the flow

A single block is laid out by naming it, for example ``make pnr
PNR_DESIGN=rl_l2_wt``. The layout settings of ``syn/config.mk`` are few. The
core is sized for 40 % utilization of cells and macros together
(``CORE_UTILIZATION``), placement aims at the platform's density of 0.60, and
macros keep a 2 µm halo. ``RL_RESET_TIMED`` switches the reset from a false
path to a timed input (see Constraints), and ``POST_FINAL_REPORT_TCL`` adds
``syn/pnr_figures.tcl`` to the final report step.

Some blocks need a floorplan of their own, which ``syn/config.mk`` sets by
``DESIGN_NAME``. Each of them has a die of a fixed size (``DIE_AREA``) with
the core 1 µm inside it (``CORE_AREA``) instead of ``CORE_UTILIZATION``.

.. list-table::
   :header-rows: 1

   * - Block
     - Die (µm)
     - Macros
     - Reason
   * - ``rl_l2_pipe_front``
     - 100 x 100
     - None
     - The 3,865 port bits need 371 µm of die edge at the pin placer's spacing of
       two tracks, far more than the perimeter of a die at 40 % utilization
   * - ``rl_scope``
     - 110 x 110
     - The ten of the parking table, placed by ``syn/rl_scope_macros.tcl``
       (``MACRO_PLACEMENT_TCL``)
     - Global routing failed at 40 % with the macros of the automatic
       placement
   * - ``rl_l2_pipe_stage``
     - 110 x 110
     - The eleven of the tag array, placed by
       ``syn/rl_l2_pipe_stage_macros.tcl``
     - 3,735 port bits. At 40 % the automatic placement put the macros in two
       rows 3 µm from the top and bottom edges, and global routing did not
       clear its overflow
   * - ``rl_l1_data``
     - 130 x 210
     - The four of the data array, placed by ``syn/rl_l1_data_macros.tcl``
     - Global routing failed at 40 % with the macros of the automatic
       placement
   * - ``rl_l2_pipe_data``
     - 205 x 205
     - The four data columns and the byte-valid array, placed by
       ``syn/rl_l2_pipe_data_macros.tcl``
     - The automatic placement put the macros along the bottom edge under
       the ports, one data column with its 523 pins 4 µm from the back of
       the next
   * - ``rl_l1_fill``
     - 70 x 70
     - None
     - The 2,272 port bits need more than the 2,220 pin positions of the die
       at 40 % utilization (55 µm a side)

The four scripts place macros as back-to-back pairs, one as placed (R0) and
one mirrored (MY) on its right, so that both pin edges of a pair face outwards
into a channel of standard cells. A fakeregfile_64x64 is 8.36 x 28 µm with its
208 signal pins on its left edge in R0, and a fakeram7_256x256 is 33.25 x
84 µm with its 523 signal pins on its left edge. In ``rl_scope``, ``rl_l2_pipe_stage`` and ``rl_l1_data`` every pin
edge faces at least 12 µm of standard cells and every macro stands at least
12 µm inside the core's edge, so no port sits over a macro. Each script fails
if the block has another number of macros than it places.

* ``rl_scope`` has five pairs, three with their lower edge at 14 µm (left
  edges at 14, 47 and 80 µm) and two at 66 µm (30 and 63 µm). Neighboring
  columns of the parking table go into one pair.
* ``rl_l2_pipe_stage`` finds its macros by instance name
  (``u_tags/g_macro.g_row[0].g_col[N].u_macro``) and places them in column
  order, three pairs in a row from 14 µm up and two pairs and the last column
  in a row from 68 µm up. In both rows the slots start at 14, 47 and 80 µm.
  The last column has no partner and keeps its pins to the left.
* ``rl_l1_data`` has two pairs stacked in one column, from 15 µm and 111 µm
  up, with the left edge of each pair at 31 µm, so that each pin edge faces a
  channel of about 30 µm.
* ``rl_l2_pipe_data`` has its four data columns as two pairs stacked in one
  column, from 15 µm and 106 µm up with the left edge of each pair at 35 µm,
  and the byte-valid array at 150 µm from the left and 106 µm up in R0, so
  that its pins face the wide channel to the right of the lower pair.

Layout sizes
~~~~~~~~~~~~

A full tile and a full bank (see Units alone) are several times the size of
the largest block laid out on a 24 GiB machine (see Layout runs).
``make pnr`` therefore builds every block with ``RL_LAYOUT`` defined, which
selects the layout size set of ``rl_pkg``. A size set changes counts only, and
every width and index derived from a count follows it. Every structure,
pipeline stage, macro kind and datapath width stays. That means 64 B beats,
128 B lines, 40-bit addresses, 16 L2 ways, the 6-bit warp field and every port
width. The logic that looks up, picks from or counts the entries of a
structure is shallower with fewer entries, though, so the layout sizes shorten
some paths. The change is largest in the scope engine, whose per-warp tables,
picks and counters shrink with ``N_WARP`` (table below), and which holds the
worst path of the tile and of the whole top at the product sizes (see Whole
top and Units alone). The layout sizes therefore reduce the logic depth of the
scope engine, and its full-size paths are timed only before placement
(``make synth``). A third set, ``RL_FORMAL``, is the smallest one in which
requests still collide, for proofs of single units. ``make lint`` checks both
reduced sets, and ``make test`` runs the tile and bank suites once more at the
layout sizes (``unit-l1-layout``, ``unit-l2-layout``).

.. list-table::
   :header-rows: 1

   * - Count
     - Product
     - ``RL_LAYOUT``
     - ``RL_FORMAL``
   * - Warps (``N_WARP``)
     - 48
     - 8
     - 2
   * - L1 sets (``L1_SETS``)
     - 64
     - 64
     - 4
   * - L1 MSHRs and merge slots each
     - 32, 8
     - 8, 4
     - 4, 2
   * - L1 crossbar request queue (``L1_XQ_DEPTH``)
     - 4
     - 2
     - 2
   * - L2 sets (``L2_SETS``)
     - 64
     - 16
     - 4
   * - L2 MSHRs, write-back entries
     - 32, 4
     - 16, 2
     - 4, 2
   * - Replay queue, payload entries
     - 48, 4
     - 12, 4
     - 6, 2
   * - Write-through entries
     - 8
     - 4
     - 2
   * - Crossbar request and response queues
     - 4, 6
     - 4, 6
     - 2, 2

Some counts follow from the macros and the rules of the pipeline.

* The L1 keeps its 64 sets, because its data array is one 256-row
  fakeram7_256x256 per sector column, 64 sets of four ways. The L2 data array
  at 16 sets is one such macro per column instead of four, so the bank loses
  the 4:1 row multiplexer behind the macros, which is the one structure that
  the layout does not have.
* 16 L2 MSHRs keep the fill storage in fakeregfile_64x64 macros. At 8 its two
  columns would hold 4,096 bits each, which the RAM wrapper keeps in flops.
  The L1 merge list at 8 MSHRs of 4 slots is 576 bits and sits in flops,
  like every other array of 4,096 bits or less.
* The L2 input takes a beat only while the replay queue has 5 free entries
  (two beats in its FIFO and three new requests in P1 to P3), so the
  replay queue must be deeper than 5. ``RL_FORMAL`` uses 6.
* A bank sends a response only with credits for two beats, so
  ``XRSP_DEPTH`` is at least 2.
* The layout set keeps the 4 payload entries of the bank's input, because
  one atomic a cycle to one address needs all four.
* Streaming misses from a 200-cycle memory needs about 23 lines in flight
  per bank, so 16 MSHRs cannot keep a DRAM port 85 % busy. The bank suite's
  streaming test (``test_stream``) is marked as expected to fail at the
  layout sizes.
* The tile's response line buffer keeps 4 lines in every size set. P1 and P2
  reserve their lines before they push, so a hit a cycle needs room for the
  line being drained and the two behind it, and the room check is strict.

The RAM wrappers leave the top rows of a macro unused when an array is
shallower than one macro, for example the 16-row tag array of the bank or the
16-row parking register file of a tile with 8 warps.

The two layout-size suites are the product's tile and bank suites built with
``RL_LAYOUT`` (``--size`` of the unit runner). The tests read the counts of
their build from ``rl_pkg`` through ``dv/unit/sizes.py``, so no count is
repeated in Python, and fold warps, tags and set numbers into those the build
has, so that keys stay distinct.

``make synth SYN_DESIGN=<unit> SYN_SIZE=RL_LAYOUT`` synthesizes a unit at the
layout sizes. Both units stay large even there, because many of their cells
sit in structures whose size depends on no count. In the tile these are the
request checker, P0 to P2, the fill stage and the response line buffer. In
the bank they are the pipeline stages with the data stage and the atomic ALU,
the input FIFO and the four payload lines.

Blocks
~~~~~~

``make pnr`` lays out the kept modules of each unit as blocks of their own. A
block is the module as the unit instantiates it. Every block takes its
parameters from ``rl_pkg`` or has the defaults that its unit passes, so the
flow needs no parameter of its own. The bank's blocks are those of bank 0.
The macros below are those at the layout sizes, and each block's cells after
synthesis are given with its layout under Layout runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Block
     - Contents
     - Macros
   * - Bank
     - ``rl_l2_wt``
     - Write-through unit with its line queue
     - 0
   * - 
     - ``rl_l2_mshr``
     - MSHR entry table, read side, fill storage, write-back buffer
     - 8
   * - 
     - ``rl_l2_pipe_front``
     - Response credits, P0 choice, P1 tag compare
     - 0
   * - 
     - ``rl_l2_pipe_decide``
     - P2 decision (no registers)
     - 0
   * - 
     - ``rl_l2_pipe_replay``
     - Replay queue
     - 0
   * - 
     - ``rl_l2_pipe_input``
     - Input FIFO and payload buffer
     - 0
   * - 
     - ``rl_l2_pipe_data``
     - Data stage with the atomic ALU, data and byte-valid arrays
     - 5
   * - 
     - ``rl_l2_pipe_stage``
     - Initialization walk, P1 to P6 registers with the P2 copies, pseudo-LRU
       bits, tag array, window kind, generation and installed flag of every
       MSHR
     - 11
   * - Tile
     - ``rl_l1_check``
     - Request checker with its fence register
     - 0
   * - 
     - ``rl_scope``
     - Scope engine with its order and parking tables
     - 10
   * - 
     - ``rl_l1_lookup``
     - P0 to P2 with the tag array
     - 2
   * - 
     - ``rl_l1_mshr``
     - MSHR file
     - 0
   * - 
     - ``rl_l1_fill``
     - Fill stage
     - 0
   * - 
     - ``rl_l1_rsp``
     - Response line buffer and CU response register
     - 0
   * - 
     - ``rl_l1_xreq``
     - Crossbar request build and queue, pipeline view for the scope engine
     - 0
   * - 
     - ``rl_l1_data``
     - Data array
     - 4

Every cell of the two units sits in a block. ``rl_l2_pipe``, ``rl_l2_bank``,
``rl_l1_core`` and ``rl_l1`` hold only instances and their connections. We cut
these seams in the RTL rather than use the flow's ``BLOCKS`` mechanism, which
lays out a parent with its children's abstracts, because every block can then
be laid out by a ``make pnr PNR_DESIGN=<block>`` of its own, at the same time
as the others, and no block has to wait for the others' abstracts.
``rl_l1_data`` holds little logic besides its four macros, so a synthesis of
the whole tile may flatten it into ``rl_l1_core``.

The end-to-end paths of both units are timed before placement by ``make
synth SYN_DESIGN=rl_l1`` and ``SYN_DESIGN=rl_l2_bank`` (see Units alone). In
layout each block is timed against its seam budgets.

Seam budgets
~~~~~~~~~~~~

A path from one block into another must fit in one cycle of the assembled
unit. Every seam, an output bit of one block that drives inputs of other
blocks, therefore splits the 3,125 ps cycle at a boundary time *b* after the
clock of the flops on both sides. The driving block gets an output delay of
3,125 ps − *b* on that bit and every receiving block an input delay of *b*.
Both sides take 1 % of the cycle (31.25 ps) after the clock as the earliest
change, that is an output min delay of −31.25 ps and an input min delay of
31.25 ps. This is about the clock-to-output delay of the fastest flop at BC
(32 ps), so a registered output meets it and an input can rely on it.

These times count from each block's own clock tree, on inputs and outputs
alike. Before the clock tree the clock is ideal and they count from the
ideal edge. After it, ``syn/pnr_cts.tcl`` gives every seam delay, max and
min, the clock pin of the block's register with the smallest latency as its
reference (``-reference_pin``), so the times count from the clock at that pin
at each corner and follow it through routing. The trees of the blocks are
built apart and their latencies differ (33 ps in ``rl_l2_pipe_front`` against
127 ps in ``rl_l2_pipe_stage``), so the tile or bank that puts the blocks
together must balance its clock at each block's earliest register, as a
top-level clock tree does for hard macros. In that frame the two sides of a
seam split one cycle and assume the same earliest change. No layout of an
assembled tile or bank was made, so the balance is a rule for that assembly
and is not checked here. A block without registers (``rl_l2_pipe_decide``)
keeps the ideal edge as its reference.

Each block has a table of its seam bits and their boundary times under
``syn/budgets``. The SDC reads the table of ``DESIGN_NAME`` after the
top-level budgets when ``RL_SIZE`` is ``RL_LAYOUT``, so the ports that a block
shares with its unit keep those budgets. The whole top and the two units have
no table. The tables are generated by ``make budgets``, which synthesizes
``rl_l1`` and ``rl_l2_bank`` at the layout sizes under ``BUDGET_BUILD``
(default ``$(BUILD)/budgets``) and runs ``syn/budgets.py``. This synthesis
keeps every module (``SYNTH_MINIMUM_KEEP_SIZE=0``), because the platform's
default flattens ``rl_l1_xreq``, ``rl_l1_data`` and ``rl_l2_mshr`` into their
parents.

The script times each unit in OpenSTA with the slow-corner Liberty files, the
SDC and an ideal clock, with two allowances for what synthesis does not see.
Every path launched at a register starts 200 ps late, for the launching clock
tree (up to 199 ps in the block layouts), and every net from one block into
another takes 150 ps, for the port buffers and the wire on both sides. The
seam lies halfway along that net, at the driver's arrival *a* plus 75 ps. We
then stretch the whole unit by one factor until the seam with the least slack
*s* fills the cycle:

.. code-block:: text

   b = (a + 75) * 3125 / (3125 - s_least)

One factor for the whole unit keeps every path consistent. A block gets at
least its delays in the unit's synthesis between its budgets, also on a path
that passes through it, and a block that passes a path on from one seam to the next gets
a crossing of its own as well. The driver thus gets at least its arrival plus
275 ps and the receiver its synthesized delay plus 75 ps. For example,
``rl_l2_pipe_decide`` gets 2,086.0 ps from ``i_p4[239]`` (input delay
417.8 ps) to ``o_pass[29]`` (output delay 621.2 ps), where the block's worst
path took 1,619 ps in its layout with the earlier 30 % budgets.

A few seams are special.

* A seam driven by a tie cell never changes. Its receivers do not time it
  (``set_false_path``) and give it no tree latency. These are 1,029 bits of
  the error response in the tile (515 from ``rl_l1_check`` into ``rl_scope``
  and 514 from ``rl_scope`` into ``rl_l1_rsp``) and 5 bits of
  ``rl_l2_pipe_front``'s ``i_input_desc``.
* A seam with no timed load keeps the driver's top-level share, with *b* at
  70 % of the cycle or later.
* An output that also leaves the unit keeps an output delay of at least 30 %.

.. list-table::
   :header-rows: 1

   * - Unit
     - Seams
     - Input bits
     - Least slack (ps)
     - Stretch
     - Smallest and largest *b* (ps)
   * - ``rl_l1``
     - 4,999
     - 5,096
     - 208.9
     - 1.072
     - 401.9 and 2,537.8
   * - ``rl_l2_bank``
     - 9,814
     - 12,678
     - 204.3
     - 1.070
     - 400.1 and 2,696.1

The tables come from the unit's synthesis, and a block synthesized alone
can differ from its part of the unit. When the unit's synthesis finds that a
block output does not depend on an input, it leaves no path between them,
and the two boundary times need not leave room for one. The block alone may
keep that path, and its budgets then give it less than its delay. This
happened in ``rl_l1_lookup``, whose forward decision was written through
the allocation stall. The former tile tables of ``make budgets`` gave
``o_forward`` a boundary of 709.5 ps and ``i_look_full`` one of 1,696.9 ps,
the lookup alone kept a path between them, and ``make pnr
PNR_DESIGN=rl_l1_lookup`` missed setup by 1,248.8 ps on it. The lookup now
writes its read, merge, forward and retire decisions without the stall
terms (L1 tile note, Request path), and ``make pnr`` checks each block for
such paths before its layout. After the block's synthesis it runs
``syn/budgets.py --check``, which times that netlist with the block's SDC
and table and fails the block when a path from an input to an output has
negative slack. On the former lookup the check gives −1,254.6 ps. It also
fails when the synthesized SDC does not hold the block's present table, as
it can in a work folder synthesized before ``make budgets`` last changed
the table.

The table below gives the worst such path of every block at the present
sources, before placement. The tile's figures are from the check in ``make
pnr``. The bank's blocks were synthesized by the same flow step, and the
check was run on those netlists with ``syn/budgets.py --check``, because
most of their layouts were made before ``make pnr`` ran it. The second run
of ``rl_l2_mshr``, made after, gave the same figure in ``make pnr``. A path
with little slack here can still miss after layout, where its wires and
port buffers are added (``rl_l2_pipe_front`` and the first run of
``rl_l2_mshr`` in Layout runs).

.. list-table::
   :header-rows: 1

   * - Block
     - Outputs reached from an input
     - Worst slack (ps)
     - Worst path
   * - ``rl_l2_wt``
     - 1
     - +181.2
     - ``i_lookup_laddr[9]`` to ``o_lookup_hit``
   * - ``rl_l2_mshr``
     - 28
     - +160.9
     - ``i_lookup_laddr[4]`` to ``o_lookup_held_ways[10]``
   * - ``rl_l2_pipe_front``
     - 858
     - +47.9
     - ``i_replay_desc[58]`` to ``o_issue[12]``
   * - ``rl_l2_pipe_decide``
     - 299
     - +165.4
     - ``i_p2[109]`` to ``o_pass[150]``
   * - ``rl_l2_pipe_replay``
     - 89
     - +96.2
     - ``i_credit_two[1]`` to ``o_pick_idx[0]``
   * - ``rl_l2_pipe_input``
     - 2,180
     - +63.4
     - ``i_free_valid`` to ``o_cand[8]``
   * - ``rl_l2_pipe_data``
     - 1,299
     - +102.5
     - ``i_p5[237]`` to ``o_wt_push[286]``
   * - ``rl_l2_pipe_stage``
     - 12
     - +169.3
     - ``i_mshr_release`` to ``o_fill_done_valid``
   * - ``rl_l1_check``
     - 1
     - +1,125.5
     - ``i_rst_n`` to ``o_cu_req_ready``
   * - ``rl_scope``
     - 669
     - +166.3
     - ``i_err_rsp[515]`` to ``o_slot_rsp[515]``
   * - ``rl_l1_lookup``
     - 11
     - +165.9
     - ``i_look_full`` to ``o_clear_take``
   * - ``rl_l1_mshr``
     - 12
     - +179.9
     - ``i_look_missing[2]`` to ``o_look_merge``
   * - ``rl_l1_fill``
     - 1,053
     - +189.9
     - ``i_mshr_blocked[7]`` to ``o_wr_written[3]``
   * - ``rl_l1_rsp``
     - 1
     - +192.3
     - ``i_xrsp_hold`` to ``o_xrsp_take``
   * - ``rl_l1_xreq``
     - 32
     - +165.2
     - ``i_beat_last`` to ``o_beat_last``
   * - ``rl_l1_data``
     - 0
     - none
     - no path from an input to an output

The layout runs below check every block against its table. The tables hold the bits
of the ``RL_LAYOUT`` sizes and must be generated again after a change to the
RTL of either unit. The SDC stops with an error on a table entry that names
no port of the block, and the clock tree step stops when the block lacks
ports of its table.

Reading the layout reports
~~~~~~~~~~~~~~~~~~~~~~~~~~

After the flow's final report, ``syn/pnr_figures.tcl`` writes the figures of
the layout to ``6_rl_figures.rpt``, one per line. These are the standard
cells, the physical cells (taps and fillers), the macros, the die, the core,
cell and macro areas with the utilization, the signal nets with at least two
pins and how many of them have wires, the smallest clock latency of the routed
tree and the worst setup and hold slack at each corner.

The script then times hold again with the routed latency on the inputs from
outside the unit (see Constraints). It reads the latency that the clock tree
step gave them from ``4_rl_io_latency.rpt``, sets their min delay from the
smaller of that and the routed latency, and writes the latency it used and
the worst hold slack at each corner as extra lines. The flow's images after the script
still read the timing, so it then puts the clock tree step's input delays back
and checks that the hold slack is again the one it wrote first.
The last lines of the file from ``make pnr PNR_DESIGN=rl_l2_pipe_front`` are
an example. Its inputs were given 26.0 ps after the clock tree and its routed
tree has 33.0 ps at the least, so the re-timed hold is the flow's own.

.. code-block:: text

   clock_latency 33.0
   corner WC setup 327.0 hold 119.8
   corner BC setup 837.4 hold 43.3
   retimed_latency 26.0
   retimed_corner WC hold 119.8
   retimed_corner BC hold 43.3

``syn/pnr_report.py`` then reads that file, ``4_rl_io_latency.rpt``, the
router's violation report ``5_route_drc.rpt``, the router's final violation
count in its log and the flow's ``6_finish.rpt``, which gives the worst setup
slack and the worst min-delay path over both corners. It checks that the two
violation counts agree, that the worst setup and hold slack over the corners
are the flow's own and that the re-timed latency is the smaller of the one in
``4_rl_io_latency.rpt`` and the routed one, and prints a table. It fails on a
missing report, a missing figure or an unparsed line, and also when a net has
no wires, the router left a violation, or a corner has negative setup or hold
slack, in the flow's timing or in the re-timed hold.

Layout runs
~~~~~~~~~~~

Every figure below is from ``make pnr PNR_DESIGN=<block>`` on the present
sources with the seam budgets, on a machine with eight cores and 24 GiB,
shared with up to seven other layouts and builds. The blocks ran with two
cores each (``PNR_CORES=2``), and detailed routing of ``rl_l2_pipe_input``
and of both runs of ``rl_l2_mshr`` with three. Cells after
synthesis are those of the block synthesized alone in its run, macros
included, and cells in the layout add the buffers and resized cells of
placement, clock tree and timing repair, without taps and fillers. Slack is
the flow's own at the end of the run, with parasitics extracted from the
routed layout, and the re-timed hold is that of Reading the layout reports.
The run time is the wall time of the run, and the memory the peak of its
largest step. The runs together needed more memory than the machine has, so
their times include waits for swapped memory. The run of
``rl_l2_pipe_input`` and the first run of ``rl_l2_mshr`` were stopped once in
detailed routing and continued from their global routing, and
``rl_l2_pipe_input`` was then held for 46 minutes while smaller blocks ran.
Its time is that of the steps that made the layout, without the hold.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Cells in the layout
     - Macros
     - Core area (µm²) and utilization
     - Signal nets routed
     - Router DRC violations
     - Worst setup slack WC / BC (ps)
     - Worst hold slack WC / BC (ps), re-timed
     - Run time, peak memory (GiB)
   * - ``rl_l2_wt``
     - 16,306
     - 17,227
     - 0
     - 5,776.7 (42.8 %)
     - 18,202 of 18,202
     - 0
     - +60.0 / +235.3
     - +55.1 / +36.3, the same
     - 38 min, 5.5
   * - ``rl_l2_mshr``
     - 34,713
     - 37,130
     - 8
     - 17,303.8 (42.2 %)
     - 38,753 of 38,753
     - 0
     - +12.9 / +179.8
     - +32.0 / +9.4, the same
     - 104 min, 12.4
   * - ``rl_l2_pipe_decide``
     - 11,760
     - 12,052
     - 0
     - 3,045.7 (41.3 %)
     - 13,393 of 13,393
     - 0
     - +30.2 / +139.9
     - +0.0 / +0.0, the same
     - 40 min, 2.5
   * - ``rl_l2_pipe_replay``
     - 8,884
     - 8,690
     - 0
     - 3,045.7 (41.1 %)
     - 8,719 of 8,719
     - 0
     - +12.4 / +259.4
     - +48.1 / +34.7, the same
     - 28 min, 3.9
   * - ``rl_l2_pipe_input``
     - 38,017
     - 38,952
     - 0
     - 12,093.6 (42.2 %)
     - 38,951 of 38,951
     - 0
     - +18.0 / +210.8
     - +77.2 / +49.0, the same
     - 88 min, 10.8
   * - ``rl_l2_pipe_stage``
     - 5,824
     - 11,010
     - 11
     - 11,629.0 (35.7 %)
     - 12,601 of 12,601
     - 0
     - +27.8 / +109.5
     - +12.3 / +2.2, the same
     - 33 min, 6.0
   * - ``rl_l1_check``
     - 15,826
     - 15,998
     - 0
     - 5,243.8 (41.6 %)
     - 16,349 of 16,349
     - 0
     - +126.5 / +330.3
     - +93.0 / +27.5, the same
     - 31 min, 4.4
   * - ``rl_scope``
     - 13,486
     - 16,703
     - 10
     - 11,629.0 (36.8 %)
     - 18,366 of 18,366
     - 0
     - +22.9 / +118.7
     - +20.6 / +2.6, the same
     - 54 min, 5.9
   * - ``rl_l1_lookup``
     - 16,680
     - 16,406
     - 2
     - 6,622.4 (41.0 %)
     - 17,036 of 17,036
     - 0
     - +25.4 / +156.4
     - +37.9 / +9.0, the same
     - 78 min, 5.7
   * - ``rl_l1_mshr``
     - 7,785
     - 7,435
     - 0
     - 2,690.2 (40.2 %)
     - 7,381 of 7,381
     - 0
     - +50.6 / +292.5
     - +72.7 / +34.6, the same
     - 31 min, 2.7
   * - ``rl_l1_fill``
     - 7,819
     - 9,176
     - 0
     - 4,603.8 (27.1 %)
     - 9,679 of 9,679
     - 0
     - +24.1 / +288.8
     - +101.8 / +34.0, the same
     - 36 min, 4.5
   * - ``rl_l1_rsp``
     - 24,239
     - 25,842
     - 0
     - 8,651.8 (43.1 %)
     - 27,427 of 27,427
     - 0
     - +147.8 / +297.8
     - +37.1 / +27.1, the same
     - 59 min, 7.4
   * - ``rl_l1_xreq``
     - 5,804
     - 7,458
     - 0
     - 2,369.8 (43.7 %)
     - 7,989 of 7,989
     - 0
     - +108.2 / +161.9
     - +0.0 / +0.0, the same
     - 14 min, 2.5
   * - ``rl_l1_data``
     - 84
     - 5,273
     - 4
     - 26,595.8 (43.5 %)
     - 7,344 of 7,344
     - 0
     - +240.7 / +266.6
     - +46.0 / +12.0, the same
     - 24 min, 6.0

Every block in the table passes ``make pnr``: every net routed, no router
DRC violation and no negative setup or hold slack at either corner, also
with the routed input latency, and with the reset timed like any other input.
A hold slack of +0.0 ps is a path that the hold repair brought to exactly
zero. ``rl_l1_data`` has its hold repair's buffer limit raised to the
largest share, because its few cells drive the write data pins of its
macros straight from a seam (see ``syn/config.mk``).

Three blocks passed in a second run, with repair targets set in
``syn/config.mk`` after the first run missed. In every case the sign-off
check stays at zero slack.

* ``rl_l2_mshr`` missed setup at WC by 4.8 ps in its first run (+186.4 ps at
  BC, hold +32.0 / +9.8 ps, 37,099 cells in the layout). Its worst path runs
  from ``i_lookup_laddr[15]`` through the MSHR table's compare to
  ``o_lookup_mshr_hit``, which its two seams give 637 ps. The second run's
  timing repairs aim 30 ps past zero (``SETUP_SLACK_MARGIN``).
* ``rl_l1_lookup`` met setup in its first run (+8.0 / +156.4 ps) and missed
  hold at BC by 1.1 ps, from a P1 address flop to the write data of its tag
  macro, whose clock the tree reaches 22 ps after the flop's. Detailed
  routing moved that path after the hold repair. The second run's hold
  repair aims 10 ps past zero (``HOLD_SLACK_MARGIN``).
* ``rl_l1_data`` missed hold at BC by 1.3 ps in its first run, from the
  write data seam to a macro data pin, in the same way. Its second run's hold
  repair also aims 10 ps past zero.

The report step of the second ``rl_l1_lookup`` run (``syn/pnr_report.py``)
was run again by hand on that run's reports, because the work tree that the
run was started from had been removed and created again while it ran, and
the step could not find the script.

The other blocks have no passing layout with the seam budgets.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Runs
   * - ``rl_l2_pipe_front``
     - 2,574
     - Two runs routed every net with no router violation and met hold (+0.0 ps at both corners), but missed setup at WC: -1.1 ps in the first (+110.0 ps at BC, 3,453 cells in the layout, 4,659 nets) and -4.0 ps in the second, whose timing repairs aimed 30 ps past zero (``SETUP_SLACK_MARGIN``). The worst path runs from ``i_replay_desc`` through the block to ``o_issue``, a path through two seams that its budgets give about 440 ps, and the block's cells are spread thin over the die its ports need.
   * - ``rl_l2_pipe_data``
     - 33,890
     - Three finished runs, all routed with no router violation and all
       missing setup at WC. The first (about 6 h, alone on the machine;
       detailed routing with two threads took about 4 h 40 min and reached
       the peak of 22.3 GB) routed all 55,740 signal nets (51,394 cells, 5
       macros, 43.9 % utilization; detailed routing went from 24,630
       violations after its first iteration to none) but missed setup by
       186.4 ps at WC (+43.8 ps at BC), worst from ``i_op_data`` to the
       atomic compare register ``compare_r``, and hold by 15.3 ps at WC and
       84.6 ps at BC, the same with the routed input latency. The second
       builds the clock tree with the options of ``syn/config.mk`` (Clock
       tree of rl_l2_pipe_data, below). It routed all 47,594 signal nets
       (43,832 cells, 5 macros, 42.5 % utilization; 20,160 violations after
       the first iteration of detailed routing, none after the eighth) and
       met hold at both corners (+0.0 / +0.0 ps, the same with the routed
       input latency of 193.0 ps), but missed setup by 145.4 ps at WC
       (+25.5 ps at BC), worst from ``i_p5[240]`` through the block to
       ``o_wt_push[1026]``. Its steps took about 3 h, detailed routing
       2 h 14 min with two threads at a peak of 20.5 GiB. Its synthesis,
       floorplan and placement come from a run with the first run's
       settings, stopped in global routing, whose clock tree and later steps
       were removed and made again with the new options. The third took the
       same placement and the second run's options with a BUFx24 root buffer
       added (``-root_buf BUFx24_ASAP7_75t_R``, not in ``syn/config.mk``). It
       routed all 49,097 signal nets (45,339 cells, 42.8 % utilization;
       21,017 violations after the first iteration of detailed routing, none
       after the seventh; detailed routing 2 h 10 min at a peak of 21.5 GiB)
       and missed setup by 133.2 ps at WC (+31.1 ps at BC), worst from
       ``i_p5[240]`` to ``o_wt_push[94]``, and hold at BC by 13.9 ps (+0.0 ps
       at WC, the same with the routed input latency of 170.0 ps), from the
       write data register ``col_wdata_r[0][7]`` to a data macro.

Clock tree of rl_l2_pipe_data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the flow's clock tree options, the registers in the channel between
the left edge of ``rl_l2_pipe_data`` and its data columns hang on branch
buffers on the far side of the columns, over 100 µm away. The clock tree
report of ``make pnr`` then gives a skew of 235.7 ps at WC from the
byte-valid macro to such a register. The seams count from the block's
earliest clock pin, a data macro, so registered seam outputs lose the skew
and seam inputs need hold buffers for it. The stopped run with the first run's settings
inserted 2,610 hold buffers after its clock tree step.

``syn/config.mk`` gives the block ``CTS_ARGS`` with leaf buffers derated to
30 % of their largest load (``-sink_buffer_max_cap_derate 0.3``), clustering
exponent 2 and one static level, picked in trials of the clock tree step
alone on the placed block. With them the report after the clock tree step
gives a skew of 97.4 ps, the step inserted 1,566 hold buffers, and the
finish report gives 229.9 ps, from a register to a data macro. The derated
load makes the tree of BUFx2 and BUFx4 buffers, and the branch that drives
the five macros breaks the library's slew limit of 320 ps: 839 ps at the
output of its last buffer, with two capacitance violations, in the finish
report. With a BUFx24 root buffer added (the third run) the report after
the clock tree step gives a skew of 186.2 ps and the finish report 181.0
ps, each between a macro and a register. Its finish report has no slew
violation on the clock tree and no capacitance violation, but its hold
repair after the clock tree step stopped at -38.2 ps on the enable of a
data macro, and the block ended 13.9 ps short of hold at BC.
``syn/pnr_report.py`` does not check slew or capacitance, and the reports
of the passing blocks were not read for them.

The worst path of the second run does not depend on the tree: it runs from
``i_p5`` through the decode of the P5 descriptor and the merge of the
atomic result into the write data to ``o_wt_push``, with both ends counted
from the same clock pin. The seam budgets give it 544 ps, and the block's
worst path from an input to an output had +102.5 ps before placement (Seam
budgets). The decode fans out to the 1,024 write data bits, which go to the
four data columns and to ports on all four edges of the 205 µm die.

Netlist simulation
------------------

``make netlist`` simulates the netlists of a tile and a bank (``1_2_yosys.v``
of ``make synth SYN_DESIGN=rl_l1`` and ``make synth SYN_DESIGN=rl_l2_bank``)
with the ASAP7 cell models of ``FLOW_HOME``. It brings each netlist out of
reset from unknown state in Icarus and runs top-level tests with tile 0 and
bank 0 replaced by their netlists. It takes the netlists from the ORFS work
folders named by ``NETLIST_L1_BUILD`` and ``NETLIST_BANK_BUILD`` (both
``SYN_BUILD`` by default, where the two runs can share one folder) and fails
when either is missing. The verification document describes the checks
(Netlist checks). The target runs outside CI, and the netlists stay in the
build folders.

The run on the 1.0 sources took the netlists of ``rl_l1`` and ``rl_l2_bank``
synthesized alone, with ``JOBS=2``, and all four checks passed (see
Verification, Netlist checks, for the figures of the run). It was not
repeated on the present sources.

Results
-------

Whole top
~~~~~~~~~

``make synth`` (``SYN_DESIGN=rl_top``) synthesizes all four tiles, the
crossbar, the four banks, both port multiplexers, the system unit and the
register block in one Yosys run with ``SYNTH_HIERARCHICAL``. Every unit is an
instance of the whole top here, so its ports see the real neighbor logic and
only the top's own ports carry the budgets above. The run on the 1.0 sources,
before the repairs of the fill stage, the replay queue, the request checker
and the scope engine, took 2 h 40 min on an 8-core machine shared with
layout runs, at most 6.3 GB, and has no failing endpoint. It was not repeated
on the present sources, whose tile and bank were synthesized alone (Units
alone).

.. list-table::
   :header-rows: 1

   * - Unit (instance)
     - Cells
     - Macros
     - Worst setup slack (ps)
   * - Tiles ``g_tile[0..3].u_l1``
     - 153,050 to 156,265 each
     - 28 each
     - +625.1 to +675.9 (scope engine, express warp register)
   * - Crossbar ``u_xbar``
     - 526,822
     - 0
     - +1,489.5
   * - Banks ``g_bank[0..3].u_bank``
     - 217,834 to 219,925 each
     - 39 each
     - +792.9 to +874.2 (MSHR table)
   * - Port multiplexers ``g_dram[0..1].u_mux``
     - 3,261 and 3,191
     - 0
     - +1,904.1 and +1,917.9
   * - System unit ``u_sys``
     - 5,702
     - 0
     - +1,891.0
   * - Register block ``u_csr``
     - 8,678
     - 0
     - +1,611.6
   * - ``rl_top``
     - 2,048,588
     - 268
     - +625.1

The output ports have +1,743.8 ps and the top's own registers +2,419.5 ps.
The four tiles differ by a few thousand cells because every instance is a
module of its own and ABC maps each one separately.

An earlier whole-top run, before the bank's MSHR file was split into its
table, read side and fill storage, had 2,176 failing endpoints, every one in
a bank's MSHR file. The worst paths started at the read data register of a
port multiplexer, whose ID bits select the MSHR entry, and ended at the write
mask of the fill RAM through one NAND2 with a fanout of 257 (-29,731.2 ps).
The fill storage now has one RAM per sector column, written with an
all-ones mask under a write enable of its own, which took that net away
(L2 miss handling, Fill storage and hand-over).

Units alone
~~~~~~~~~~~

Each row below is ``make synth SYN_DESIGN=<unit>`` at the slow corner before
placement, with the unit's ports constrained as if they were the ports of the
top. Like every synthesis figure here, the slack covers setup at register and
macro data pins and at the output ports. Hold is timed only in layout. The
``rl_l1`` and ``rl_l2_bank`` rows are from runs on the present sources. The
other three units are from runs on the 1.0 sources, and their synthesized
RTL has not changed since. No unit has a failing endpoint.

.. list-table::
   :header-rows: 1

   * - Design
     - Cells
     - Macros
     - Worst setup slack (ps)
   * - ``rl_l1``
     - 158,269
     - 28
     - +559.1
   * - ``rl_xbar``
     - 520,146
     - 0
     - +1,506.9
   * - ``rl_l2_bank``
     - 223,410
     - 39
     - +554.8
   * - ``rl_mem_mux``
     - 3,260
     - 0
     - +1,032.1
   * - ``rl_l2_atom``
     - 9,112
     - 0
     - +514.0

In the crossbar the worst path runs from a bank's response room
(``i_bank_rsp_room``) through 17 cells into the count of a request queue in
``u_req_bank``. In the port multiplexer it runs from ``i_aw_valid`` through 5
cells to ``o_aw_ready``. In the atomic ALU it runs from ``i_forward`` through
the FP32 adder into the result register, with 35 cells. All three worst paths
start at an input with the 30 % input delay. The atomic ALU's loop from the
result register back to itself has +1,453.5 ps. ``syn/report.py`` does not
report that loop, so it was read with OpenSTA by hand from the netlist and SDC
of an earlier run of the same sources, which had the same cells and worst
slack (see Atomic ALU, Timing).

In the tile the worst path runs from the fence select of the request checker
(``fence_sel_r``) through 39 cells into the scope engine's express warp
register. In the bank it starts at ``i_gen`` and runs through the P2 decision
into the state of an entry in the MSHR table, with 42 cells.

Where the cells go
------------------

The kept-module table of ``make synth SYN_DESIGN=rl_l1`` and ``make synth
SYN_DESIGN=rl_l2_bank`` splits each unit by module (see Reading the reports).
In both units much of the logic is line and beat data held in flops, with its
write and read multiplexers. We keep these arrays in flops for the reasons
below.

* The tile's beat storage is the request checker's three-beat queue, the
  crossbar request queue, the P1 request register, the fill stage's response
  register and holding buffer, and the response line buffer of four 128 B
  lines with the CU response register. Each holds a few entries, so in a
  64-row fakeregfile_64x64 it would leave almost every row empty. Moving it
  out of flops needs a shallow register-file macro or a pipeline that keeps
  beat data in fewer places.
* The scope engine's per-warp tables in ``rl_scope``, ``rl_scope_order`` and
  ``rl_scope_park`` are read and compared across all 48 warps every cycle, so
  a register file alone does not hold them.
* The bank's payload buffer and write-back buffer each hold four lines of
  1,152 bits (data and byte strobes). That is above the 4,096 bits at which
  ``rl_ram_1r1w`` uses macros, but P4 reads a whole payload line in one
  cycle, and a victim arrives as a whole line in one cycle. Each buffer would
  therefore be one row per entry over 18 fakeregfile_64x64 macros (229.3 µm²
  each in the Liberty file, 4,128 µm² together) with 4 of their 64 rows in
  use, and the bank would go from 39 to 75 macros, each with its halo. The
  payload buffer is also read at P3 for atomic operands, so it would need a
  second read port beside the RAM.
* The write-through line queue and the MSHR file's fill output and held half
  line are one or two lines deep. Reading a fill in one cycle instead of two
  halves, which would drop the held half, needs fill storage of one RAM per
  sector with one row per MSHR. That is 16 macros with half their rows unused
  instead of 8 full ones.
* The replay queue's line addresses, operations, sectors, sources and wait
  state are read for all 48 entries every cycle, for the P1 line lookup, the
  chains, the release choice and following atomics. The fields read only for
  the released entry (ID, atomic operation and size, scope, semantics,
  payload index and served generation) come to 1,728 bits, which the RAM
  wrappers keep in flops.
* The MSHR table's line addresses, ways, window bits and generations are
  compared or gathered over all 32 entries every cycle, for lookups, held
  ways and held generations.

The line data and byte masks are byte-exact for stores and write-backs, so no
narrower encoding applies to them.

Rillet-L2 architecture
======================

Rillet-L2 sits between four compute units and three AXI managers. Each compute
unit has its own L1 tile (``rl_l1``), a 32 KiB sectored write-through cache
that also holds the CU's scope engine (``rl_scope``). The four tiles reach
four L2 banks (``rl_l2_bank``) through one crossbar (``rl_xbar``). A bank
contains its tag pipeline (``rl_l2_pipe``) with the atomic ALU
(``rl_l2_atom``), its miss handling (``rl_l2_mshr``) and the write-through
unit of the host window (``rl_l2_wt``). Banks 0 and 1 share DRAM port 0
through one ``rl_mem_mux``, and banks 2 and 3 share DRAM port 1. The
system-scope unit (``rl_sys``) shares the host port among the four banks
through a four-source ``rl_mem_mux``, keeps the window generation that
system-scope acquires advance, and starts the banks' scrubber sweeps. The
register block (``rl_csr``) serves the APB port with the window setup, the
error log and the counters.

::

   CU0..CU3 request / response
         |
   [rl_l1 + rl_scope] x4  one tile per CU
         |  64 B beats        ^ 64 B beats
   [rl_xbar: 16 request VOQs | 16 response queues]
         |
   [rl_l2_bank] x4 = rl_l2_pipe (with rl_l2_atom) + rl_l2_mshr + rl_l2_wt
         |                               |
   [rl_mem_mux] x2 --- AXI DRAM 0, 1   [rl_sys] --- AXI host port
                                         |
                                       [rl_csr] --- APB, o_irq

The ports and the memory model are specified in the interface specification.
Each unit has a design note of its own: the L1 tile, the scope engine, the
crossbar, the L2 bank pipeline, the L2 miss handling, the atomic ALU and the
system-scope unit. This page covers what ties them together and the rules
that span more than one unit.

Transfers between units
-----------------------

The tiles and banks exchange 64 B beats. A crossbar request beat carries an
identifier (warp, tag, and for L1 fetches the L1 MSHR index), the opcode and
atomic fields, scope, semantic, line address, sector mask, half, last, byte
mask and data. Responses carry the same identifier back, with the opcode, the
destination tile, half, error, last and data. All of these types live in
``rl_pkg``, together with the bank hash.

Flow control is arranged so that responses never wait on requests. A tile
pushes into a per-bank virtual output queue only while it has room. A bank
reserves room in the crossbar's response queue toward a tile before it issues
a request into its pipeline, and it gets its credit back when the beat leaves
that queue. The crossbar does not grant a source toward which its bank has no
room, so a bank never stalls on a response. Each tile can hold its response
input only for the bounded waits given in the L1 tile note (Fills), so the
response network always drains.

Reset and initialization
------------------------

Reset is synchronous and active low, and every unit is reset together. Each
bank walks its 64 sets after reset to clear the tag state. The top ANDs the
banks' ``o_init_done`` and the tiles keep ``o_cu_req_ready`` low until then,
so no request enters before the L2 can take it.

Rules across units
------------------

Each rule below closes a case in which a simpler design returns data that the
memory model forbids. The protocol models document gives a counterexample for
every rule except the window hold, and the design notes of the scope engine,
the L2 bank pipeline and the system-scope unit give the details.

Scope engine
   Every release waits for the acknowledgments of its warp's older stores and
   atomics and for the grants of its warp's older loads, whatever its scope.
   A workgroup release that completed at once would break a chain in which
   another warp of the same CU acquires at workgroup scope and then releases
   at device scope, because the second release has nothing of its own to wait
   for. The per-warp, per-bank record of the last load's queue position is
   replaced only by a younger position, because a load that merges into an
   older L1 MSHR is ordered with that older request and must not hide a
   younger load of the same warp still queued. The record is cleared once its
   position is granted, so a wrapped counter cannot make an old load look
   pending. A system-scope acquire first advances the generation in all four
   banks, then clears the L1 valid bits and makes every pending L1 MSHR
   stale, and only then responds. Clearing the L1 first would let another
   warp refill it from an old-generation L2 line while the advance waits.
   A device or system acquire fence also waits for the grants of its warp's
   older loads before it clears the L1, because it must order those loads
   ahead of every later load of the warp.

Atomic ALU
   An atomic takes its operand from an older atomic in P4 or P5 only when both
   name the same word with the same size. Any other atomic to a sector that
   has an older atomic in flight is a conflict and replays, because the
   one-word forwarding loop holds only the word it computed, and the array
   cannot be read while the older atomic writes it.

System scope and host window
   A generation value is reused only after a complete sweep that started after
   the value retired, and after the last MSHR or pipeline request that held it
   has finished installing. A fill that installs an old generation behind a
   finished sweep would otherwise become current again when the counter wraps
   round to its value. While a write to the window enable waits, the banks
   hold back new window fetches and write-throughs, so the write completes
   once the transactions already outstanding finish. The held requests then
   decode their addresses again.

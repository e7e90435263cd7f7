L2 miss handling
================

Every L2 bank has one ``rl_l2_mshr``. It holds 32 miss status holding
registers (MSHRs) that fetch missing sectors from DRAM, a fill storage that
collects their read data, and a write-back buffer of four entries for dirty
victims (``rl_l2_wb``). The bank pipeline looks up a line in P2, and on a miss
it either allocates an MSHR or merges more sectors into the one already
pending. When the last read beat of an MSHR has arrived, we read the line out
of fill storage and offer it to P0 as one fill. Two banks share each DRAM port
through ``rl_mem_mux``.

MSHRs
-----

An MSHR is allocated with the line address, the way the pipeline reserved,
the sectors to fetch and the window bit and generation, which are only carried
through to the fill. It stays valid until the pipeline signals
``i_fill_done_valid`` for it, so lookups keep finding it (and its reserved
way stays held) while the fill is installed. The pipeline signals it when the
first request to the line replays after the fill, not when the fill is
written.

An allocation with no sectors and ``wb`` set takes no MSHR and issues no
read. It only reserves ``o_wb_free_idx`` and may come while ``o_mshr_free``
is low. The pipeline uses it for a store that takes a dirty victim and
writes its bytes into the way at once.

.. list-table:: Per-MSHR state
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - Allocated and not yet released by fill done
   * - ``sectors``
     - Every sector that will arrive, the union of all spans requested
   * - ``pend``, ``pend_span``
     - A burst waits for the AR channel, and the sectors it covers
   * - ``bursts``
     - Bursts issued whose last beat has not arrived (0 to 2)
   * - ``beat_sector``, ``head_last``
     - Sector of the next R beat and last sector of the oldest open burst
   * - ``next_first``, ``next_last``
     - Sectors of the second open burst
   * - ``err``
     - Sectors that returned a read error
   * - ``merge_ok``
     - More sectors can still be merged, low once the fill has been picked
   * - ``busy``, ``handed``
     - The fill is being read out, and the fill has been accepted by P0

The lookup outputs are combinational from ``i_lookup_laddr`` against these
registers, so an allocation or merge in cycle N is seen by a lookup in cycle
N+1. ``o_mshr_free_idx`` and ``o_wb_free_idx`` name the lowest free entry and
depend on registers only.

Read bursts and merges
----------------------

A burst covers one span, which is every sector from the lowest to the highest
one requested, so an allocation for sectors 0 and 2 fetches sectors 0 to 2 in
one three-beat burst. Fetching the extra sector is harmless because the fill
only writes bytes that are not yet valid in the L2.

A merge first drops the sectors the MSHR will already receive. If its burst
is still waiting for the AR channel, we widen the waiting span. Otherwise we
queue a new burst for the span of the new sectors, on the same ID, so DRAM
returns it after the first one. For example, an MSHR that issued sectors 1
and 2 and then merges sectors 0 and 3 issues a second burst for sectors 0 to
3, and an MSHR whose burst for sector 0 is still waiting and merges sector 3
issues one burst for sectors 0 to 3.

An MSHR keeps at most two bursts open. A third span waits (and can still be
widened) until the first burst has returned its last beat. Because the bursts
of one ID return in order, the R beat's sector comes from ``beat_sector`` and
RLAST moves the next burst up.

AR requests are chosen round robin among the 32 MSHRs and registered, one a
cycle. The read ID is ``{BANK[0], mshr[4:0]}``, the address is the line base
plus 32 B times the first sector, the length is the number of sectors minus
one, and the beat size is 32 B.

Fill storage and hand-over
--------------------------

Fill storage is two ``rl_ram_1r1w`` of 64 rows by 256 bits, one per sector
column, and each maps to four 64x64 register-file macros. Row ``{mshr, half}``
holds sectors 0 and 1 or 2 and 3 of one MSHR. The even sectors (0 and 2) go to
column 0 and the odd ones to column 1. An R beat writes a whole row of the
column its sector selects, with an all-ones mask, so ``o_r_ready`` is always
high after reset. The write port only ever serves R.

We split the storage by column for timing. With one 512-bit RAM the beat's
sector would drive a write mask over 512 macro pins, while now it drives
the write enable of four macros per column. The beat's MSHR is decoded once
into a one-hot vector, and every MSHR updates its own state (including the
error bit of its own ``beat_sector``), so the looked-up sector feeds only the
fill storage. Both columns are read with the same address, so the read-out
is unchanged.

MSHRs with no waiting or open burst are picked round robin. The read-out
takes three cycles, reading half 0, then half 1 while half 0 is held, then
loading the output register. We start a line only when the output register
is empty or being accepted, and a line can start every second cycle. If P0 has
still not taken the previous fill when the second half arrives, the read is
abandoned and the MSHR picked again later, to avoid a second 1,024-bit buffer.

A merge that lands in the cycle its MSHR is picked cancels the pick, and
``merge_ok`` stays high. From the next cycle on, ``merge_ok`` is low, so the
pipeline must replay a request that needs more sectors until the MSHR is
released.

Write-back buffer
-----------------

The pipeline reserves ``o_wb_free_idx`` together with an allocation that has
``wb`` set, and sends the victim on ``i_wb_data`` later. Entries move through
four states.

.. list-table:: Write-back entry states
   :header-rows: 1

   * - State
     - Entered on
     - Lookup hit
   * - Free
     - Reset or B response
     - No
   * - Reserved
     - Allocation with ``wb``
     - No, the line address is not known yet
   * - Ready
     - ``i_wb_data_valid``
     - Yes
   * - Issued
     - AW loaded into its register
     - Yes

Ready entries issue their AW in the order their data arrived. W beats follow
the order in which the AWs were accepted, four beats of 32 B with WSTRB from
the byte-valid mask and WLAST on the fourth. The write ID is
``{BANK[0], 3'b000, entry[1:0]}``. The B response frees the entry, and
``o_wb_release_valid`` pulses one cycle later.

Errors
------

A read beat with RRESP other than OKAY sets the sector's ``err`` bit, which
the fill carries to the pipeline, and raises an ``ERR_DRAM_READ`` event with
the line address. A B response other than OKAY raises ``ERR_DRAM_WB`` with
the victim's line address, and the data is lost. Each cause has one pending
event register and read errors go out first. While an event waits, later
events of the same cause are dropped, because the status register only keeps
the first address and the cause bit is already set.

DRAM port multiplexer
---------------------

``rl_mem_mux`` puts banks 0 and 1 (or 2 and 3) onto one DRAM port. AR and AW
are granted round robin and registered toward the port. Every accepted AW
pushes its bank into a four-entry queue, and W beats are taken only from the
bank at the head of that queue until WLAST. R and B are registered from the
port and sent to the bank named by ID bit 5, which is ``BANK[0]``. Every
channel moves one beat a cycle when nothing stalls.

Timing and throughput
---------------------

With a 200-cycle memory, a full-line miss holds its MSHR for about 220 cycles
from allocation to fill done, counting two register stages on AR, one on R,
four beats, the three-cycle read-out, four cycles in the pipeline up to the
accept at P4 and at least four more until a waiting load releases the MSHR. The streaming target of 85% data-busy on both ports needs 23 lines
in flight per bank at that holding time.

.. list-table:: Measured port data-busy, 200-cycle memory, fill done 4 cycles after hand-over
   :header-rows: 1

   * - Lines in flight per bank
     - R beats per cycle on the port
   * - 32 (every MSHR)
     - 1.000
   * - 23
     - 0.851

Note that the 23-line figure has almost no margin, so a longer pipeline
between fill hand-over and fill done will push it below 85%. The figure with
the bank pipeline in the loop is given in the bank pipeline note.

Verification
------------

The unit testbench in ``dv/unit/l2_mshr`` puts two MSHR files (banks 0 and 1)
behind one multiplexer. A small stand-in for P2 merges, allocates or replays
against the lookup of the same cycle, and a Python DRAM model serves the port
with a latency stage, optional interleaving of R beats across IDs, random
backpressure and injected SLVERR responses. The scoreboard is written from
the unit's interface and checks every lookup, AR, W burst, fill and error
event. Run it with ``python3 dv/unit/l2_mshr/run.py --build <folder>``.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Covers
   * - ``test_alloc_basic``
     - Allocations with and without write-back, in-order R
   * - ``test_merge``
     - Merges that widen a waiting burst, merges that open a second and third
       burst on the same ID
   * - ``test_interleave``
     - Interleaved R beats, random latency, merges and victims
   * - ``test_errors``
     - Read and write errors, error bits, events and lost write data
   * - ``test_wb_hazard``
     - A miss to a line still in the write-back buffer replays until B
   * - ``test_wb_only``
     - Allocations with no sectors while every MSHR waits on a held AR
       channel, then mixed with misses, merges and victims
   * - ``test_stream``
     - Port data-busy with 32 and with 23 lines in flight per bank, both at
       least 85%
   * - ``test_random_reset``
     - Backpressure on every channel, full MSHR and write-back files, reset
       under traffic and clean traffic afterwards

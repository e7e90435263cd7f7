L2 miss handling
================

Every L2 bank has one ``rl_l2_mshr``. It holds 32 miss status holding
registers (MSHRs) that fetch missing sectors from DRAM or, for window lines,
from the host port, a fill storage that collects their read data, and a
write-back buffer of four entries for dirty victims (``rl_l2_wb``). The bank
pipeline looks up a line in P2, and on a miss it either allocates an MSHR or
merges more sectors into the one already pending. When the last read beat of
an MSHR has arrived, we read the line out of fill storage and offer it to P0
as one fill. Two banks share each DRAM port through ``rl_mem_mux``. Window
stores and atomics leave the bank through its write-through unit
(``rl_l2_wt``), described at the end.

``rl_l2_mshr`` only joins four blocks and merges their error events into one
stream.

.. list-table:: Blocks of the MSHR file
   :header-rows: 1

   * - Module
     - Contains
   * - ``rl_l2_mshr_table``
     - The 32 entries (line address, way, window bit, generation, burst and
       fill state), the lookup, the free entry and every state change
   * - ``rl_l2_mshr_read``
     - The AR arbiters and registers of the DRAM and host ports, the host R
       queue, and the steering of each R beat to its MSHR and sector
   * - ``rl_l2_mshr_fill``
     - Fill storage, the read-out arbiter and the fill output register
   * - ``rl_l2_wb``
     - The write-back buffer

Only the table holds MSHR state. The read side and fill storage see each
entry through the table's per-entry outputs, and they report what happened to
an entry on ports: an AR taken on either port (load strobe, one-hot grant,
first and last sector), an R beat (one-hot MSHR, RLAST, error), and a fill
picked, abandoned or accepted. Each entry applies these in its own update.
The table raises the AR and read-out requests, so allocation, release and the
AR IDs can be followed at the ports of the three blocks. The types they share
are in ``rl_l2_mshr_pkg``.

MSHRs
-----

An MSHR is allocated with the line address, the way the pipeline reserved,
the sectors to fetch and the window bit and generation. The window bit picks
the port the MSHR fetches on, and both are carried through to the fill. It
stays valid until the pipeline signals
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
     - The fill is being read out, and the fill has been accepted at P4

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
cycle on each port. The read ID is ``{BANK[0], mshr[4:0]}`` on DRAM and
``{BANK[1:0], mshr[4:0]}`` on the host port. The address is the line base
plus 32 B times the first sector, the length is the number of sectors minus
one, and the beat size is 32 B.

Fill storage and hand-over
--------------------------

Fill storage is two ``rl_ram_1r1w`` of 64 rows by 256 bits, one per sector
column, and each maps to four 64x64 register-file macros. Row ``{mshr, half}``
holds sectors 0 and 1 or 2 and 3 of one MSHR. The even sectors (0 and 2) go to
column 0 and the odd ones to column 1. An R beat writes a whole row of the
column its sector selects, with an all-ones mask. The write port takes one R
beat a cycle, a DRAM beat first, so ``o_r_ready`` is always high after reset.
Host beats are covered below.

We split the storage by column for timing. With one 512-bit RAM the beat's
sector would drive a write mask over 512 macro pins, whereas with two columns
it drives only the write enable of four macros per column. The beat's MSHR is
decoded once into a one-hot vector, and every MSHR updates its own state
(including the error bit of its own ``beat_sector``), so the looked-up sector
feeds only the fill storage. Both columns are read with the same address, so
the read-out sees one 512-bit row.

MSHRs with no waiting or open burst are picked round robin. The read-out
takes three cycles, reading half 0, then half 1 while half 0 is held, then
loading the output register. We start a line only when the output register
is empty or being accepted, and a line can start every second cycle. The
pipeline picks a fill at P0 but merges its data from the output register and
accepts it only at P4, so the register holds the line until then. If the
pipeline has still not accepted the previous fill when the second half
arrives, the read is abandoned and the MSHR picked again later, to avoid a
second 1,024-bit buffer.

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

Host fetches
------------

An allocation with ``window`` set makes a window MSHR. It works exactly like
a DRAM MSHR, with merges, two open bursts and the same fill read-out, but its
bursts go out on ``o_host_ar`` from a second arbiter and AR register, and its
beats come back on ``i_host_r``. A window MSHR never uses the DRAM port and a
DRAM MSHR never uses the host port, so one port can stall without holding up
the other.

Host and DRAM beats can arrive in the same cycle, and fill storage has one
write port. Host beats therefore wait in a two-beat queue, which writes
whenever no DRAM beat is taken. ``o_host_r_ready`` is low only while that
queue is full, so it stays high unless DRAM returns beats to this bank in
several cycles in a row. ``o_r_ready`` toward DRAM never drops. The
``bursts`` count of an MSHR falls when its last beat is written, not when it
is accepted, so a line is never read out with a beat still in the queue.

Two outputs tell the system unit what the window MSHRs hold. Bit ``g`` of
``o_gen_held`` is set while any window MSHR allocated with generation ``g``
is valid, that is from the cycle after its allocation until the cycle after
its fill done. ``o_window_busy`` is set while any window MSHR is valid. Both
come from registers through an OR over the 32 MSHRs.

Errors
------

A read beat with RRESP other than OKAY sets the sector's ``err`` bit, which
the fill carries to the pipeline, and raises an ``ERR_DRAM_READ`` event with
the line address, or ``ERR_HOST_READ`` for a host beat. A B response other
than OKAY raises ``ERR_DRAM_WB`` with the victim's line address, and the data
is lost. Each cause has one pending event register. DRAM read errors go out
first, then host read errors, then write-back errors. While an event waits,
later events of the same cause are dropped, because the status register only
keeps the first address and the cause bit is already set.

DRAM port multiplexer
---------------------

``rl_mem_mux`` puts banks 0 and 1 (or 2 and 3) onto one DRAM port. AR and AW
are granted round robin and registered toward the port. Every accepted AW
pushes its bank into a four-entry queue, and W beats are taken only from the
bank at the head of that queue until WLAST. R and B are registered from the
port and sent to the bank named by ID bit 5, which is ``BANK[0]``. Every
channel moves one beat a cycle when nothing stalls.

The same module shares the host port among all four banks inside ``rl_sys``.
It has two parameters, the number of sources ``N_SOURCE`` (a power of two,
two or more) and the port's ID width ``ID_W``, and it takes the source index
from the top bits of the port's ID. The defaults (two sources, the 6-bit DRAM
IDs) give the DRAM port, where the index is bit 5. The host port uses four
sources and the 7-bit host IDs, where the index is bits 6 and 5, which is
``BANK[1:0]``.

.. list-table:: Instances of ``rl_mem_mux``
   :header-rows: 1

   * - Instance
     - ``N_SOURCE``
     - ``ID_W``
     - Source index
   * - ``g_dram[0..1].u_mux`` (DRAM ports)
     - 2
     - 6
     - ID bit 5
   * - ``u_sys.u_host`` (host port)
     - 4
     - 7
     - ID bits 6 and 5

Besides the AXI rules on its port, the module checks the same rules on what
each source presents, that a source's AR and AW IDs carry its own index in
the bits from the index up (so a DRAM ID fits the 6-bit port), one grant per
channel, that W beats follow the AW order without interleaving bursts, and
that its readies and valids are low in reset.

Timing and throughput
---------------------

With a 200-cycle memory, a full-line miss holds its MSHR for about 220 cycles
from allocation to fill done, counting two register stages on AR, one on R,
four beats, the three-cycle read-out, four cycles in the pipeline up to the
accept at P4 and at least four more until a waiting load releases the MSHR.
The streaming target of 85% data-busy on both ports needs 23 lines in flight
per bank at that holding time.

``test_stream`` of the MSHR file's testbench (``make unit-l2_mshr``) checks
this with full-line misses to a 200-cycle memory and fill done 4 cycles after
hand-over. It fails when the port is less than 85% data-busy, once with every
MSHR in use and once with 23 lines in flight per bank. The table gives the
figures it logged, which were not re-measured on the 1.0 sources.

.. list-table:: Port data-busy logged by ``test_stream``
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

Write-through unit
------------------

Each bank has one ``rl_l2_wt`` next to its MSHR file. The pipeline pushes
one entry for every window store or atomic at P5, after the bytes are written
into the L2 copy, and the unit writes them through to the host in push order.
An entry is one AW (AWLEN 3, AWSIZE 5, INCR, the line base, ID
``{BANK[1:0], 5'b00000}``) and four W beats with the entry's data and
strobes, beat 3 with WLAST. W beats of an entry start once its AW has been
accepted. An AW is loaded straight from the push when no older entry waits
for its AW.

The unit holds eight entries, queued or waiting for their B. The line data
(1,024 bits and 128 strobes) is needed only until the last W beat has been
loaded, so it is kept in a two-line FIFO, while the line address stays with
the entry for the lookup and the error address. The response fields go into
an eight-entry FIFO and come back out with the acknowledgment.

.. list-table:: Write-through unit outputs
   :header-rows: 1

   * - Output
     - Meaning
   * - ``o_free``
     - Entries the pipeline may still reserve: the smaller of the free
       entries and the free lines of the data FIFO
   * - ``o_lookup_hit``
     - An entry of the looked-up line is queued or waits for its B
   * - ``o_ack_valid``, ``o_ack``
     - The oldest entry has its B, with its response fields and the error
       bit, held until ``i_ack_take``
   * - ``o_busy``
     - Any entry is in use, until its acknowledgment is taken
   * - ``o_err_valid``, ``o_err``
     - One-cycle ``ERR_HOST_WR`` event with the line address, the cycle
       after an error B

The pipeline reserves an entry at P2 against ``o_free`` minus the passes in
P3 to P5 that will push, and never pushes past it. A push lowers
``o_free`` from the next cycle on. A line is free again the cycle after its
fourth W beat is loaded, so with a ready host and a short write response the
two lines carry one write-through every 4.5 cycles (nine cycles from
reservation to the last W beat, two lines in flight). With a longer write
response the eight entries are the limit, because each is held from its push
until its acknowledgment is taken.

All write-throughs of a bank share one ID, so the host returns their B
responses in order and the unit matches each B to the oldest entry still
waiting. ``o_b_ready`` is high after reset.

Verification
------------

The unit testbench in ``dv/unit/l2_mshr`` puts two MSHR files (banks 2 and
3, so that host IDs carry both bank bits) behind one multiplexer. A small
stand-in for P2 merges, allocates or replays against the lookup of the same
cycle, and a Python DRAM model serves the port
with a latency stage, optional interleaving of R beats across IDs, random
backpressure and injected SLVERR responses. Each bank also has its own host
read port, served by a second model with its own memory image, so a beat
taken from the wrong port shows up as wrong fill data. The scoreboard is
written from the unit's interface and checks every lookup, AR on either
port, W burst, fill, error event and, every cycle, ``o_gen_held`` and
``o_window_busy``. Most tests allocate window and DRAM lines at random.
``make unit-l2_mshr`` runs it.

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
   * - ``test_host_fetch``
     - Window lines only: host ARIDs, interleaved host R, merges that open
       further host bursts, host AR and R gaps
   * - ``test_host_and_dram``
     - Host and DRAM beats to one bank in the same cycle, host RREADY held
       low while DRAM RREADY stays high
   * - ``test_host_errors``
     - Host read errors give ``ERR_HOST_READ``, DRAM ones ``ERR_DRAM_READ``,
       and both causes pending at once lose neither
   * - ``test_gen_held``
     - Held generations set at allocation and cleared at fill done, one bit
       for several MSHRs of one generation, window-busy

The write-through unit has its own testbench in ``dv/unit/l2_wt``. A
pipeline stand-in reserves against ``o_free`` three cycles before it pushes,
as P2 does for P5, with random line data, strobes of whole lines or single
words, and response fields. A host write model answers behind random AW and W
ready gaps, B latency and B gaps, and can answer SLVERR. The scoreboard checks
AW and W against the pushed entries in order, acknowledgments against B in
push order, error events, ``o_busy`` and the lookup every cycle, and that
``o_free`` never counts more than the model has room for (and exactly that
at rest). ``make unit-l2_wt`` runs it.

.. list-table:: Write-through tests
   :header-rows: 1

   * - Test
     - Covers
   * - ``test_basic``
     - Stores and atomics written through and acknowledged in order
   * - ``test_backpressure``
     - AW, W and B gaps and slow acknowledgments, every entry in use
   * - ``test_stream``
     - A ready host with short B latency: at least 0.22 write-throughs a cycle
   * - ``test_errors``
     - Error responses: acknowledgment error bit and ``ERR_HOST_WR`` events
   * - ``test_lookup``
     - Lookups of a few lines hit queued entries and entries waiting for B,
       and miss after B
   * - ``test_reset``
     - Reset in the middle of traffic, four times, then clean traffic

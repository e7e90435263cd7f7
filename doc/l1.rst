L1 tile
=======

The L1 tile (``rl_l1``) sits between one compute unit and the crossbar. It
holds a 32 KiB write-through cache with 64 sets, 4 ways, 128 B lines and 32 B
sectors. Workgroup-scope loads are served from it. Everything else (device and
system loads, stores, atomics) is passed to the L2 and invalidates the L1 copy
of the sectors it touches. The tile takes one request a cycle and returns one
64 B beat a cycle on the CU port. Its scope engine (``rl_scope``) orders
releases and acquires and has a design note of its own.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``rl_l1``
     - Tile top, instances only. Connects the checker, the scope engine and
       the pipeline.
   * - ``rl_l1_check``
     - Checks every request, assembles two-beat stores and answers malformed
       requests with an error beat.
   * - ``rl_scope``, ``rl_scope_order``, ``rl_scope_park``
     - Scope engine: acknowledgment counters and epochs, load ordering by
       grant, fences, parked releases and acquires.
   * - ``rl_l1_core``
     - Pipeline top, instances only. Connects the lookup stages to the MSHR
       file, the crossbar request queue, the data array and the fill and
       response stages.
   * - ``rl_l1_lookup``
     - Lookup stages P0 to P2: request pick, park register, tags, valid bits,
       pseudo-LRU, and the hit, merge, allocate or forward decision.
   * - ``rl_l1_mshr``
     - 32 MSHRs with their merge lists and the replay sequencer.
   * - ``rl_l1_fill``
     - Crossbar response register and the one-line holding buffer.
   * - ``rl_l1_rsp``
     - Hit and replay line buffer and the CU port arbiter.
   * - ``rl_l1_xreq``
     - Crossbar request built from the P1 decision, its queue, and the
       pipeline view for the scope engine.
   * - ``rl_l1_data``
     - Data array, one single-port macro per sector column.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Array
     - Organization
     - Implementation
   * - Data
     - 4 sector columns of 256 rows x 256 b, row = {set, way}
     - 4 x ``rl_ram_sp`` (fakeram7_256x256)
   * - Tags
     - 64 rows x 4 ways x 27 b, padded to 128 b
     - ``rl_ram_1r1w`` (two fakeregfile_64x64)
   * - Sector valid bits
     - 64 x 4 x 4
     - flops, so one cycle can clear them all
   * - Tree pseudo-LRU
     - 64 x 3 b
     - flops
   * - MSHR state and merge lists
     - 32 entries, 8 slots each, split by field
     - flops

Because every sector column is its own macro, any mix of sectors of one line
is read in one cycle, and a fill that writes two columns does not disturb a
hit that reads the other two.

Request path
------------

``rl_l1_check`` classifies every beat against the rules of the CU port. Good
requests wait in a three-beat queue. The first beat of a two-beat store waits
at the tail of that queue, hidden from the pipeline, until the second beat has
been checked. If either beat is bad, the first beat is taken back out and the
whole store gets one error beat, so the L2 never sees half of it. Malformed
requests also raise the error event (``ERR_MALFORMED`` with the request
address). ``o_cu_req_ready`` is derived from registered state only, and it
stays low in reset and until ``i_init_done`` has been seen. Checked requests
then pass the scope engine, which forwards relaxed accesses in the same cycle
with their warp's epoch.

A well-formed fence goes into one of five fence registers instead of the
queue, the lowest free one. Each register marks the queue entries of its
fence's own warp (``own_r``) as it is written. Once those have left, the
fence can be offered to the scope engine ahead of the queue head, though
never between the two beats of a store, and the engine takes a fence whether
or not the pipeline is ready. Of the fences that can be offered, the oldest
goes first, and an offered fence stays on offer until it is taken. A fence
therefore passes queued requests of other warps, which the CU contract
allows, and never a request of its own warp. Without the registers a fence
could wait in the queue behind loads of other warps that are held back for
room in the line buffer or in the crossbar request queue.

Five registers are enough for a fence never to wait in the queue as long as
the engine takes every fence offered and no store is split between P1 and
the queue head. At most three fences wait for requests of their own warps,
one for each queue entry. The others can be offered, and at most two of them
wait at a time, because while a fence is offered nothing leaves the queue,
so only a new fence joins them, and one leaves in every cycle. A fence that
finds every register full takes the queue, and it leaves the queue only as
its head. A fence with nothing of its warp queued usually waits for at most
one older fence and reaches the engine one or two cycles after its
acceptance. It can take three when the first beat of a two-beat store leaves
in the cycle it is accepted, because no fence is offered between the two
beats and an older fence of the store's warp goes first (Design review, row
C8).

Fences arriving back to back could keep the queue head waiting, so
``pass_r`` counts the fences taken while the head waits, and after
``N_WARP`` of them no register is refilled until the head has left. At most
``N_WARP + 5`` fences pass a head. Because a fence that finds no register
can always go into the queue, ``o_cu_req_ready`` still depends on the queue
alone. Every accepted beat is written into the free entry at the queue tail,
and only a push keeps it, so the choice between the registers and the
queue, which depends on the engine's ready, does not reach the queue's
write enable. The multiplexers in front of the request output have
registered selects (``fence_out_r``, ``fence_sel_r``) and cover only the
fields a fence uses: warp, tag, opcode, scope, semantic, half and last. The
choice of the next fence is computed for both outcomes of a pop of the queue
head, so the engine's ready, which comes late in the cycle, only selects
between the fence on offer and the two results.

A fence in a register waits while P1 holds the first beat of a two-beat
store for a full crossbar request queue and the second beat is at the queue
head, for as long as the bank takes nothing. This case is given in the
design review (Review of the later changes), and no test measures it.

.. list-table:: Fence registers of ``rl_l1_check``
   :header-rows: 1

   * - Register
     - Meaning
   * - ``fence_valid_r``
     - A fence waits in the register, one bit per register
   * - ``fence_warp_r``, ``fence_tag_r``, ``fence_scope_r``, ``fence_sem_r``
     - The fence of each register
   * - ``own_r``
     - Queue entries of each fence's warp, one bit per entry
   * - ``fence_older_r``
     - Age order of the fences, one bit per pair of registers
   * - ``fence_out_r``, ``fence_sel_r``
     - A fence is offered this cycle, and its register
   * - ``pass_r``
     - Fences taken while the queue head waited
   * - ``mid_store_r``
     - The first beat of a two-beat store has left the queue and its second
       beat has not

The checker asserts that the marks match the queued requests of each
fence's warp, that no two registers hold fences of one warp, that a fence is
offered only when none of its warp is queued and outside a store, that a
register is written only when free, that an offered fence and the queue head
stay in place until taken, and that ``pass_r`` stays within its limit.
The fence registers can put a waiting queue head aside for a cycle, so the
pipeline may see a request that was not taken disappear for a cycle. This is
harmless, because P0 reads the tags again in every cycle a request is offered
and keeps nothing of a request it has not taken.

The pipeline has three stages, all in ``rl_l1_lookup``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - Picks the clear pass of a parked release, an MSHR replay, the parked
       request or the queue head, in that order, and reads the tag row of its
       set. An entry into P1 that can produce hit or replay data also needs a
       free slot in the line buffer, counting what is already in P1 and P2.
   * - P1
     - Compares the four tags and checks the sector valid bits and the MSHRs.
       Decides hit, merge, allocate, forward or clear, performs the side
       effects and reads the data columns for a hit or replay.
   * - P2
     - The macro output is written into the line buffer.

In P1 a workgroup load whose sectors are all valid in one way is a hit. A load
with missing sectors merges into an MSHR of the same line when every missing
sector is pending there, none of them is stale, and the merge list has a free
slot. Otherwise it allocates an MSHR and queues one crossbar request
(``op`` load, ``id.fill`` = 1, ``id.mshr`` = the MSHR index, ``sectors`` = the
missing sectors). A device or system load, a store beat or an atomic is queued
for the crossbar as it is, clears the valid bits of its sectors in every way
whose tag matches, and marks its sectors stale in every pending MSHR of its
line. A two-beat store passes P1 twice. Only replays can pass P1 between its
beats, and they queue nothing, so the crossbar request queue keeps the two
beats back to back.

Only an allocation stalls in P1, when the MSHR that could take the load has
a full merge list, no MSHR or way is free, or a second MSHR would be blocked,
and the load then parks. A hit or replay waits only for a fill write to the
same sectors of any line, a forward only while the crossbar request queue is
full, and a merge never. The RTL derives these four decisions from their own
terms, so that the stall terms reach none of them in any synthesis
(Synthesis and timing, Seam budgets). The clear pass's invalidation and the
entries that P0 takes still follow the whole P1 decision.

A new MSHR takes its way in this order: the way of an MSHR already pending on
the line, the way that already holds some valid sectors of the line, an empty
way of the set that no MSHR holds, and finally the pseudo-LRU way among those
no MSHR holds. Only the last two write the tag and clear the way's valid bits.

A load that finds no free MSHR, a full merge list or no usable way leaves P1
for a one-entry park register, and the queue stops behind it. So does a load
that would allocate a blocked MSHR while another MSHR of the tile is blocked
(see Fills). It retries from P0 after any waiting replay. Parking is needed
to avoid a deadlock: replays use P1 too, and they are what frees MSHRs and
merge slots. P1 holds in place only for a one-cycle column conflict with a
fill write or for a full crossbar request queue, which drains on its own.

MSHRs and replays
-----------------

Each MSHR holds the line address, its way, per-sector pending, stale and error
bits, and up to eight merged loads (warp, tag, sector mask). The allocating
load is the first of them. Stale bits are set by invalidating accesses and by
the flash invalidate, and only on sectors that are still pending.

Once no sector is pending, the sequencer replays the merged loads one a cycle
through P0 and P1. A replay reads its sectors from the MSHR's way. When one of
its requested sectors came back with an error, the replay returns a single
beat with ``err`` and ``last`` set instead of its data beats. The MSHR retires when its last replay reads the array in P1.
Until then it keeps its way, and nothing else writes that way.

Fills
-----

Every crossbar response is first registered in ``rl_l1_fill``. A non-fill
beat waits there for the CU port. A fill beat is written into its MSHR's way
in the cycle after it is accepted, for the pending sectors of its half. Stale
sectors are written too, because the merged loads still replay from the
array, but they do not become valid. A beat with ``err`` set completes its
sectors without writing them, and a last beat with ``err`` set completes every
sector the MSHR still waits for, because a failed fetch can come back as one
error beat. A failed sector therefore keeps what the array holds, which may
be a valid copy installed by an older MSHR of the line.

Several MSHRs can be pending on one line (see below). They form a chain on
one way, and each younger entry is blocked until the one ahead of it retires.
A fill for a blocked MSHR goes into the one-line holding buffer and is written
when the MSHR becomes unblocked. At most one MSHR of the tile is blocked at a
time. A load that would allocate a second one parks until the first has been
unblocked.

This limit keeps the response register from waiting on the request path. The
holding buffer drains only after the older MSHR has replayed, and replays
share P1 with requests that wait for a full crossbar request queue. That
queue drains only while the L2 banks can deliver their responses, including
those to this tile. A second blocked MSHR's fill would stall the response
register behind the busy holding buffer and close that loop. Responses also
return in any order, so the fill that unblocks a chain can arrive behind the
fills of its younger entries. With one blocked MSHR, a fill for a blocked MSHR
meets a busy holding buffer only when the buffer holds an entry that has just
been unblocked, and the buffer drains in that cycle.

``o_xrsp_ready`` drops only while the response register cannot move, which
happens for that one cycle, when a non-fill beat loses the CU port, or while
the last beat of a system-scope acquire waits for its generation advance.

Response port
-------------

The CU port has three sources: the slot (fence completions of the scope
engine and error beats of the checker), crossbar beats, and the line buffer
with hit and replay data. The slot goes first, then crossbar beats, then the
line buffer, whose head takes the port ahead of crossbar beats after it has
waited 8 cycles. The slot gives way for one cycle after it has won twice in
a row against a waiting beat, so when both always have something to send,
the slot gets two cycles of every three and the beats the third.
A line buffer entry holds up to four sectors and is sent as one or two beats,
half 0 first. ``o_cu_rsp`` is registered, and beside it the port marks a store
or atomic response as an acknowledgment with its epoch for the scope engine's
counters. The engine can hold the last beat of a system-scope acquire in the
response register while the generation advance runs.

The slot's ready (``o_slot_ready`` of ``rl_l1_rsp``) is a register: it is low
in the cycle after the slot won twice in a row while a crossbar or line
buffer beat waited, and high otherwise. A refused beat leaves only on a
grant, so it is still there when the slot gives way, and the slot is never
refused twice in a row. The scope engine holds its answer until the slot
takes it. For example, with seven warps keeping a fence answer ready in every
cycle and a device load's data arriving, the data is refused twice and
leaves in the next cycle, then the next two fence answers go. When only the
slot competes with it, a beat is therefore on the CU port at most three
cycles after it was first offered (``test_response_fairness``, ``make
unit-l1``). A line buffer head that also competes with crossbar beats waits
in addition for its age limit. We let the slot win twice rather than once
because a store acknowledgment is itself a crossbar beat, so the slot cannot be
refused in the two cycles after it. The scope engine picks the fence whose
last older acknowledgment has just left ahead of other warps' fences, so such
a fence usually answers within the four-cycle target. A refused answer keeps
the engine's answer register full, and no fence is picked in that cycle, so
with several fences ready the slot sends at most two answers in three cycles
while beats wait. The scope engine note (Fences) gives the bound on a
fence's wait that follows from this.

Requests that meet on one line
------------------------------

Take line X, not resident, and a load L1 of sectors 0 and 1. It allocates MSHR
A on way 2. A load L2 of sector 0 merges into A. A store S of sector 0 then
marks sector 0 of A stale and clears nothing, because X has no valid sectors
yet. A load L3 of sectors 0 and 1 cannot merge (sector 0 of A is stale), so it
allocates MSHR B, blocked behind A on way 2, and B's request leaves at once,
behind S in the crossbar queue.

When A's fill returns, both sectors are written to way 2, but only sector 1
becomes valid. L1 and L2 replay and return the old value of sector 0, which is
correct because they were accepted before S. If B's fill arrives while A is
still replaying, it waits in the holding buffer, and it is written when A
retires. L3 then replays with the value stored by S, and sector 0 becomes
valid again.

Other meetings follow from the same rules.

* A hit needs every requested sector valid, so it never reads a sector that
  an MSHR will still write.
* A load that needs a sector that is valid and one that is pending merges,
  and its replay reads both from the reserved way.
* An invalidating access and a fill writing the same sector in the same cycle
  leave the sector invalid.
* Take MSHR A fetching sector 1 of a line and MSHR B behind it fetching
  sectors 0, 1 and 3. A installs sector 1, and B's fetch then fails. The loads
  merged into B get ``err``, while sector 1 stays valid with A's data, so a
  later hit on it, or a load that counted it as a hit when it allocated an
  MSHR for sector 2, reads the bytes A fetched.
* A tag written in P1 is bypassed into the next P1 lookup of the same set,
  because the register file returns old data for a row read in the cycle of
  its write.

Flash invalidate
----------------

``i_flash_inval`` of ``rl_l1_core`` clears every valid bit and marks every
pending sector of every MSHR stale in one cycle, including an MSHR allocated
in that same cycle. Pending fills still return to their merged loads. The
scope engine drives it for device- and system-scope acquires.

Parked releases
---------------

A store-release or release atomic waits in the scope engine's parking slot
until its release condition holds, and loads of other warps pass it in the
meantime. Its acceptance is already a refresh point of the sectors it writes
(interface specification, Memory ordering), so a load accepted after it must
not hit a copy of those sectors that was fetched before it. The access itself
invalidates them only when it issues into P1, which can be much later.

So we send a clear pass through the pipeline as the access parks. In the
cycle its last beat enters the parking slot, the engine registers the beat's
line address and sector mask (``i_clear_laddr``, ``i_clear_sectors``) and
raises ``i_clear_valid``. From then on its request port takes only fences
until P0 has taken the pass (``o_clear_take``), and P0 takes it ahead of
replays, the parked request and the queue. In P1 the pass acts like a store
beat of those sectors. It clears their valid bits in every way whose tag
matches and marks them stale in every MSHR pending on the line. Like a store,
it takes the sector mask, which holds every sector the access writes a byte
of. It queues no
crossbar request, produces no response, never waits in P1 and is not shown to
the scope engine as a request of any warp. A second release cannot park
while a pass waits, so one register holds it.

Clearing just those sectors is enough for the memory model, for these
reasons.

* A sector the release does not write has no new refresh point. Any copy of
  it that a load could hit before the release was accepted, it may still hit
  afterwards. This holds for the other sectors of the release's line and for
  every other line of the L1.
* A load accepted after the release enters P0 after the pass, because the
  port is closed until P0 has taken the pass, and so it reaches P1 after it.
  The sectors the release writes are invalid by then, and the load misses on
  them. Its fetch leaves the tile after the release was accepted, so it
  reaches the L2 after every store that had answered before that, and what
  it returns is never older than the refresh point.
* A fetch of the line that was already pending may have read the L2 before
  the refresh point. The pass makes its sectors stale exactly as a store
  does. The fill still answers the loads merged into it, which were all
  accepted before the release, but those sectors are not installed and take
  no more merges, so a later load of them allocates its own MSHR and fetches
  again. Sectors of that MSHR that the release does not write stay pending
  and keep taking merges.
* A load accepted before the release can still be in P1 or in the park
  register when the pass goes through. It may return data from before the
  release in any case, so it does not matter whether it hits before the pass
  or misses after it.
* A load of the release's own warp to the release's line is held at the port
  until the release issues (see the scope engine note). A load of that warp
  to another line is not touched by the pass.
* A fill that writes one of the sectors in the cycle the pass is in P1 leaves
  it invalid, as it does with a store.
* A load that misses after the pass can fetch the line before the held
  release reaches the L2 and return the old bytes. The memory model allows
  this, because a held release of another warp is not a store that the load
  must see until the release responds.

For example, say the L1 holds all four sectors of line X and an MSHR is
fetching sectors 0 and 1 of line Y when warp 6 parks a store-release of
sector 0 of X. The pass clears sector 0 of X. A later load of sectors 0 and 1
of X by warp 3 fetches sector 0 alone and replays both sectors from X's way, a
load of sectors 2 and 3 of X hits, and loads of Y still merge into its fetch.
If the release had been to sector 0 of Y instead, a later load of sector 0 of
Y would allocate a second MSHR on Y's way, while a load of sector 1 of Y would
still merge into the first.

The pass costs one P1 cycle for every parked release, during which the port
takes no request.

The gain shows in a release-heavy mix. In ``test_release_mix_hit_rate`` each
of the four CUs sends 1,500 requests over 16 shared lines, 55% workgroup
loads, 20% relaxed stores and 25% store-releases, and the testbench counts a
load as a hit when it is answered within 10 cycles, which no load that goes to
the L2 can be. The same stream with relaxed stores in place of the releases
gives the hit rate without any release.

.. list-table:: Workgroup-load hit rate of the release mix (``make test``)
   :header-rows: 1

   * - Stream
     - Hit rate
   * - 25% store-releases
     - 34.1% (1,127 of 3,305)
   * - Relaxed stores only
     - 39.4% (1,304 of 3,311)

These rates were not re-measured on the 1.0 sources. The test has no
bound of its own, and it prints both rates in its log.

Scope engine
------------

``rl_scope`` sits between ``rl_l1_check`` and ``rl_l1_core``. The core's
crossbar request queue (``rl_l1_xreq``) gives each forwarded store and atomic
the epoch from ``i_req_epoch`` in ``xid.epoch``, and the core shows the engine
what the engine needs to order loads: the CU request in P1 and in the park
register, every request pushed into the crossbar queue with its bank, and for
each load that leaves P1 whether it queued a request of its own or merged into
an MSHR (with the MSHR index). The engine also watches ``i_xreq_grant``, the
crossbar beat waiting for the CU port and the beats leaving on it, and it
hands the core the clear pass of each parked release. The scope engine note
describes the rules.

Timing
------

The longest path is in P1. It starts at the tag register file output, goes
through the 27-bit tag compares and the hit way, and ends at the data macro
address and enable, in parallel with the 33-bit MSHR line compares. Tags are
read in P0 whether or not P1 can take the request, so the P1 decision does not
reach the register file enable. The clear pass adds a multiplexer on the tag
read address and a term to P0's ready, both driven by a register of the scope
engine. The data macros are read and written from P1
and the fill register directly, and their output is registered in the line
buffer before the CU port multiplexer.

Verification
------------

The unit testbench in ``dv/unit/l1`` runs the tile in Verilator under cocotb
against a behavioural crossbar and L2 with random latency. The crossbar model
has a four-beat queue per bank, each bank takes a beat with a random
probability, and a grant pulse follows every taken last beat. The model
applies stores and atomics in CU acceptance order, so every load must return
the bytes the memory held when the tile accepted it. A test can have the next
fill of a line returned late, behind younger responses of its bank. The
tests of parked releases have each release write the bytes the memory already
holds, because the model applies a store when the tile accepts it, while the
L2 model sees a parked release only when it issues. The scope engine's tests
(``test_scope.py``) run in the same build. ``make unit-l1`` runs them at the
product's sizes and ``make unit-l1-layout`` at the ``RL_LAYOUT`` sizes. For a
single run, ``python3 dv/unit/l1/test_l1.py`` also works (``SIM_BUILD`` names
the build folder, and ``L1_SEED``, ``L1_COUNT`` and ``L1_TESTCASE`` select the
random run).

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``test_hit_after_miss``
     - Miss, hits, partial refetch after a device load
   * - ``test_store_invalidates``
     - Stores and atomics clear valid sectors
   * - ``test_merge_eight``
     - Eight merges, stall on a full merge list, one fetch
   * - ``test_stale_and_holding``
     - Stale MSHR, chained MSHR, holding buffer, install of the younger fill
   * - ``test_two_blocked_fills``
     - Chains whose head fill returns last, on one line and on two lines
   * - ``test_fill_port_with_held_bank``
     - Chain fills pass the response port while a full crossbar request queue
       holds P1 and the chain head's replay
   * - ``test_parked_release_refreshes``
     - A load of another warp misses on the sector that a parked
       store-release writes, in a line fetched before the release
   * - ``test_parked_release_clears_sectors``
     - One- and two-beat parked releases refetch only their own sectors,
       while the other sectors of their lines and other lines keep hitting
       and the L1 is not flashed
   * - ``test_parked_release_stales_fetch``
     - A parked release makes the pending sectors it writes stale, so a later
       load fetches them again, while a load of another sector of the line
       and a load of another pending line still merge
   * - ``test_error_fill``
     - Error fills are not installed and replays carry ``err``
   * - ``test_error_fill_keeps_valid``
     - A failed fill of a younger MSHR of a line, from the holding buffer and
       written directly, leaves the sector an older MSHR installed
   * - ``test_refused_requests``
     - Every malformed case, and a fence and non-relaxed accesses served
   * - ``test_acquire_clears_l1``
     - Device acquire fences clear valid bits and make pending fills stale
   * - ``test_full_mshr_file``
     - 40 misses against 32 MSHRs
   * - ``test_hit_throughput``
     - At least 0.9 response beats a cycle for one- and four-sector hits
   * - ``test_random``
     - Mixed traffic over two crowded sets, poisoned lines, fences,
       acquires and releases of every scope
   * - ``test_random_fetch_errors``
     - Mixed traffic over eight lines of one set with 15 % of the fetches
       failing as one error beat. Every workgroup load returns the bytes of
       memory or one error beat.
   * - ``test_reset_in_traffic``
     - Reset with requests in flight, then new traffic

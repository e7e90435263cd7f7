Scope engine
============

Every L1 tile has one scope engine (``rl_scope``). It sits between the request
checks (``rl_l1_check``) and the L1 pipeline (``rl_l1_core``) and implements the
release and acquire rules of the interface specification (Scopes and
semantics) with the decisions recorded in the protocol models document
(Decisions for the specification). Loads, stores and atomics with a relaxed
semantic pass straight through to the pipeline in the same cycle. Fences never
enter the pipeline: the engine keeps them in a per-warp table and answers them
on the response slot of the CU port. Stores and atomics with a release part are
parked in a per-warp slot and sent into the pipeline later, while younger
requests of their warp go ahead.

The engine is split into three modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``rl_scope``
     - Request decode and port stalls, epochs and acknowledgment counters, the
       fence table, acquire tracking, the generation advance handshake and the
       release wait report
   * - ``rl_scope_order``
     - Queue positions per bank, the record of each warp's last ungranted
       load, the snapshots of parked releases and the fetch position of each
       MSHR
   * - ``rl_scope_park``
     - The parking slots, their register file of beats and the sequencer that
       issues a released access into the pipeline

Per-warp state
--------------

.. list-table::
   :header-rows: 1

   * - State
     - Width
     - Meaning
   * - ``epoch_r``
     - 1
     - Current epoch, carried in ``xid.epoch`` of every store and atomic
   * - ``count_r``
     - 2 x 8
     - Outstanding stores and atomics of each epoch
   * - ``fence_*_r``
     - 14
     - The warp's fence: tag, release part and its old epoch, acquire kind,
       advance done
   * - ``acq_*_r``
     - 10
     - An acquire access waits for its response: tag, system scope
   * - Load record
     - 4 x (1 + 6)
     - Per bank, the queue position of the last load not yet granted
   * - Snapshot
     - 4 x (1 + 6)
     - The load records copied when a release was parked
   * - Parking slot
     - Line address and four control bits in flops, 2 x 602 bits in the register file
     - Line address, old epoch and beats of a parked store or atomic
   * - ``stamp_r``
     - 16
     - Cycle in which the warp's release arrived
   * - ``lap_r``
     - 2
     - Wraps of the cycle count since the stamp, saturating at two
   * - ``reach_r``
     - 7
     - Warp number plus one plus the answers picked since the warp's fence
       became ready, for the budget of the express pick

Store acknowledgments and epochs
--------------------------------

A store or atomic counts in its warp's current epoch when its last beat is
handed to the pipeline, and it carries that epoch through the crossbar and the
L2 bank, which copy it into the response. When the response beat leaves on
the CU port, ``rl_l1_rsp`` marks it as an acknowledgment (``o_cu_rsp_ack``)
with its epoch, and the counter of that epoch decrements. An increment and a
decrement of the same counter in one cycle cancel.

Every release flips its warp's epoch as it leaves the request port, whatever
its scope, and then waits for the counter of the old epoch to reach zero.
Younger stores count in the new epoch, so they never hold it up. The epoch
can flip only into a counter that is zero (``a_flip_into_zero``), because the
previous release of the warp completed only once that counter had drained.
For example, warp 5 stores X (epoch 0), issues a release fence (epoch flips
to 1), and its younger stores count in epoch 1. The fence answers once
counter 0 is zero, however many epoch-1 stores are still in flight.

A counter is 8 bits wide, and it never wraps, because the block can hold at
most 108 stores and atomics of one warp that are counted and not yet
acknowledged. From its increment to its acknowledgment each of them sits in
one of the places below. A two-beat store takes two entries of a queue of
beats, so one-beat stores give the most. The CU contract alone would allow
256 of them, one per tag, which is one too many.

.. list-table:: Counted stores and atomics of one warp, product sizes
   :header-rows: 1

   * - Place
     - Limit
     - Stores
   * - P1 of the L1 pipeline
     - One request
     - 1
   * - Crossbar request queue of the tile
     - ``L1_XQ_DEPTH`` beats
     - 4
   * - Crossbar queue of the tile and a bank, and the bank's output register
     - ``XREQ_DEPTH`` + 1 beats, four banks
     - 20
   * - Input FIFO of a bank
     - Two beats, four banks
     - 8
   * - Payload entries of a bank, held from P0 until P4 writes the store,
       also while it waits in the replay queue
     - ``L2_PAYLOAD``, four banks
     - 16
   * - Write-through entries of a bank, reserved at P2 and freed when the
       acknowledgment pass takes them at P4
     - ``L2_WT``, four banks
     - 32
   * - Response credits of a bank toward the tile, which cover a response
       from P0 through the bank's response register and the crossbar response
       queue
     - ``XRSP_DEPTH``, four banks
     - 24
   * - Crossbar response register, the tile's fill register and the CU port
       register
     - One beat each
     - 3
   * - Total
     -
     - 108

A store in P3 or P4 holds a payload entry together with a write-through
reservation or a credit, so the sum is an upper bound. At the ``RL_LAYOUT``
sizes it is 90, and at ``RL_FORMAL`` it is 50. The proof of the engine
assumes at most 255 in flight, which these bounds cover. In every simulation
``a_count_overflow`` checks that no counter increments from 255.
``test_system_one_warp_stores_held`` (``make test``) comes closest. One warp
sends one-beat window stores to all four banks while the host holds its
write responses, and the test requires 80 of them outstanding at the CU port
at once, so at least 77 are counted (the checker's queue holds the other
three). Their credits stay unused there, because no acknowledgment is on its
way. A bank's fourth payload entry stays free as well, because three stores
that replay for a write-through entry keep the bank's P0 from taking another
store.

Load ordering by grant
----------------------

A load is ordered once its bank has taken it from the crossbar. For each bank
the tile counts the requests it pushes into its crossbar queue (one per
request, at its last beat) and the grants that come back on
``i_xreq_grant``. The n-th request pushed for a bank is its n-th grant, so a
load's queue position is the push count after its own push. Positions are 6
bits wide, and since a tile never has more than about ten requests ungranted
per bank, two positions in flight are compared by the sign of their
difference.

.. list-table:: Load record updates
   :header-rows: 1

   * - Load leaving P1
     - Record of its warp and bank
   * - Hit
     - Unchanged, the hit is ordered at once
   * - Device or system load, or a miss that allocates an MSHR
     - Set to the new position
   * - Merge into an MSHR whose fetch is not yet granted
     - Set to the fetch's position only if that is younger than the record
   * - Merge into an MSHR whose fetch was granted
     - Unchanged

A record, a snapshot and an MSHR's fetch position are cleared by the grant
of exactly their position, so after a counter wraps an old position can never
look pending again. P1 events reach the records one cycle late, because the
merge decision hangs off the MSHR lookup in P1. The engine therefore treats a
warp whose load event is still in that register like a warp with a request
in P1.

A release's load condition holds when every record it depends on is clear.
A fence blocks its warp, so it uses the live records of its warp. A parked
release uses a snapshot of them. The snapshot is taken as the release is
parked, and the port holds a release until its warp has nothing in P1, in
the pipeline's park register or in the event register, so that every older
load has been recorded.

Fences
------

A fence is taken into the fence table of its warp and answers through the
slot once its conditions hold.

.. list-table:: Fence conditions
   :header-rows: 1

   * - Fence
     - Waits for
     - Then
   * - Workgroup acquire
     - Nothing
     - Answers
   * - Release, any scope
     - Old-epoch counter zero, loads granted
     - Answers
   * - Device acquire
     - Loads granted
     - Clears the L1 and answers
   * - System acquire
     - Loads granted, then the generation advance
     - Clears the L1 when the advance is done, then answers
   * - Acq_rel
     - The release part, then the acquire part of its scope
     - As above

Every condition above also needs the warp to have no request left in the
pipeline, so that its last loads are recorded. All of them stay true once
they hold, because the warp issues nothing while its fence waits. At most one
fence is picked a cycle, into the answer register that feeds the slot. The
table picks round robin: it answers the first ready warp above the warp it
answered last, and wraps to the first ready warp when there is none. For
example, with fences of warps 0, 1 and 7 ready and warp 1 answered last, warp
7 answers next, then warp 0, then warp 1. Both halves of the pick are priority
encoders that work side by side, so the pick costs a masking gate and a
multiplexer more than a fixed-priority encoder, and no cycle.

A fence whose last older acknowledgment has just left would often find other
fences ready ahead of it in round-robin order, for example release fences of
other warps that had nothing to wait for. The table therefore has an express
pick. When an acknowledgment takes the old-epoch counter of a waiting release
fence from one to zero, that warp is registered as the express warp
(``express_r``, ``express_warp_r``), and in the next cycle the table picks it
instead of the round-robin result, provided its fence is ready then. A system
acq_rel fence still needs the generation advance and does not take the
express pick. A fence that reaches the engine in the cycle of its last older
acknowledgment, or in the cycle after it, is not in the table when the
counter drops to zero. The engine therefore keeps the zeroing acknowledgment
for one cycle (``zero_r``) and registers a release fence taken in either
cycle as the express warp too. The register holds one warp. When a zeroing
acknowledgment of a waiting fence (``express_wait``) and such a late fence
(``express_late``) come in the same cycle, the acknowledgment's warp is
registered and the late fence is not. The express warp stays registered
until its fence is picked, unless a later acknowledgment registers another
warp.

The express pick moves the round-robin pointer to the express warp, as every
pick does, so it jumps over the ready fences that lie between the old pointer
and the express warp. A fence that is jumped over waits up to a full round
more, so a jump is allowed only within a budget. The round robin alone keeps
the invariant that the answers of other warps picked since a fence became
ready, plus the warps strictly between the pointer and that fence, are at
most ``N_WARP - 1``, because every pick moves the pointer past at least one
warp towards it. Jumping over a fence keeps the invariant if its count of
answers so far is no more than the number of warps strictly between it and
the express warp in round-robin order. A fence that the pick does not jump
over keeps it in any case. The table checks this for every ready fence that
would be jumped over, and falls back to the round-robin result if any fails.
A ready fence therefore waits for at most ``N_WARP - 1`` answers of other
warps, however often they release, although one warp may be among them
twice. For example, with 48 warps, rival fences of warps 24 to 31 ready and
warp 27 answered last, an express pick of warp 5 jumps over warps 28 to 31.
If warp 30 has seen three answers since it became ready, the jump is allowed,
because 22 warps (31, 32 to 47 and 0 to 4) lie between warp 30 and warp 5.

Each warp keeps ``reach_r``, its own number plus one plus the answers picked
since its fence became ready, so the check is one compare per warp against
the express warp, or against the express warp plus ``N_WARP`` for a warp
above it. The express warp, the pointer and ``reach_r`` are registers, so the
jump check is ready before the round-robin encoders have finished, and the
pick gains one multiplexer after them. The express warp itself is set from
the acknowledgment on the CU port by a zero test of the decremented count,
which the counter update already computes, and for a fence arriving with its
acknowledgment from the fence taken at the port, which adds a warp compare
beside the epoch flip.

The CU port can refuse the slot (``i_slot_ready`` low) for one cycle after
the slot won twice in a row against a waiting response beat, so that fence
answers cannot starve crossbar and line buffer beats (L1 tile note, Response
port). The answer register then holds its answer, and no new fence is picked
until the slot takes it. The checker's error beats share the slot. An error
beat waits while a fence answer is in the register, and once that answer
leaves, no new fence is picked in the same cycle, so the error beat goes
next. Fence answers and error beats therefore take turns as well. Every
signal that gates the pick (the slot's ready, the error beat's valid and the
answer register's valid) is a register, so the gate adds one AND to the pick
and no cycle.

A fence that arrives with its conditions already met, while no fence in the
table is ready, is answered without entering the table (``direct_go``,
``direct_fire``). Its answer is loaded into the answer register in the cycle
the engine takes it, which saves the cycle in the table. It passes no ready
fence, so the round-robin pointer and the budget are left as they are. A
system acquire fence always goes through the table, because it needs the
generation advance.

The latency of a release fence counts from the later of its acceptance and its
last older acknowledgment. When the acknowledgment comes last, the counter is
zero one cycle after the acknowledgment is on the CU port, the fence is picked
in that cycle by the express pick, its answer takes the port in the next
cycle, and the CU sees it in the cycle after that, three cycles after the
acknowledgment. When the acceptance comes last, the request checker offers
the fence to the engine in the next cycle, the direct pick loads its answer,
and the CU sees it three cycles after the acceptance. A fence whose older
load is still queued in front of a busy bank waits for that load's grant, as
the load-buffering rule requires.

When fences of several warps of a CU are ready together, they wait for each
other, and the four-cycle target cannot be met in general. The engine loads
one answer a cycle, and the slot refuses an answer for one cycle after two
wins in a row while a beat waits, so with the response port busy it sends at
most two answers in three cycles. The CU, however, can hand over a fence in
every cycle. For example, twelve fences accepted in twelve consecutive cycles,
each after its stores were acknowledged, need twelve slot cycles while load
data keeps a beat waiting. The last of them is answered at least eight cycles
after its acceptance.

The wait is bounded by the answers of other warps that go out ahead of a
fence. We call the later of its acceptance and its last older acknowledgment
the fence's reference cycle. A fence can be picked one cycle after it when the
acknowledgment came last, and at most three cycles after it when the
acceptance came last: two to be picked from the table, and one more when the
checker offers another warp's fence first (L1 tile note, Request path). From
then on
an answer is loaded in every cycle in which the answer register can take
one, each answer takes one slot cycle, and at most one refused cycle follows
every two answers. A fence whose pick can come ``lead`` cycles after its
reference and that sees ``n`` answers of other warps go out ahead of it is
therefore answered at most ``lead + (n + 1) + ceil((n + 1) / 2)`` cycles
after its reference. An error beat of the checker takes a slot cycle between
two answers and counts in ``n`` like an answer. The fairness bound limits
``n`` to ``N_WARP``, the ``N_WARP - 1`` answers picked while the fence is
ready and one already in the answer register. When only ``k`` warps of the
CU release and each release fence follows a store of its own warp, ``n`` is
at most ``k - 1``, because another warp needs a store's round trip through
the L2 before its next fence is ready, and that takes longer than the wait.
For twelve releasing warps the bound is 3 + 12 + 6 = 21 cycles.
``test_target_fence_latency_warps`` (``make test``) checks both the formula
and the 21 cycles for every fence, and its measured cases are given in the
verification note (Fence latency of several warps).

Parked releases
---------------

A store or atomic with a release or acq_rel semantic flips the epoch, copies
its warp's load records into the snapshot and is written into its warp's
slot, beat by beat, at register-file address ``{warp, half}``. It issues when
the counter of its old epoch is zero and its snapshot is clear. It then counts
in the epoch current at that moment, so the warp's next release waits for its
acknowledgment. Issued beats go into the pipeline ahead of new requests, but
never between the two beats of a store that is passing through. We read a
beat from the register file one cycle before it is offered and read it again
every cycle until the pipeline takes it, because the register file keeps its
output for one cycle only.

Only one parked access issues at a time. The sequencer picks among the ready
slots round robin from the warp after the one it issued last, in the same way
as the fence table, so a ready slot waits for the issue in progress and for
at most one issue of every other warp. An issue takes a register-file read
and one cycle for each beat the pipeline takes.

While a slot is full, the port stalls on a second release of the same warp
and on any younger access of that warp to the parked line. The stall holds
the whole port, so requests of other warps behind it wait too. Requests of
other warps to the parked line are not held, so they can reach the L2 before
the parked store although the CU accepted them after it. For example, warp 6
parks a store-release of X, warp 1 stores X, and warp 3 loads X: the L2 can
see warp 1's store, then warp 3's load, then warp 6's store.

The acceptance of a parked access is a refresh point of the sectors it
writes, so the loads that pass it must not hit copies of those sectors that
were fetched before it. As its last beat enters the slot, the engine
registers a clear pass with the beat's line address and sector mask
(``o_clear_*``), and until the L1 pipeline has taken it (``i_clear_take``)
the port takes only fences. The pass clears those sectors in P1 and makes
them stale in the MSHRs pending on the line (L1 tile note, Parked releases).
Without it, warp 3's load in the example could hit a copy of X fetched before
the store-release was accepted. The rest of the L1 keeps its data, because
the release is a refresh point of no other sector.

Acquires
--------

A load or atomic with an acquire or acq_rel semantic at workgroup scope needs
nothing from the engine. At device scope we note its tag, and when its last
response beat is taken for the CU port, the L1 valid bits are cleared and
every pending MSHR becomes stale in that same cycle. The warp sees the data
one cycle later. At system scope the last beat waits in the response register
of ``rl_l1_fill`` (``o_beat_hold``) while the engine runs the generation
advance, and it is released together with the L1 clear once the advance is
done. An atomic with acq_rel does its release part in the parking slot and
registers its acquire part when it issues.

Generation advance
------------------

System-scope acquires of the tile run one advance at a time. ``o_sys_acq_req``
rises for one acquire and stays high until ``i_sys_acq_done`` is seen, and
done may come in the cycle of the request. A held response beat is served
before a waiting fence, because it stalls every response of the tile, but not
right after another held beat while a fence waits. Back-to-back system-scope
load-acquires therefore let a waiting fence have every other advance. Among
waiting fences the advance goes round robin, as the fence answers do. The
system-scope unit (``rl_sys``) answers a request once the advance it joined
has reached every bank (see the system-scope note, Generation advances).

Release wait
------------

For every release the engine reports the cycles from its arrival at the
engine to the fence answer leaving the table or to the parked access issuing
(``o_release_valid`` and ``o_release_wait``, one report a cycle, the larger if
a fence and a parked access finish together). Every wait from 65,535 cycles
on is reported as 65,535. The arrival is stamped with a 16-bit cycle count,
and each warp also counts the wraps of that count since its stamp, up to two
(``lap_r``). After one wrap the 17-bit difference decides whether the wait has
reached the cap, and after two it has. The register block keeps the maximum
over all tiles in ``RELEASE_WAIT_MAX``.

Ports
-----

.. list-table:: ``rl_scope`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_req_*``, ``o_req_ready``
     - In
     - Checked requests from ``rl_l1_check``
   * - ``o_req_*``, ``o_req_epoch``
     - Out
     - Requests into the L1 pipeline with their epoch
   * - ``i_p1_*``, ``i_wait_*``
     - In
     - CU request in P1 and in the pipeline's park register
   * - ``i_push``, ``i_push_bank``
     - In
     - Last beat of a request into the crossbar queue
   * - ``i_load_*``, ``i_alloc*``, ``i_merge_idx``
     - In
     - A load left P1 with a crossbar request, or merged into an MSHR
   * - ``i_xreq_grant``
     - In
     - Bank grant of one of this tile's requests
   * - ``i_beat_*``, ``o_beat_hold``
     - In, out
     - Crossbar beat waiting for the CU port, and its hold
   * - ``i_cu_rsp_*``
     - In
     - Beat on the CU port, with its acknowledgment flag and epoch
   * - ``i_err_rsp_*``, ``o_err_rsp_ready``
     - In, out
     - Error beats of the checker
   * - ``o_slot_*``, ``i_slot_ready``
     - Out, in
     - Response slot of the CU port, and its ready, which is low for one
       cycle after two slot beats in a row
   * - ``o_flash``
     - Out
     - Clear every L1 valid bit and make every pending MSHR stale
   * - ``o_clear_*``, ``i_clear_take``
     - Out, in
     - Clear pass of a parked release (line address and sector mask), and
       its take by P0
   * - ``o_sys_acq_req``, ``i_sys_acq_done``
     - Out, in
     - Generation advance handshake
   * - ``o_release_valid``, ``o_release_wait``
     - Out
     - Release wait report

Timing and storage
------------------

Checked requests reach the pipeline through a multiplexer and the port stall
logic (a 48-way lookup of the parked line and a 33-bit compare). Zero
detection of the 96 counters, the fence pick and the slot register fill one
cycle. The direct pick selects the arriving fence's zero flag and load record
beside the port stall, and it adds one multiplexer behind the pick into the
answer register. The parking register file is 128 rows of 602 bits behind
``rl_ram_1r1w``, which becomes 20 fakeregfile_64x64 macros in synthesis. The
rest is in flops: about 1,350 for the load records, as many for the
snapshots, 1,600 for the parked line addresses, 800 for the counters, 38
for the clear pass, 144 for the warp masks of the three round-robin picks
and about 350 for the express pick (``reach_r`` and the express warp).

Verification
------------

The L1 unit testbench runs the scope tests beside the L1 tests. Its crossbar
model has a four-beat queue per bank, lets a bank be held or take a set number
of requests, and pulses the grant one cycle after a bank takes a last beat. The
CU model keeps a warp silent while its fence or acquire is outstanding. Every
test checks, as requests complete, that each store and atomic carries the
epoch the model expects, that no release completes before an older store of
its warp was acknowledged or an older load with a crossbar request was
granted, and that no far acquire fence completes before those loads.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``test_epochs_and_fences``
     - Epochs of stores across release fences and store-releases of every scope
   * - ``test_release_behind_stuck_store``
     - Store-release and release fence behind a store stuck at a held bank,
       younger stores of the parked warp flowing, release wait report
   * - ``test_release_wait_cap``
     - Release fence and store-release that wait over 131,072 cycles for
       stores at a held bank, both reported as 65,535
   * - ``test_load_order_by_grant``
     - Release fence, store-release and acquire fence behind a load stuck at a
       held bank, and their completion soon after its grant
   * - ``test_merged_load_record``
     - A merge into an older fetch keeps the record, a merge into a younger
       fetch replaces it
   * - ``test_acquire_fill_in_flight``
     - Acquire fence and load-acquire while a fill is in flight, the fill
       answers its loads and is not installed
   * - ``test_system_acquire_order``
     - Advance only after older loads are granted, L1 cleared only after the
       advance, one advance at a time, system load-acquire held
   * - ``test_parked_stalls``
     - Port stall on a younger access to the parked line and on a second
       release
   * - ``test_fence_latency``
     - Device release fences with hit data streaming on the port
   * - ``test_fence_fairness``
     - Release fence of the highest warp, ready at its older load's grant
       while seven lower warps keep a fence ready in every cycle
   * - ``test_park_fairness``
     - Store-release of the highest warp, ready at its older store's
       acknowledgment while seven lower warps keep parking two-beat
       store-releases
   * - ``test_response_fairness``
     - Crossbar data of a device load, hit data from the line buffer and the
       error beat of a malformed request of the highest warp, each while seven
       lower warps keep a fence answer ready in every cycle
   * - ``test_system_fence_fairness``
     - System acquire fence of the highest warp waiting for the generation
       advance while seven lower warps issue system-scope load-acquires back
       to back
   * - ``test_random`` (L1 tests)
     - Fences, load-acquires, acquire atomics and releases mixed with the L1
       traffic

All of these tests run in ``make unit-l1`` at the product's sizes and in
``make unit-l1-layout`` at the ``RL_LAYOUT`` sizes. ``test_fence_latency``
fails when a fence answers more than four cycles after the later of its
acceptance and its last older acknowledgment, which is the target.

The fairness tests take the highest warp of the build (47, or 7 at the
``RL_LAYOUT`` sizes) against warps 0 to 6, which keep releasing until well
after it is served. A fair pick serves it after at most one release of each
of the seven, so the fence must answer within 15 cycles of its load's grant
(the 8 cycles that ``test_load_order_by_grant`` allows, plus one answer for
each rival), and the store-release must issue within 36 cycles of its store's
acknowledgment (the issue in progress, one issue of each rival and its own,
at most four cycles each for the read, two beats and the clear pass of a
newly parked release). Each test also fails when the rivals stopped before
the high warp was served.

``test_response_fairness`` bounds the wait of a response beat at the CU port
in the same setting. With the slot refused after two wins in a row, a
crossbar or line buffer beat must be on the CU port within three cycles of
first being offered, and the error beat within three cycles of its request
(two, plus one fence answer ahead of it). In ``test_system_fence_fairness``
the fence may see at most three advances start between its acceptance and
its answer: the one in progress, one for a held beat and its own. Every test
logs the cycles or advances it measured.

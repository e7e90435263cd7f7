L2 bank pipeline (rl_l2_pipe)
=============================

Each L2 bank runs every request through one six-stage pipeline that never
stalls. A pass that cannot finish does not hold the pipeline. It leaves a
descriptor in the replay queue and is issued again once its cause has cleared.
``rl_l2_bank`` joins the pipeline to the bank's MSHR file (``rl_l2_mshr``),
which owns the AXI ports.

The pipeline is split over eight files. ``rl_l2_pipe`` only joins the other
parts. ``rl_l2_pipe_stage`` holds the initialization walk, the stage
registers, the tag array, the pseudo-LRU bits and the window kind, generation
and installed flag of every MSHR.
``rl_l2_pipe_front`` is P0 and P1: the response credits, the issue choice, the
tag compare and the same-set and same-line flags. ``rl_l2_pipe_decide`` is P2:
the bypass of tag state written since the tag read, the hazard checks, the
victim choice and the decision. ``rl_l2_pipe_data`` holds P3 to P5 with the
data and byte-valid arrays and the atomic ALU (``rl_l2_atom``).
``rl_l2_pipe_input`` collects crossbar beats and keeps the store and atomic
payloads, ``rl_l2_pipe_replay`` is the replay queue, and ``rl_l2_pipe_pkg``
has the types they share.

Stages
------

=====  =================================================================
Stage  Work
=====  =================================================================
P0     Pick a fill, a write-through acknowledgment, a scrub pass, a
       replay or a crossbar request. Reserve its response beats and
       array slots. Read the tag row.
P1     Compare the 16 tags. Compare the line and set with every older
       pass and with the replay queue. Decode the host window. Read the
       LRU bits.
P2     Apply state written by older passes, check hazards and the MSHR
       file, choose a victim and decide. Allocations, merges and MSHR
       releases go to the MSHR file at the end of this cycle.
P3     Read the data columns and the byte-valid row, and an atomic's
       operands from its payload. Update LRU. Report the outcome to the
       replay queue and return unused credits.
P4     Write tag state. Merge store or fill data, run the atomic ALU, send
       a dirty victim to the write-back buffer, send the first response
       beat, accept a fill.
P5     Write merged data and byte-valid bits, with an atomic's new word
       merged in. Send the second beat of a two-half load. Wake the
       requests waiting on a fill. Push a window store or atomic to the
       write-through unit.
=====  =================================================================

We write tag state at P4 rather than P3, because a partial store only learns
whether its sector became full once the byte-valid row has been read.

Storage
-------

================  ==========================================  =====================
Array             Organization                                Wrapper
================  ==========================================  =====================
Data              4 sector columns of 1,024 x 256 b, row =    ``rl_ram_sp`` each
                  {set, way}
Byte valid        1,024 x 128 b, one row per line             ``rl_ram_sp``
Tags and state    64 x (16 x 42 b), one way written per pass  ``rl_ram_1r1w``
Pseudo-LRU        64 x 15 b                                   flops
Replay queue      48 descriptors of 77 b plus 18 b of state   flops
Payloads          4 x (1,024 b data + 128 b mask)             flops
================  ==========================================  =====================

The replay descriptors are kept as two arrays, the 33-bit line address and the
other 44 bits. Synthesis rounds the 48 entries up to 64 and refuses an
inferred memory of more than 4,096 bits, which one 77-bit array would exceed.

A way keeps a 25-bit tag, per-sector valid, full and dirty bits, a window bit
and a 4-bit generation, both set when the line is allocated. A line is
present when its tag matches and at least one sector is valid. The byte-valid
bits of a sector mean something only while the sector is valid and not full.

Slots and response beats
------------------------

The single-port macros have no byte mask, so a store or fill reads its sectors
at P3, merges at P4 and writes at P5. A P5 write and the P3 read of the pass
two behind it would land on one macro in the same cycle. P0 therefore refuses
a candidate whose P3 reads overlap the P5 writes reserved by the pass now in
P2. The reservation is made at issue from the request type (a store writes its
sectors and the byte-valid row, a fill writes its sectors), so it does not
depend on P2's decision. A pass that evicts a dirty victim (a load miss, an
atomic miss or a store) reads every column at P3, which P0 could not know, so
P2 replays it when the pass two ahead writes anything.

An atomic reserves a read and a write of its one sector column and no
byte-valid slot. An atomic that will take its old value from the atomic right
ahead of it reserves no read (see Atomics), so it can issue while that write
is two stages ahead.

Such atomics can issue every cycle, and each one writes its column at P5. A
fill or load that reads that column would then be refused at P0 for as long
as the stream lasts. When the fill, or the entry the replay queue has picked,
is refused for its slots, P0 therefore issues no store or atomic (from the
queue or the crossbar) until it has gone. Loads, acknowledgments and scrub
passes still issue. The pass in P2 then reserves no write within two cycles,
so a waiting fill goes at most two cycles later, and the picked entry goes
soon after unless a fill takes P0 first. Without the hold, a load miss queued
ahead of a long stream of same-word atomics on its column would wait for the
last atomic. ``test_fill_behind_atomics`` (``make unit-l2``) sends such a
load ahead of 1,200 atomics, at one a cycle with a 20-cycle memory, and fails
unless the load is answered within 300 cycles and before half of the atomics
are done.

Responses leave from one register, the first beat loaded at P4 and the second
at P5. A pass issued one cycle after a two-beat load would collide with that
load's second beat, so P0 holds back any request with a response while the
pass in P1 reserved two beats. Loads only need the data arrays for reads, so
a stream of four-sector hits issues every other cycle and a stream of
one-sector hits every cycle.

Each tile has ``XRSP_DEPTH`` credits. P0 issues a request only when its tile
has a credit for every beat it may send, and subtracts them. P3 returns the
beats the pass did not use (all of them for a replay, one of two for an error
response). ``i_rsp_credit`` returns one per beat that left the crossbar queue.
``o_rsp_room`` is high while two credits are left.

State bypass
------------

A pass reads its tag row at P0 and decides at P2, and the older passes in
between may have written the row. P2 overlays the writes of the passes in P3,
P4 and P5 and of the one that just left P5 (four records), and the LRU updates
of the passes in P3 and P4. A written way takes the record's state, and its
tag match becomes the precomputed "same line" flag of that pass, because every
pass writes its own line.

The records of P3 and P4 carry a store's fullness as it was before the merge.
Only a pass to the same line could care, and such a pass replays on the
conflict anyway.

Decisions
---------

P2 takes the first case that applies.

#. A fill always proceeds. Sectors fetched without error become valid and
   full, the others are left as they were.
#. A scrub pass clears stale window lines of its set, and an acknowledgment
   pass answers a write-through (see Host window).
#. A load or atomic marked with a read error gets one error beat.
#. A same-line conflict or an older queue entry for the line replays.
#. A line in the write-back buffer waits for its write response.
#. A pending MSHR for the line: a load or atomic whose missing sectors it does
   not cover merges them while the MSHR still accepts merges and is of the
   request's kind and, for the window, the current generation. Either way the
   request waits for that MSHR. An MSHR whose fill has been installed is no
   longer pending. The first request that gets here releases it and goes on.
#. New window traffic that may not start now replays (see Host window).
#. A present line: a load with every sector full hits, an atomic whose sector
   is full is performed, and a store writes.
#. A load or atomic that misses sectors of a present line allocates an MSHR on
   the same way for the span of its missing sectors.
#. Otherwise we need a victim. A store takes it and writes at once, without a
   fetch. If the victim is dirty, the store also reserves a write-back entry
   (an allocation with no sectors), which needs no free MSHR. A load or atomic
   allocates an MSHR for the span of its sectors, and a dirty victim also
   takes a write-back entry.

A present line that is stale, or of the other kind, counts as missing from
step 8 on, and its own way is the victim. If that way is in use or held, the
request replays.

A request that waits goes back to the replay queue (steps 4 to 7, 9 and
10).
A load hits and an atomic is performed when it replays after its fill, and a
store never starts a fetch.

Atomics
-------

An atomic names one word of one sector, and it needs that whole sector full.
Until it is, P2 treats the atomic like a load: a sector that is invalid or
only partly valid is fetched through an MSHR, the fill merges only into the
bytes that are not yet valid, and the atomic waits in the replay queue. Once
the sector is full, the atomic reads its column at P3, the ALU computes the
new word at P4, where the old word also goes into the response register, and
P5 writes the whole sector back with the new word merged in. The tag state
written at P4 marks the sector dirty. The word's index in its sector (in
4-byte units) comes from the byte mask at the bank input and travels in the
descriptor, and the operand and CAS compare value are read from the payload
at P3 into two 64-bit registers.

The ALU keeps the new word in its result register. When the pass right ahead
of an atomic is an atomic that was performed on the same word with the same
size, P2 sets ``forward`` in the pass. At P4 the atomic then takes its old
word from the result register, and it does not read the array at P3. Its
sector base is the column's write-data register, which still holds the sector
of the atomic ahead, and the new word is merged into it after the result
register at P5. The loop through the ALU therefore stays one cycle and one
word wide. For example, three FP32 adds to word 5 of sector 1 issued in
cycles 0, 1 and 2 compute in cycles 4, 5 and 6 and write the sector in cycles
5, 6 and 7. Only the first reads the array.

We forward only from the pass right ahead, which is in P5 when the atomic is
in P4. An older atomic has already written its sector, and a store or fill
may have changed the sector since, so the result register is never used
again once its atomic has left P5. The line hazard has three exemptions for
an atomic A at P2, all for a performed atomic on A's word with A's size:

=====  ==================================================================
Stage  The older atomic does not make A replay when
=====  ==================================================================
P3     always, and A forwards from it
P4     A forwards from the atomic in P3, which followed this one
P5     always, because its write is done before A reads at P3
=====  ==================================================================

Any other same-line pass in P3 to P5, including an atomic on another word of
the sector or an overlapping word of the other size, makes A replay as usual.
A load or store behind an atomic of its line replays too, and sees the new
word once it has replayed.

P0 has to know about forwarding at issue, because a forwarded atomic does not
read and so must not be held back by the P5 write of the pass two ahead. A
crossbar atomic whose pass in P1 is an atomic on the same line, word and size
reserves no read, and so does a queued atomic that follows its predecessor
(see Replay queue). If the pass ahead is not performed after all, the atomic
meets it as a same-line writer in P3 and replays, so it never needs the read
it did not reserve. A one-cycle gap between two atomics on one word costs one
more cycle, because the second one must read the array, and its P3 read would
meet the first one's P5 write, so it waits one cycle at P0.

``o_atomic_done`` pulses once for every atomic, in the cycle it writes its
sector at P5, and feeds the bank's ``ATOMICS`` counter.

Victims
-------

The victim is the lowest invalid way, else the tree pseudo-LRU way, chosen
only among ways that neither an MSHR holds (``o_lookup_held_ways``) nor an
older pass in P3 to P5 uses. A store prefers clean ways, to avoid a
write-back. If no way is left the miss replays, at once when a pass ahead was
using a way, else after the next MSHR or write-back release.

Every pass that hits or allocates a way touches it at P3, which points the
tree away from it. A miss does so although its MSHR holds the way until the
fill. For example, in a full set whose tree bits are all zero and where no way
is held, a miss takes way 0, and a second miss to the set while the first
waits takes way 8, not way 1.

The evicting pass reads the victim line and its byte-valid row at P3 and
hands them to the MSHR file at P4. Strobes are all ones for full dirty
sectors, the byte-valid bits for partial dirty sectors, and zero for clean
sectors. A store that evicts uses the same P3 read as its merge base. The new
line has no valid bytes, so the merge keeps only the store bytes, and P5
writes the store's sectors and the byte-valid row over the old line. For
example, a store to sector 2 of line B that evicts dirty line A sends all of A
to the write-back buffer at P4, and the way then holds B with sector 2 valid
and dirty and the other sectors invalid.

The write-back entry becomes visible to the lookup in the cycle the evicting
pass reaches P5. Until then P2 compares every request with the victim line of
the passes in P3 to P5, so the two checks overlap by one cycle and no request
can fetch the victim line before its write response.

Where requests meet
-------------------

Two passes conflict when they are to one line and either of them writes
(a store, a fill or an atomic). The older pass's own outcome does not matter,
with two exceptions: a performed atomic on the younger atomic's word (see
Atomics), and, for a queued pass, a pass ahead of it that replayed and is
queued behind it (see Replay queue).

=============================================  =================================================
Case                                           Outcome
=============================================  =================================================
Load behind a load of the same line            No conflict. Both go on, and the second sees the
                                               first's MSHR through the lookup.
Any pass behind a store or fill of its line    Replays, ready at once. The older pass is gone
in P3 to P5                                    from P5 before the replay reaches P2.
Store behind a load of its line in P3 to P5    Replays, and is queued behind the load if the
                                               load waits.
Atomic right behind a performed atomic on its  Takes its old word from the ALU result
word with its size                             register and does not read the array.
Atomic behind any other pass of its line in    Replays, ready at once. This includes another
P3 to P5                                       word of its sector and the overlapping word of
                                               the other size.
Load or store behind an atomic of its line     Replays, ready at once, and sees the new word.
in P3 to P5
New request with a waiting entry for its line  Replays and joins the end of that line's chain.
in the replay queue
Queued pass behind a new request or a          Goes on. Those passes joined the chain behind
follower of its line that replayed             it.
Request to a line that an older load or        Replays. The victim line is compared with
store is evicting in P3 to P5                  every request at P2.
Request to a line in the write-back buffer     Waits for that entry's write response.
Request to a line with a pending MSHR          Load or atomic merges missing sectors if
                                               allowed, then every request waits for the fill.
Miss whose only free way is used by an older   Replays, ready at once.
pass
Load miss with every MSHR busy, or a dirty     Waits for the next MSHR or write-back release.
victim and every write-back entry busy         A store over a dirty victim needs only the
                                               write-back entry.
Allocation with a dirty victim when the pass   Replays, ready at once.
two ahead writes the arrays
Fill whose line has waiting requests           Proceeds. The waiting entries become ready
                                               at P5, and the MSHR keeps the way until the
                                               first of them is past the hazard checks.
Two fills                                      One in P1 to P4 at a time, since the fill stays
                                               on ``o_fill`` until P4.
Store, fill and P3 read on one macro           Prevented at P0 by the slot reservation.
=============================================  =================================================

Host window
-----------

The host window, the write-through and the generations are specified in the
interface document (Host port and system scope). This section covers what the
bank pipeline does for them.

P1 compares the line with ``i_window_base`` and ``i_window_limit`` while
``i_window_enable`` is set, and the result travels to P2 in a register, so the
two 33-bit compares stay off the decision path. Allocations take the decoded
kind and ``i_gen``, both in the MSHR allocation and in the tag state. The
pipeline also keeps the kind and generation of every MSHR, written at
allocation, so P2 can tell whether a pending fetch is one the request may
join.

At P2 a present window line whose generation differs from ``i_gen`` is stale,
and a present line whose window bit differs from the decode is of the other
kind. Either is replaced in its own way: the new tag state has no valid
sectors, so the byte-valid row of the old copy is never used again, and a
dirty DRAM line is written back like a dirty victim. The request then goes on
as a miss or an allocating store of the new kind. Window lines are never
written dirty.

A load or atomic that waits on a window MSHR of the current generation, or
allocates one, records that generation in its descriptor (``served``,
``served_gen``), and the replay queue keeps it. When it replays and finds its
line with exactly that generation and every sector it needs full, the line
counts as current for this request only. A polling loop therefore completes
even when the generation moves on during every fetch. A request that finds a
pending window MSHR of an older generation does not merge and records
nothing, so it fetches again after that fill.

=====================================  =========================================
Window case at P2                      Outcome
=====================================  =========================================
Window store, atomic, fetch or merge,  Replays and waits in the queue until the
hold set                               hold ends
Window store or atomic, no             Replays, ready at once
write-through entry left
Window fetch or merge, a write-through Replays, ready at once
of the line queued
Window store or atomic that goes on    Writes the L2 copy with dirty clear, no
                                       response at P4 (its credit returns at
                                       P3), pushed to ``rl_l2_wt`` at P5
Window load hit                        Hits, also under hold
=====================================  =========================================

A write-through entry is reserved at P2 against ``o_free`` of the
write-through unit less the write-through passes in P3 to P5, which have not
pushed yet. The push carries the line address, a strobe for every byte the
store wrote (or the atomic's word), the written lanes and what the response
needs, including an atomic's old word. When the unit offers an
acknowledgment, P0 issues an acknowledgment pass once its tile has a credit.
The pass reads nothing and at P4 presents one beat from the head
acknowledgment (the old word in its lanes for an atomic, and the error bit)
and takes it. Only one acknowledgment pass is in P1 to P4 at a time, since P4
answers from the head.

The scrubber starts a sweep at set 0 on ``i_sweep_start`` and issues one
scrub pass per set. At P2 the pass clears, in one tag write, every way of its
set that is valid, window and of another generation than ``i_gen`` and that
no MSHR holds. Its tag write goes through the state bypass like any other, for
all the ways it clears. ``o_sweep_done`` pulses when the pass of set 63 has
written its tags. Scrub passes take P0 only when nothing else wants it, except
while ``i_scrub_urgent`` is set, when they come right after fills and
acknowledgments and ahead of replays and requests. An urgent sweep then takes
about 70 cycles whatever the traffic.

``o_window_busy`` is set while a window miss, merge, store or atomic is in P3
to P5, while a window MSHR is not released, and while the write-through unit
has an entry. ``rl_l2_pipe_stage`` joins the three, so the pipeline's
``o_window_busy`` is the bank's. Under ``i_window_hold`` no new window miss,
merge, store or atomic is decided, so busy falls once these have drained.

Replay queue
------------

The queue holds ``L2_REPLAY`` (48) descriptors. An entry carries the request
header, its tile and its payload index, a wait cause (none, an MSHR index, a
write-back index, any release, or the end of the window hold), an error flag,
and a link to the entry ahead of it on the same line. Entries of one line
form a chain in arrival order, and only the head of a chain is released,
apart from the followers below. An entry stays in place while it is issued,
and P3 either frees it or gives it a new cause. A replay that fails again
therefore keeps its position, so a younger request to the line can never
overtake it.

An entry becomes ready when its cause clears:

* the fill of its MSHR installed at P5 (a load or atomic whose sectors had a
  read error is marked to answer with an error instead),
* a write response for its write-back entry,
* any MSHR release or write-back release for a resource wait,
* ``i_window_hold`` low, for a window request that the hold held back.

The last is a resource wait with index ``RES_HOLD``. The queue checks the
hold's level every cycle, so it also covers a hold that ended before the
entry's cause was recorded.

A cause decided at P2 is recorded at P3, so a release in either of those two
cycles would be missed. The queue compares every new cause with the releases
of the current and previous cycle and makes the entry ready at once if one
matches.

Among ready chain heads whose tile has credits, a round-robin pointer picks
one a cycle. The pick does not look at slots. P0 takes the picked entry once
its slots are free and meanwhile holds back new stores and atomics (see Slots
and response beats). If the pick skipped an entry whose column was busy, the
entry could wait for ever behind a stream of atomics on that column.

Credits need the same care. A load with two response beats needs two credits
of its tile, while other entries of the tile may need one. If those took a
credit whenever one was free, the two-beat load could wait for ever. For
example, two window loads of one tile that wait for write-throughs of their
lines replay at once, and each holds one of the tile's two credits from P0 to
P3, so the tile never has both. The ready chain heads of each tile therefore
take turns. Each tile has a pointer of its own, and the tile's first ready
head from that pointer is claimed in the cycle after it is found, unless it
was picked in that cycle. While a tile's turn is claimed, no other entry of
that tile is picked (followers included), and the claimed entry waits for its
credits instead of being skipped. Once it is picked, the tile's pointer moves
past it and the claim ends. Other tiles are not held up.

The claims are registered, so the round-robin pick only gains an AND term,
and a tile whose turn goes at once loses no cycle. A ready chain head is
passed over by at most twice ``L2_REPLAY`` plus one picks of its own tile. The
tile's pointer only moves toward it, and an entry picked out of turn is
followed by a claim. ``a_pass_bound`` checks this bound in every simulation.

New requests of the tile could still take the credits between picks. A
claimed turn that has lacked its credits for 32 cycles (``CLAIM_WAIT``)
therefore makes the queue report no free entry until it is picked, which
stops the bank input. Acknowledgment passes are then the only other users of
the tile's credits, and the tile keeps draining its responses.

An atomic whose predecessor in the chain was released in the previous cycle
(the pass now in P1), and which names the same word with the same size, is
ready at once as a follower. It reserves no read and takes its predecessor's
result at P4. If the predecessor replays, the follower meets it in P3 and
replays too, and keeps its place. Followers let a chain of atomics on one
word drain at one a cycle. Without them the chain would move one entry every
four cycles, while every new atomic to the line joins it, so a hot word would
never leave the queue.

The P1 lookup leaves out entries that are in flight. Such an entry is seen by
the P2 hazard checks while it is in P3 to P5, and if it replays it is back in
the lookup before any later request reaches P1. Counting it would send every
request right behind the last entry of a chain to the queue again.

A queued pass is not held back by a pass ahead of it that replayed and sits
behind it in its chain. That is any new request of the line that replayed,
because it joined the chain tail while our entry was there, and a follower in
P4 or P5, whose predecessor is ahead of it in the pipeline. A failed follower
in P3 can be the pass's own predecessor, so it still counts. Without this, a
head and its follower that replay once would keep replaying, the head meeting
the failed follower in P5 every time it comes back.

The bank input takes a new beat only while at least five entries are free.
At most two beats in the input FIFO and three new requests in P1 to P3 can
still need an entry, so the queue cannot overflow. A starved turn (see above)
also stops the input.

Input and payload buffer
------------------------

Crossbar beats enter a two-entry FIFO, so ``o_req_ready`` comes from flops
and one request a cycle can flow. Store and atomic beats go into one of
``L2_PAYLOAD`` (4) payload entries. The first beat of a two-beat store is
written as soon as an entry is free, and the request is offered to P0 once
its last beat is at the head. Loads never wait for a payload entry, but they
can wait behind a store at the head of the FIFO. A payload entry is freed at
P4 of the pass that writes it (a store or an atomic), or of the error
response of an atomic. P0 can take the entry freed in the same cycle, because
P4 reads it before the clock edge. A stream of atomics holds four entries
(P1 to P4), so without this it would stop for a cycle after every fourth.

The input also takes the word index of an atomic from its byte mask. The tile
has already answered malformed atomics, so an assertion checks that an atomic
arriving here names one aligned word of its size in its one sector.

Fills and read errors
---------------------

The pipeline takes a fill from ``o_fill`` at P0 but accepts it only at P4,
where the fill data is merged. Only one fill is in P1 to P4 at a time. The
merge keeps every byte that is already valid (a full sector, or the
byte-valid bits of a partial one), so dirty bytes survive. A sector fetched
with an error installs nothing. Every queued load or atomic waiting on that
MSHR whose sectors include it answers once with ``err`` and no data, and is
not refetched. An atomic answered that way has no effect.

The MSHR is not freed when the fill is installed. It stays valid, and keeps
its way in ``o_lookup_held_ways``, until the first request to the line gets
past the hazard checks at P2. That pass sends ``i_fill_done`` for the MSHR
(``installed_r`` marks the MSHRs that are waiting for it) and then hits,
allocates again for sectors the fill did not bring, or answers with an
error. We hold the way because requests waiting for a free way wake up at
the same time as the fill's own loads. If the MSHR were freed at P5, one of
them could take the way before the loads had replayed, and with more misses
than ways in a set every line could be evicted and fetched again for ever.
Holding it costs about three cycles of MSHR time per miss.

Known limits
------------

Entries of one line are released one at a time, so several loads waiting on
one fill finish about four cycles apart. Only the first of them is sure to
find the line, and a later one can miss again if the line was evicted in
between. Only atomics on one word follow each other. A chain that mixes words
or sizes, or that has a load or store in it, still drains at one entry every
four cycles, and new requests to the line join it meanwhile.

An atomic forwards only from the pass right ahead of it. Atomics on one word
that arrive with a one-cycle gap cost two cycles each, and a hot word shared
with other traffic to its line runs well below one atomic a cycle.

Unit tests
----------

``make unit-l2`` builds banks 0 and 1 with the DRAM port multiplexer under
Verilator and runs the cocotb tests in ``test_l2_bank.py``, and
``make unit-l2-layout`` runs them again at the ``RL_LAYOUT`` sizes
(``--size RL_FORMAL`` builds the smallest sizes too). Most tests
use bank 0 only. An AxiRam serves the port behind a pipelined latency stage
on the read address channel, and can add a fixed latency per burst on top.
Each bank has a host port of its own, served by an AxiRam with a fixed read
and write latency per burst and write errors injected by line. The test
drives the window, generation, hold and sweep inputs, and the model takes the
host's copy of the window lines when the window opens.
Read errors are injected by sector, and ``--seed`` of ``dv/unit/l2/run.py``
sets the Python random seed (1 by default). The model is a byte image of memory
updated in the order the bank accepts requests, which is exact because the
bank keeps that order per line. Atomics take their new values from the ALU's
own model (``dv/unit/atom/atom_model.py``, with softfloatpy for the FP adds),
and every atomic's returned old word is checked against the image.

============================  =============================================
Test                          Covers
============================  =============================================
test_hits_and_misses          Random misses, then full-line hits
test_merging                  Sector merges into a pending MSHR
test_partial_store_then_read  Partial store then fetch and merge, and two
                              partial stores that make a sector full
test_dirty_eviction           Strobed write-back of dirty partial lines,
                              then re-read
test_victim_in_use            Store hit on the only free way followed by a
                              miss to its set
test_victim_miss_outstanding  Two or three misses to a full set of dirty
                              lines while the earlier ones wait for their
                              fills, each victim checked against a model
                              of the victim rule through the write-backs
test_set_thrash               17 to 32 misses to one set waiting together,
                              no line fetched twice, then mixed traffic
test_read_errors              Error beats, err responses, error event
test_atomic_ops               Every operation in both sizes, on cold, full
                              and partly valid lines, CAS that match and
                              CAS that do not
test_atomic_chain             32 back-to-back atomics on one word for every
                              operation and size, at least 90% of them
                              forwarded
test_atomic_mixed_words       Word 0, word 1, word 0 of one sector, and
                              32-bit and overlapping 64-bit words, on
                              consecutive cycles
test_atomic_partial_sector    Atomics on an invalid sector, on a sector with
                              stored bytes inside the word, on a cold line,
                              and on two sectors of one missing line
test_atomic_store_between     Atomic, store to its sector, two more atomics
                              on the word, back to back
test_atomic_dirty_evict_cas   CAS on a dirty partial sector right behind the
                              load that evicts its line, and on dirty partial
                              sectors of lines that stay, then the DRAM image
test_atomic_hot_mix           4,000 requests on four lines, 70% of them
                              atomics on a few words, with credit delays,
                              partial stores and evicting misses
test_atomic_throughput        1,500 FP32 adds to one word from four tiles,
                              one a cycle from a cold start, at least 0.9 a
                              cycle after the first 100
test_fill_behind_atomics      A load miss whose fill and replay read the
                              column that 1,200 same-word atomics write at
                              one a cycle, answered within 300 cycles
test_replay_pressure          600 mixed requests at 60-cycle latency, the
                              replay queue full
test_random_mix               3,000 loads, stores and atomics (8%) on 40
                              lines in two sets
test_hit_bandwidth            Four-sector hits at 2 cycles each, one-sector
                              hits at 1 cycle each (10% margin)
test_store_dirty_victim       Sixteen dirty partial lines in a set, then
                              nine stores to new lines: no read burst,
                              victims written back with their strobes,
                              every line read back
test_store_evict_mix          2,000 partial stores and loads on 24 lines of
                              one set
test_stream                   Banks 0 and 1 streaming four-sector loads
                              over 256 KiB with a 200-cycle memory, R data
                              busy at least 85% (33% at the RL_LAYOUT
                              sizes)
test_window_fetch             Window lines fetched from the host port with
                              the bank's read IDs, other lines from DRAM
test_window_write_through     Window stores and loads on 12 lines: host
                              copy in order, every answer after its write
                              response, nothing written to DRAM
test_window_write_error       Error write response on the store, HOST_WRITE
                              event, the L2 copy keeps the bytes
test_window_atomics           Window atomics, stores and loads, old values
                              and the host copy
test_generation_refetch       Partly written window lines rewritten by the
                              host, then an advance: every line fetched
                              again and read with no old byte
test_served_once              A load waiting across an advance is served
                              from its fetch once, a later load fetches
                              again, and a polling loop across six
                              advances completes
test_window_mismatch          Dirty DRAM lines that fall into the window
                              are written back and fetched from the host,
                              then leave the window without a host write
test_scrub_clears_stale       A sweep after an advance, then generation 0
                              again: every line is fetched again
test_scrub_urgent_busy_bank   Urgent sweep of both banks within 300 cycles
                              while same-word atomics keep them busy
test_hold_drains              Window busy falls under hold, no host traffic
                              starts, and everything completes after it
test_hold_woken_two_beats     Under hold, with two credits of its tile
                              left, a four-sector window load woken by its
                              fetch is answered while two held-back
                              one-sector loads of the tile are queued, and
                              window busy falls
test_turn_among_replays       With two credits of its tile left, a
                              four-sector load woken by its fill is answered
                              within 400 cycles while two one-sector window
                              loads of the tile replay behind write-throughs
                              that take 3,000 cycles
test_turn_stops_input         A four-sector load woken with one credit of
                              its tile left: the bank input stays closed
                              until the credits return, then the load is
                              answered
test_window_random_mix        3,000 loads, stores and atomics on window and
                              DRAM lines of two sets, with advances, idle
                              and urgent sweeps and holds at random, then
                              the host copy
============================  =============================================

The streaming test runs twice, first with as many loads as the banks accept,
then with the requester holding 25 loads a bank. Two of those loads are in
the pipeline at any time (one before its allocation, one between releasing
its MSHR and its response), so the MSHR file holds about 23 lines. Lines in
flight are the average number of valid MSHRs a bank, and both figures are
taken from the first R beat to the last. The test fails when R data busy is
below 85% in either run, or when the first run keeps fewer than 23 lines in
flight. At the ``RL_LAYOUT`` sizes of ``make unit-l2-layout`` the banks keep
too few lines in flight to cover a 200-cycle memory, so there the test holds
the build to the figures it measured instead: at least 9 lines in flight in
the first run and R data busy at least 33% in both. The figures below are from
its log with seed 1.

==================  ==========  ========================  ===========
Requester           Sizes       Lines in flight per bank  R data busy
==================  ==========  ========================  ===========
Unlimited           Product     30.8                      1.000
25 loads per bank   Product     23.4                      0.865
Unlimited           RL_LAYOUT   9.4                       0.334
25 loads per bank   RL_LAYOUT   9.4                       0.334
==================  ==========  ========================  ===========

The atomic tests log these figures with seed 1, the default of
``make unit-l2``. ``test_atomic_throughput`` fails below 0.9 atomics a
cycle, and ``test_atomic_chain`` when fewer than 90% of the atomics that
could forward do so. The figures were not re-measured on the 1.0 sources.

=============================================  ==========================
Figure                                         Result
=============================================  ==========================
Same-word FP32 adds, four tiles, cold start    1.000 atomics a cycle over
                                               1,400 cycles
Atomics forwarded in test_atomic_chain         682 of 704
=============================================  ==========================

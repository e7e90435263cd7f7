Protocol models
===============

Two Rumur models check the memory-ordering protocol of Rillet-L2 on an
abstract description of the design rather than on the RTL. The scope
protocol model (``dv/model/rl_scope_protocol.m``) follows messages between
the scope engines, the L1 tiles, the crossbar, the L2 banks and the host
window. The L2 pipeline model (``dv/model/rl_l2_pipe.m``) steps one bank's
tag pipeline P0 to P5 cycle by cycle with its tables.
``make model`` builds and runs both outside CI. Each model is run at the
smallest size at which requests collide, and the sections below say what that
size leaves out.

Both models run litmus-style programs. A program fixes what every source
issues and in which order, and Rumur explores every timing: when a queue is
granted, when memory answers, which request wins an arbiter, and when a source
presents its next request. A constant (``TEST``) picks one program, and 0 lets
the checker pick each of them in turn from the reset state. Every rule of the
architecture is in the model as written, except where a constant
(``FIX_...``) selects the corrected rule described under counterexamples.
These constants default to the corrected protocol, which is the one we build.

Scope protocol model
--------------------

The model contains two CUs with two warps each, two lines in two banks (line 0
has two sectors, line 1 one), and three data values per sector. Each warp
keeps its epoch bit, two store-acknowledgment counters, the queue position of
its last load per bank and one parking slot for a store-release. Each tile has
an L1 with valid bits and data per sector, two MSHRs with two merge slots,
stale flags and the one-line holding buffer. The crossbar has a request queue
of two entries per source and bank and a response queue of two entries per
bank and destination, all kept in order. A bank performs a request when it
takes it from its queue, except on the host window line, which has the line's
generation, one host fetch and a wait list of two requests. The generation
counter has three values, and the scrubber sweeps both banks.

A ghost state gives every store its own value and records its order at the
L2. Every warp carries the set of stores it must observe: its own stores, the
values it has read, and the release views it has acquired (a release and an
acquire in one CU synchronize at any scope, across CUs both must be device or
system scope). On every load the model checks that the value returned is no
older than any store in that set, and that one warp never reads one address
backwards. A device or system acquire also adds every store covered by an
acknowledged release (the ghost latest acknowledged released value), and a
system acquire adds every host write made before it. The model further checks
the forbidden outcome of each program, that no fill issued before an
invalidation is installed valid, that the epoch flips only into a zero
counter, that every request gets exactly one response and every store one
acknowledgment, and that a response nobody waits for is an error (one explicit
error rule per message type). Rumur's deadlock check runs on every program,
and a liveness property requires that every program can still finish from
every reached state.

.. list-table:: Scope protocol programs
   :header-rows: 1

   * - Program
     - Shape
   * - 1
     - Message passing with a device store-release and load-acquire, while a
       second consumer warp fills the same L1 line
   * - 2
     - Message passing with release and acquire fences, the flag read by a
       workgroup load
   * - 3
     - Load buffering with a store-release and a load-acquire
   * - 4
     - Workgroup-release chain: warp A stores X and does a workgroup
       store-release of F, warp B acquires F at workgroup scope and does a
       device store-release of F, the other CU acquires F and loads X
   * - 5
     - Load buffering where the older load merges into another warp's MSHR
       (P and Q are the two sectors of line 0, the flag is line 1)
   * - 6
     - System acquire racing a workgroup load of a window line that the host
       has rewritten
   * - 7
     - Three system acquires while a window fetch of the old generation is
       outstanding and the host rewrites the line
   * - 8
     - Message passing between two warps of one CU with workgroup fences
   * - 9
     - Store-release parked while a younger store of its warp goes ahead and a
       younger load of its line stalls

L2 pipeline model
-----------------

The model contains one set with two ways and three lines, each line one
sector of two 32-bit words with a valid bit per word and a dirty bit, and
tree pseudo-LRU. Around the pipeline are two MSHRs, a replay queue of three
entries with arrival order and admission credit, one write-back entry, two
payload entries and a response queue of two beats per source. Two sources
send loads, partial stores and 32- or 64-bit atomic adds. Every cycle P0
picks one request, P2 checks hazards and decides, P3 reads the arrays and
writes tag state, P4 merges or runs the atomic ALU and P5 writes and
responds. The hazard rules are those of the architecture: two reads of one line do not
conflict, same-sector atomics are exempt and take their operand from an atomic
in P4 or P5, P2 sees the tag state written in P3 and P4, P2 never picks a
victim way in use by an older request in P3 to P5, a miss needing a dirty
victim reserves the write-back entry first, and a request to a line in the
write-back buffer waits for its write response.

A reference memory is updated when a request completes in P5. Each load must
return the latest value of its words and each atomic the latest old value.
After every P5 write the cached valid words of the line must equal the
reference, so a fill or write-back that loses a dirty word fails at once.
Requests of one source and line must complete in their order, each exactly
once, and at the end every word must hold its latest value in the cache or in
memory. A replay queue overflow, a line in two ways and a line both cached and
in the write-back buffer are errors. Rumur's deadlock check runs on every
program, and liveness runs on the five programs where it finishes in time.

Words that hold no value are left undefined, so that states which differ only
in them count as one state. These are the words of a way that are not valid
(after an allocation, and after a store or atomic writes its sector image
back), the words of a load's image that the load did not request, and the
operand words that an atomic does not use. The replay queue is also kept in
arrival order, so the slot an entry happens to sit in makes no new state. No
check reads these words, and Rumur stops with an error when a rule reads an
undefined value, so a pipeline that used a stale word still fails. The run
over every program (``pipe`` in ``make model``) explores 2,806,160 states.

.. list-table:: L2 pipeline programs
   :header-rows: 1

   * - Program
     - Shape
   * - 1
     - Stores, loads and an atomic of two sources to one resident line
   * - 2
     - A partial store allocates without a fetch, misses to two other lines
       evict it dirty, and the line is read back
   * - 3
     - Four 32-bit atomic adds to one word from two sources
   * - 4
     - Atomics to words 0, 1 and 0 of one sector, then a load
   * - 5
     - A 32-bit atomic to word 0 and a 64-bit atomic to the same sector,
       whose upper word is not zero, and a load from the other source
   * - 6
     - A partial dirty sector, then an atomic that needs the full sector,
       while the other source misses on both other lines
   * - 7
     - A store hits way 0 while the other source misses on a third line, with
       the pseudo-LRU pointing at way 0
   * - 8
     - Stores and misses to all three lines from both sources, filling the
       MSHRs, the replay queue and the write-back entry

Decisions for the specification
-------------------------------

The models had to settle the following rules, which the architecture leaves
open. They are part of the specification.

Scope engine and L1:

- A device- or system-scope acquire fence waits until every older load of its
  warp has been granted by its bank (the release's load condition) before it
  clears the L1. Without this, message passing with fences fails (see the
  counterexamples). A workgroup-scope acquire fence completes at once.
- A load-acquire clears the L1 and makes pending MSHRs stale when its
  response reaches the tile, before the warp sees the data.
- A workgroup-scope release flips the epoch and waits exactly as a device
  release does.
- A store-release that leaves its parking slot counts in the epoch current at
  that time, so the next release of the warp waits for its acknowledgment.
- The port stall for a parked store-release applies to younger accesses of
  the warp to any sector of its line.
- A load that merges into an MSHR takes the MSHR's queue position only if it
  is younger than the warp's record. A merge into an MSHR whose request was
  already granted leaves the record unchanged. The record is cleared when its
  position is granted.
- A store or device load makes stale only MSHRs whose fill has not been
  installed. An MSHR whose fill has arrived keeps replaying from its way.
- While the holding buffer is busy, the tile's whole crossbar response input
  stalls. This cannot deadlock, because the older MSHR of a line was sent
  first through the same in-order queues, so its fill always arrives first.

Host window and generations:

- A system acquire first waits for its older loads, then requests the
  advance. System acquires of different warps are served one advance at a
  time. Once every bank has taken the new generation, the tile clears its L1
  and makes pending MSHRs stale, then responds.
- A window request records the bank's generation when it first looks up. A
  fill serves the waiting requests that recorded its generation (served
  once). A request that recorded a newer generation waits behind the old
  fetch and then refetches.
- A sweep counts for a retired generation only if it started after every bank
  took the advance that retired it.
- A fill that installs a retired generation returns that generation to the
  state that needs a new complete sweep before reuse.

L2 pipeline:

- P0 priority is fills, then the oldest eligible replay, then new crossbar
  requests.
- A replay entry is eligible when it is the oldest entry of its line, no MSHR
  or write-back entry holds its line, no request of its line is in P1 to P5,
  and its source has response room. Entries that replayed for a resource (no
  victim way, no MSHR, no write-back entry) retry whenever eligible.
- Requests carry an arrival number. P2 treats a request of its line in P1 as
  older only if its number is smaller, and the replay queue releases entries of
  one line by arrival number, not by insertion order, because a request can
  re-enter the queue behind a younger one.
- A request reserves one response beat at P0 and gives it back if it goes to
  the replay queue. A new request is accepted only while the free replay
  entries cover every request in P1 to P5 (fills excluded) plus itself. A
  store or atomic holds its payload entry until its P5 write, including its
  time in the replay queue.
- A miss that allocates continues to P3, where it writes the tag and reads
  the victim into the write-back entry, and enters the replay queue from P3.
  Other replays leave at P2. The MSHR allocated at P2 is seen by the next
  request's P2 in the following cycle.
- The victim is an invalid way, else the pseudo-LRU way, else the other way,
  skipping ways held by an MSHR or used by a request in P3 to P5.
- A fill writes only words that were invalid when it reached P3, and frees its
  MSHR at P5. Requests of the line replay until then.
- P3 reads the array before the P5 write of the same cycle. An atomic whose
  matching older atomic is in P4 takes that atomic's result one cycle later,
  and one whose matching older atomic is in P5 takes the result held there.
  The forwarded sector image is the older atomic's merged sector.
- Forwarding and the hazard exemption apply only when word address and size
  both match. Any other atomic to a sector with an older atomic in P3 to P5
  replays.

Results
-------

A run has three steps: Rumur writes the checker in C, gcc compiles it, and the
checker explores the states. Every checker is compiled with ``-O2 -mcx16
-pthread`` (``MODEL_CFLAGS``). The runs below are one run of ``make model
MODEL_THREADS=2`` with Rumur v2025.02.02 and gcc 12.4, that is two checker
threads, at the lowest priority on eight cores that other jobs kept fully
loaded, so the times are upper bounds. The table gives wall-clock seconds, and
``make model`` writes the wall-clock and CPU seconds of every step to
``times.txt`` in its model folder. The deadlock check is Rumur's
``stuttering`` mode, and a finished program returns the model to reset so
that its last state is not taken for a deadlock. A counterexample run stops at
its first error, and the number of states it explores first varies between
runs because the checker is multithreaded.

The whole of ``make model`` took 13 minutes 4 seconds. Generating the C
takes 12 to 17 seconds a run, and gcc needs 53 to 73 seconds for a scope
checker and 6 to 9 seconds for a pipeline checker. These two steps take most
of every run but ``pipe``, whose check took 118 of its 141 seconds.

Every cover point of both models is reached in the runs over every program
(for example a fill held behind an older MSHR of its line, a stale fill
replaying to its merged loads, an advance waiting for a sweep, a dirty victim
in the write-back buffer, a fill merging around valid words, both MSHRs busy
and a full replay queue). The runs of one program switch the cover points off
(``COVERS``), because a single program cannot reach all of them.

.. list-table:: Model runs (``make model MODEL_THREADS=2``)
   :header-rows: 1

   * - Run
     - Configuration
     - States
     - Check (s)
     - Whole run (s)
     - Result
   * - ``scope``
     - Every program, corrected protocol
     - 42,423
     - 3.5
     - 80.8
     - Pass
   * - ``scope_wg_release``
     - Program 4, workgroup releases complete at once
     - 2,199
     - 0.1
     - 81.4
     - Counterexample
   * - ``scope_sys_order``
     - Program 6, L1 cleared before the advance
     - 115
     - below 0.1
     - 90.7
     - Counterexample
   * - ``scope_gen_reuse``
     - Program 7, late fills do not reset the sweep
     - 10,494
     - 0.4
     - 84.2
     - Counterexample
   * - ``scope_load_record``
     - Program 5, a merge overwrites the load record
     - 3,587
     - 0.1
     - 74.9
     - Counterexample
   * - ``scope_acq_loads``
     - Program 2, acquire fences do not wait for older loads
     - 3,186
     - 0.1
     - 64.2
     - Counterexample
   * - ``pipe``
     - Every program, corrected pipeline, no liveness
     - 2,806,160
     - 118.2
     - 141.2
     - Pass
   * - ``pipe_progress_1``
     - Program 1 with liveness
     - 3,967
     - 0.9
     - 20.8
     - Pass
   * - ``pipe_progress_3``
     - Program 3 with liveness
     - 723
     - 0.1
     - 25.1
     - Pass
   * - ``pipe_progress_4``
     - Program 4 with liveness
     - 535
     - 0.1
     - 21.3
     - Pass
   * - ``pipe_progress_5``
     - Program 5 with liveness
     - 245
     - below 0.1
     - 23.0
     - Pass
   * - ``pipe_progress_7``
     - Program 7 with liveness
     - 56,379
     - 14.5
     - 34.9
     - Pass
   * - ``pipe_words_fwd``
     - Program 4, forwarding on a sector match
     - 145
     - below 0.1
     - 19.4
     - Counterexample
   * - ``pipe_sizes_fwd``
     - Program 5, forwarding on a sector match
     - 86
     - below 0.1
     - 21.2
     - Counterexample

Counterexamples
---------------

Each counterexample below is a directed test for the RTL testbench. The
unfixed rule is selected by setting its ``FIX_...`` constant to 0.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Case
     - Run
     - Steps
     - Rule that fixes it
   * - Workgroup-release chain
     - ``scope_wg_release``
     - Warp A of CU0 stores X=1, which waits in CU0's queue to bank 0. A's workgroup store-release of F=1 is sent at once and performed. Warp B's workgroup load-acquire reads F=1, and B's device store-release of F=2 issues at once, since B has nothing outstanding. CU1's device load-acquire reads F=2 and clears its L1. CU1 then loads X, bank 0 takes it ahead of CU0's store, and it returns 0 instead of 1.
     - A workgroup release waits for the older acknowledgments and load grants of its warp, as a device release does.
   * - System acquire before the advance
     - ``scope_sys_order``
     - The window line X is in the L2 with 0 at the current generation, and the host holds 1. Warp 0 of CU0 issues a system acquire fence, which clears the L1 and requests the advance. Warp 1 loads X, allocates a fresh MSHR, hits the old line in the L2 and installs 0 as valid. The advance completes and the fence responds. Warp 0 loads X, hits the L1 and gets 0 instead of 1.
     - The generation advances first. After every bank has taken it, the tile clears its L1 and makes pending MSHRs stale, then responds.
   * - Late fill behind the sweep
     - ``scope_gen_reuse``
     - CU1 misses on window line X, and the host fetch returns 0 under generation 0. The host then writes 1. CU0 advances from 0 to 1 and from 1 to 2. A sweep that started after 0 retired passes both banks while the fetch is outstanding, the fetch installs X with generation 0, and the sweep finishes. The third acquire reuses 0, and CU0's load of X hits the old line and gets 0 instead of 1.
     - A fill that installs a retired generation requires a new complete sweep before that value is reused.
   * - Merged load rewinds the load record
     - ``scope_load_record``
     - Warp 1 of CU0 loads P, and its MSHR request is queued for bank 0. Warp 0 loads Q (the other sector of the line) behind it, then loads P and merges into warp 1's MSHR, so its record moves back to P's position. Warp 0's device store-release of Y=1 issues once bank 0 grants P and is performed. CU1 acquires Y=1 and stores Q=1, which bank 0 takes before warp 0's queued Q load. That load returns 1, the forbidden load-buffering outcome.
     - The record is replaced only by a younger position and is cleared when its position is granted.
   * - Acquire fence with an older load still queued
     - ``scope_acq_loads``
     - Warp 0 of CU1 loads F, and its request waits in CU1's queue to bank 1. Its device acquire fence clears the L1 and completes at once. Its load of X is taken by bank 0 before CU0's store X=1 and returns 0. CU0's release fence then completes and its store F=1 is performed, after which bank 1 takes CU1's load of F, which returns 1. The outcome F=1 and X=0 is forbidden.
     - A device or system acquire fence waits until the older loads of its warp have been granted before it clears the L1.
   * - Atomics to different words of one sector
     - ``pipe_words_fwd``
     - A 32-bit add to word 0 of a resident sector enters P0, and a 32-bit add to word 1 enters two cycles later. When the second is in P3 the first is in P5, so the second takes the first's result register as its operand. It returns 1 (the new word 0) as the old value of word 1, which is 0, and writes 2 where 1 is due.
     - Forwarding only when word address and size both match. Any other atomic to a sector with an older atomic in P3 to P5 replays.
   * - 32-bit atomic then an overlapping 64-bit atomic
     - ``pipe_sizes_fwd``
     - The sector holds 0 in word 0 and 2 in word 1. A 32-bit add to word 0 enters P0, and a 64-bit add enters two cycles later and takes the held 32-bit result register. Its operand has 0 in the upper word, so it returns 0 instead of 2 for word 1 and writes 0 over word 1.
     - The same rule as the previous case.

The RTL differs from the pipeline model in two places. An MSHR keeps its way
after its fill until the first waiting request of its line passes P2, not
only until P5, because a bank with more misses to one set than it has ways
would otherwise refill and evict lines before their own loads replay (the
model's set of three lines in two ways is too small to show it). A store
whose only victim is dirty takes a write-back entry and writes without a
fetch. The model has neither rule. In the bank's unit tests (``make
unit-l2``), ``test_set_thrash`` sends 17 to 32 misses to one set and
``test_store_dirty_victim`` stores over dirty victims.

What the models leave out
-------------------------

The scope protocol model leaves out atomics and acq_rel operations, GPU
stores to the host window and their write-through acknowledgments, error
responses and reset. The L1 never evicts, because each line has its own way.
Queue positions are kept relative to the queue head, so counter wrap (the
other half of the merged-load fix) is not exercised. A bank performs a request
in one step when it takes it, except on the window line, so the per-line order
inside the bank is taken from the pipeline model. The host writes at once and
never reads. Programs are the nine above, not every program of the warps.

The pipeline model keeps one set, two ways and three lines, one sector of two
words per line (byte masks reduced to word valid bits), and add-one as the
only atomic operation (the 64-bit add carries into word 1). It leaves out the
host window, generations, scrubber and write-through, AXI errors and reset,
sector merging in the MSHRs, the data-column slot check at P0 and response
beat counts (one beat per request). The crossbar is reduced to two sources
that present their requests in order. Liveness is not run on programs 2, 6
and 8, because Rumur's liveness pass did not finish within five minutes on
them, and it was not tried again on the smaller state space. Their deadlock
check does run. The undefined idle words leave out no value that a check
reads, because reading one stops the run with an error.

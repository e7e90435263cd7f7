Design review
=============

The architecture was reviewed against the requirements before design work
started, by working concrete cases through it: operations that meet on the
same state, full queues, and errors and resets in mid-operation. Each fault
below was shown with a failing case, and the plan was fixed before the RTL was
written. The protocol models found one more fault, and a second reading of
the plan produced the cases in the last table. The last column names the test
or run that covers each fix. The model runs are steps of ``make model``, which
runs outside CI.

Findings on the first plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Eight warps merge a workgroup load of line X into one L1 MSHR, their
       own stores make it stale, a new load allocates a second MSHR in the
       same way, and its fill overwrites the way before the first MSHR's
       replays read it. The replays return data newer than their own stores.
     - data corruption
     - Stores only invalidate the L1. An MSHR keeps its way and sectors until
       its last replay, and a younger MSHR for the same line holds its fill in
       a one-line buffer until the older one retires.
     - ``test_dr01_stale_mshr_replay``
   * - 2
     - A merged miss whose L2 fetch gets SLVERR is installed valid, and its
       replays and later hits return garbage without the error bit.
     - data corruption
     - Error beats never install. The MSHR keeps a per-sector error flag that
       its replays copy.
     - ``test_dr02_fill_error_not_installed``
   * - 3
     - A data store is stuck in a full bank queue, a release fence lets a
       younger relaxed flag store pass, and a consumer that acquires the flag
       reads old data. A second fence flips back into the busy epoch.
     - ordering violation
     - Every fence blocks its warp until its response. The epoch flips only
       into a zero counter (assertion). Store-release stays non-blocking.
     - ``test_dr03_fence_blocks_younger``
   * - 4
     - A release fence waited for an older load's miss data (about 215 cycles
       after its last store acknowledgment), and crossbar responses outranked
       fence completions.
     - target miss
     - The per-warp counters count stores and atomics only. Loads order a
       release by crossbar grant. Fence completions go first at the CU port.
       Because fixed priority let back-to-back fence answers of several warps
       starve crossbar and line buffer beats, the slot now gives way for one
       cycle after it has won twice in a row against a waiting beat. A fence
       answers within four cycles unless another warp's answer is picked
       ahead of it, or it reaches the tile in the cycle of its own last
       acknowledgment and the slot is refused once.
     - ``test_dr04_fence_latency_with_pending_load``,
       ``test_target_fence_latency`` and the L1 unit test
       ``test_response_fairness``. Several warps releasing together are
       measured by ``test_target_fence_latency_warps``, which still misses
       the target and is a listed known failure.
   * - 5
     - An atomic forwarded from a stale held sector and lost an acknowledged
       store, and the line hazard made same-sector atomics replay (about 0.17
       atomics a cycle).
     - data corruption, target miss
     - Forward only from an atomic in P4 or P5 of the same sector, otherwise
       read the array. Same-sector atomics are exempt from the line hazard.
     - ``test_dr05_atomic_forwarding``, ``test_target_hot_atomics``
   * - 6
     - The FP32 forwarding loop took about 4.9 ns against 3.125 ns.
     - timing
     - One-word loop register, dual-path FP32 adder with compound rounding,
       merge after the loop. The ALU is synthesized alone first.
     - ``make synth SYN_DESIGN=rl_l2_atom`` and OpenSTA on its netlist, run
       by hand because the report does not print the loop (Atomic ALU,
       Timing). The loop arrives at 1,653 ps with +1,454 ps of slack before
       placement.
   * - 7
     - The scrubber used only idle slots, so a bank kept busy by spinning
       atomics hung the generation advance after 15 system acquires.
     - hang
     - The scrubber takes priority at P0 while an advance waits for it.
     - ``test_dr07_scrub_priority`` and the bank unit test
       ``test_scrub_urgent_busy_bank``
   * - 8
     - A store hits way 15 of a set whose other ways are pinned, and a miss
       one cycle behind reads stale clean state, takes way 15 as a clean
       victim and reallocates it. The store then writes into the new line.
     - data corruption
     - P2 never chooses a victim used by an older request in P2 to P5.
       Same-set state writes are bypassed to P2. The miss replays if no way
       is left.
     - ``test_dr08_victim_in_use``
   * - 9
     - A refetch after a generation change merged only into invalid bytes, so
       old-generation bytes survived and were stamped with the new generation.
     - data corruption
     - A lookup that finds an older-generation window line clears the whole
       line first.
     - ``test_dr09_generation_refetch``
   * - 10
     - After the host window moved, a line cached under the old mapping hit
       as DRAM data, and its write-back copied host data into DRAM.
     - data corruption
     - A window bit per line, set at allocation. A lookup whose decode differs
       evicts the line. A write to the window enable waits for outstanding
       window traffic.
     - ``test_dr10_window_move``
   * - 11
     - The replay queue, where every load miss waits, was unsized. A 16-entry
       queue gives 48% port busy in the streaming case.
     - target miss, area
     - At least 48 descriptors a bank, and store and atomic payloads in a
       separate small buffer.
     - ``test_dr11_streaming_misses``
   * - 12
     - One-sector loads cannot reach the hit-bandwidth figure, because one
       lookup a cycle per bank gives 128 B a cycle.
     - target definition
     - The target test issues four-sector loads to resident lines and counts
       requested bytes. The interface specification states the one-sector
       limit.
     - ``test_target_hit_bandwidth``

Findings of the protocol models
-------------------------------

The protocol models found one more fault, which no reading had reported.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - CU1 loads F at workgroup scope while its request to F's bank is held,
       issues a device acquire fence, then loads X. CU0 stores X, releases
       with a device fence and stores F. The fence clears the L1 before the
       load of F is granted, so CU1 reads the new F and the old X.
     - ordering violation
     - A device or system acquire fence waits until its warp's older loads
       have been granted, then clears the L1.
     - The ``scope_acq_loads`` model run and
       ``test_mp_acquire_fence_older_load``

Cases from a second reading of the plan
---------------------------------------

Each case below held for the plan as written. The rule that fixes it is stated
in the architecture description, and the protocol models show the first five
failing under the plan's rule and passing under the fix (see the protocol
model note).

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Warp A of CU0 stores X into a congested bank queue and does a
       workgroup store-release of F. Warp B of CU0 acquires F at workgroup
       scope and releases G at device scope, which completes at once because
       B has nothing outstanding. CU1 acquires G and reads the old X.
     - ordering violation
     - Every release waits for its warp's older store acknowledgments and
       load grants, whatever its scope.
     - ``test_mp_wg_device_chain`` and the ``scope_wg_release`` model run
   * - R2
     - A system acquire clears the L1 and advances the L1 epoch before the L2
       generation advances. Another warp refills the L1 from the
       old-generation L2 line, and a later workgroup load hits that stale copy.
     - data corruption
     - A system acquire advances the generation in all banks first, then
       clears the L1 and makes pending MSHRs stale, then responds.
     - The ``scope_sys_order`` model run and
       ``test_system_acquire_refill_race``
   * - R3
     - A slow host fill installs generation 3 behind a finished sweep. After
       the counter wraps back to 3 the old line hits as current.
     - data corruption
     - A value is reused only after a complete sweep that started after it
       retired and after the last holder finished installing.
     - The ``scope_gen_reuse`` model run, ``test_generation_wrap_late_fill``
       and the system unit test ``test_reuse_late_holder``
   * - R4
     - A load that merges into an older L1 MSHR overwrites the warp's record
       of a younger queued load, so a device store-release completes while
       that load can still be overtaken (load buffering).
     - ordering violation
     - The record is replaced only by a younger position and cleared once
       granted.
     - ``test_lb_merged_load`` and the ``scope_load_record`` model run
   * - R5
     - Atomics to word 0, word 1 and word 0 of one sector arrive on
       consecutive cycles, and the third takes the second's word 1 result or
       loses the first's update. A 32-bit atomic followed by an overlapping
       64-bit one fails the same way.
     - data corruption
     - Forward only when word address and size both match. Any other atomic
       to a sector with an older atomic in P3 to P5 replays.
     - The ``pipe_words_fwd`` and ``pipe_sizes_fwd`` model runs and
       ``test_atomic_mixed_words``
   * - R6
     - Software disables the host window while CUs keep polling host flags.
       New window fetches keep starting, so the held APB write never
       completes and the bus hangs.
     - hang
     - While the enable write waits, the banks hold back new window traffic,
       and the write completes when the outstanding transactions finish.
     - ``test_window_disable_under_traffic``

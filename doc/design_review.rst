Design review
=============

The architecture was reviewed against the requirements before design work
started, by working concrete cases through it: operations that meet on the
same state, full queues, and errors and resets in mid-operation. Each fault
below was shown with a failing case, and the architecture was fixed before the
RTL was written. The protocol models found one more fault, and a second reading
of the architecture produced the cases in the third table. Four later changes
to the architecture were reviewed by reading their design notes, and the RTL
was read only to confirm one fix (fourth table). A second set of later changes
was reviewed from its notes and its RTL (last section). The last column names
the test or run that covers each case, or says that none does. The model runs
are steps of ``make model``, which runs outside CI.

Findings on the first architecture
----------------------------------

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
       own stores make it stale, and a new load allocates a second MSHR in
       the same way. Store acknowledgments crowd the CU port, so the first
       MSHR's replays lag, and the second fill overwrites the way before they
       read it. The replays return data newer than their own stores.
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
     - A warp stores (acknowledged after an estimated 15 cycles), sends a
       device load that misses (an estimated 230 cycles), then a release
       fence. The fence waits for the load's data and, by the same estimate,
       completes about 215 cycles after its last store acknowledgment. Under
       streaming acknowledgments it also waits for the age bound, because
       crossbar responses outrank fence completions at the CU port.
     - target miss
     - The per-warp counters count stores and atomics only. Loads order a
       release by crossbar grant, so a release waits only for an older load
       still queued for its bank (interface specification, Scopes and
       semantics). Fence completions go first at the CU port. Because fixed
       priority let back-to-back fence answers of several warps starve
       crossbar and line buffer beats, the slot now gives way for one cycle
       after it has won twice in a row against a waiting beat. A fence
       answers within four cycles when nothing of another warp holds it back
       (scope engine note, Fences). The later cases in which requests or
       answers of other warps hold it longer are rows C1 and C3 to C6.
     - ``test_dr04_fence_latency_with_pending_load``,
       ``test_target_fence_latency`` and the L1 unit test
       ``test_response_fairness``. Several warps releasing together are
       measured by ``test_target_fence_latency_warps``, which still misses
       the target and is a listed known failure.
   * - 5
     - Atomic A1 goes to sector S, another CU's store to S is acknowledged,
       and atomic A2 to S takes its operand from the sector held for A1. A2
       writes back the old bytes, and the acknowledged store is lost. As
       written, the line hazard also made A2 replay whenever A1 was in
       flight, which we estimated at about 0.17 atomics a cycle.
     - data corruption, target miss
     - Forward only from an atomic in P4 or P5 of the same sector, otherwise
       read the array. Same-sector atomics are exempt from the line hazard.
     - ``test_dr05_atomic_forwarding``, ``test_target_hot_atomics``
   * - 6
     - The forwarding loop through the sector register, word multiplexer,
       plain FP32 adder (an estimated 4.3 ns), result multiplexer and merge
       was estimated at about 4.9 ns against 3.125 ns.
     - timing
     - One-word loop register, dual-path FP32 adder with compound rounding,
       merge after the loop. The ALU is synthesized alone first.
     - ``make synth SYN_DESIGN=rl_l2_atom`` and OpenSTA on its netlist, run
       by hand because the report does not print the loop (Atomic ALU,
       Timing). The loop arrives at 1,653 ps with +1,454 ps of slack before
       placement.
   * - 7
     - Warps spin on a CAS-acquire lock in bank 2, so its P0 is never idle
       and the scrubber, which used only idle slots, never sweeps it. After
       15 system acquires every generation value has retired, the 16th
       advance waits for that sweep, and the lock holder never releases.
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
     - Window line X is held whole in the L2 at generation 3. The host
       writes X+8 and a flag, and a warp acquires the flag at system scope
       (generation 4) and loads X+8. The refetch merges only into invalid bytes, so the old
       value of X+8 survives and is stamped with generation 4.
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
     - The replay queue, where every load miss waits, was unsized. We
       estimated that at 85% port busy a bank needs 23 lines in flight for
       about 215 cycles, and that a 16-entry queue gives 48% in the streaming
       case.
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

The review found no deadlock in the cases it worked with every queue full,
and no acknowledgment lost or duplicated across reset.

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

Cases from a second reading of the architecture
-----------------------------------------------

Each case below held for the architecture as first written. The rule that
fixes it is stated in the architecture description, and the protocol models
show the first five failing under the first architecture's rule and passing
under the fix (see the protocol model note).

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
     - The ``pipe_words_fwd`` and ``pipe_sizes_fwd`` model runs, and
       ``test_atomic_mixed_words`` in the top-level suite and in the bank
       unit tests
   * - R6
     - Software disables the host window while CUs keep polling host flags.
       New window fetches keep starting, so the held APB write never
       completes and the bus hangs.
     - hang
     - While the enable write waits, the banks hold back new window traffic,
       and the write completes when the outstanding transactions finish.
     - ``test_window_disable_under_traffic``

Review of the later changes
---------------------------

Four later changes to the architecture were reviewed against the
requirements and the design notes as they describe them: the fence register
of the request checker, the express pick of the scope engine with its budget,
the clear pass of parked releases, and the split of the L2 MSHR file and of
the bank pipeline into modules. The text read was the L1 tile note, the
scope engine note, the interface specification (Where requests meet), the L2
miss handling note and the L2 bank pipeline note. The RTL was read only to
check the fix of C7 (``rl_l2_pipe_stage`` and ``rl_l2_mshr_fill``), and
nothing was simulated. Each case below therefore fails as the notes describe
the design. In the fence cases, t is the cycle in which the fence's last
older store acknowledgment is on the CU port, a fence picked in cycle x
reaches the CU in cycle x + 2 unless the slot refuses it, and the target is an
answer by t + 4 (the requirements, Targets).

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Bank 0 takes nothing, so the tile's crossbar request queue is full and
       P1 holds the first beat of warp 7's two-beat store to bank 0, while
       its second beat waits at the head of the checker's queue. Warp 5's
       stores went to bank 1 and are acknowledged at t, and its release fence
       waits in the fence register. The register is never offered between
       the beats of a store, so the fence reaches the scope engine only when
       bank 0 takes a beat again. A fence that finds the register held by
       another warp's fence, which waits for its own load behind the held
       queue head, waits in the queue in the same way.
     - target miss
     - Partly fixed. The checker has five fence registers, so a fence
       finds one free unless a store is split or the engine holds a fence
       back (L1 tile note, Request path). The split store still holds every
       fence, because the checker would need to offer a fence between the
       beats of another warp's store, which the scope engine and the
       environment of its proof do not allow.
     - No test for the split store or the held bank.
       ``test_target_fence_latency_warps`` sends one-beat stores and holds no
       bank, and it checks that no fence waits longer than the answers ahead
       of it explain.
   * - C2
     - Warp 6 parks a store-release while its older store waits at a
       congested bank 0, then sends a release fence. Loads of warps 1 and 2
       accepted before the fence are still queued. Once warp 6 has nothing
       queued, the register offers the fence ahead of them, the engine
       stalls it as a second release of a warp whose slot is full, and an
       offered fence stays in place until taken. The loads, which queue
       order would have sent first, wait until warp 6's older store is
       acknowledged.
     - performance
     - Not fixed. The register should not be offered while the engine would
       stall its fence, which needs the slot state of the fence's warp in
       the checker.
     - No test measures it.
   * - C3
     - A release fence accepted at t, the cycle of its own last
       acknowledgment, is offered to the engine at t + 1, because the select
       of the register is itself a register, and is picked at t + 2 through
       the held acknowledgment (``zero_r``). Rival answers took the slot at
       t + 1 and t + 2 while a load beat waited, so the slot refuses the
       answer at t + 3 and the CU sees it at t + 5.
     - target miss
     - Partly fixed. A fence that reaches the engine with its counter at
       zero while no other fence is ready is answered at once by the direct
       pick (scope engine note, Fences), and the CU sees it at t + 3. With
       rival fences ready the case remains, and the interface specification
       (Where requests meet) bounds it with the other waits of several
       warps.
     - ``test_target_fence_latency_warps``, a listed known failure, which
       checks every fence against the answers that went out ahead of it
       (verification note, Fence latency of several warps).
   * - C4
     - Warp 7 is picked at t while release fences of warps 8 to 11 are
       ready, so each of them has seen one answer. Warp 12's counter reaches
       zero at t + 1, and its express pick would jump over warps 8 to 11.
       Warp 11 fails the budget (``reach_r`` 13 against 12), so the table
       takes the round robin, and warp 11 fails again in every later cycle.
       Warps 8, 9, 10 and 11 answer first, warp 12 is picked at t + 5 and
       the CU sees it at t + 7. Any ready rival right below the express warp
       that has seen one answer blocks the jump in the same way.
     - target miss
     - Not fixed. The scope engine note (Fences) gives this case as a result
       of the bound of ``N_WARP`` - 1 answers ahead of a ready fence and of
       the slot's refusal after two wins, and the interface specification
       (Where requests meet) states that a fence can wait for several rival
       fences this way. A budget that counts jumps instead of answers, for
       example one jump for each ready fence, would let this pick through
       and bound a wait at 2 x (``N_WARP`` - 1) answers. The fairness proof
       would have to be redone.
     - No test puts a ready rival right below the fence's warp on purpose.
       ``test_target_fence_latency_warps``, a listed known failure, releases
       on warps 0 to 11 and checks every fence against the answers that went
       out ahead of it (verification note, Fence latency of several warps).
   * - C5
     - Warp 9's release fence waits in the table. Warp 5's last
       acknowledgment is on the port at t and its release fence is accepted
       at t, so the engine takes it at t + 1 under the held acknowledgment,
       and warp 9's last acknowledgment is on the port at t + 1. Both are
       due as the express warp at t + 2, and the register holds one. Fences
       of warps 2 and 6 become ready at t + 1, when warp 2 is picked. If
       warp 5 keeps the register, warp 9 is picked after warp 6 at t + 4 and
       the CU sees it at t + 6, five cycles after its acknowledgment. If
       warp 9 keeps it, warp 5 is picked at t + 3 and the CU sees it at
       t + 5. Either way one fence misses with no refusal of the slot.
     - target miss
     - Not fixed. The register keeps the warp of the acknowledgment
       (``express_wait`` goes ahead of ``express_late``), as the scope engine
       note says. The engine would need to keep the second candidate for
       another cycle, for example as an express bit per warp.
     - ``test_target_fence_latency_warps``, a listed known failure, which
       checks every fence against the answers that went out ahead of it. No
       directed test.
   * - C6
     - The slot sent answers at t - 2 and t - 1 while warp 5's last
       acknowledgment waited, so the acknowledgment takes the port at t and
       warp 3's answer stays in the register. An error beat of a malformed
       request is ready from t. At t + 1 warp 3's answer leaves, and because
       the error beat waits, no fence is picked in that cycle. The error beat
       takes the slot at t + 2 and warp 5 is picked then. The slot has won
       at t + 1 and t + 2 while a load beat waited, so it refuses the answer
       at t + 3, and the CU sees it at t + 5. The timing in the scope engine
       note counts on a pick at t + 1.
     - target miss
     - Not fixed. The turn of the error beat would need to leave the express
       pick alone, and the bound on the error beat's wait would then need
       restating.
     - No test measures it. ``test_response_fairness`` runs error beats
       beside fence answers but does not measure fence latency.
   * - C7
     - The L2 miss handling note starts the read-out of a line when the fill
       output register is empty or being accepted, lets a line start every
       second cycle, abandons a read-out when P0 has not yet taken the
       previous fill, and calls a fill accepted (``handed``) when P0 takes
       it. The bank pipeline note takes the fill at P0 but merges it from
       ``o_fill`` at P4, and the timing section of the miss handling note
       also counts up to the accept at P4. Read together, a fill taken by P0
       in cycle c lets the next line load the output register at c + 2, and
       the merge at c + 4 writes that line's bytes into the first line.
     - documentation
     - Fixed in the text. The output register is freed only by the accept
       at P4 (``o_fill_ready`` comes from the P4 register of
       ``rl_l2_pipe_stage``, and ``rl_l2_mshr_fill`` loads the next line only
       when that accept comes), which the RTL was read to confirm. The miss
       handling note now says so.
     - ``test_dr11_streaming_misses`` (back-to-back fills with every load's
       data checked) and the assertion ``a_fill_accepted``

The clear pass of parked releases showed no fault in the cases worked: a
workgroup or device load-acquire and a device acquire fence of another warp
against a parked store-release of the same sector, a load of the releasing
warp to the parked line, a fill that writes the sector in the cycle the pass
is in P1, a pending fetch of the line with sectors that the release does and
does not write, a load in the park register accepted before the release, a
pass that enters P1 between the two beats of another parked access as it
issues, an acknowledgment with an error for a store the release waits for,
and a reset with a pass waiting.

In the split of the L2 MSHR file and bank pipeline, the documented
interfaces keep the ordering and hazard rules of the bank pipeline note in
every case worked (the four tag records and two LRU records that P2 lays over
a row read at P0, an allocation or merge seen by the next P2 lookup, a
request at P2 while the fill of its line is in P3 to P5 or has just been
installed, a merge in the cycle its waiting burst's AR is taken, a write-back
entry seen by the lookup from the evicting pass's P5, and a cause recorded at
P3 against a release in the same or the previous cycle), and the one fault
found is in the text of the fill hand-over (C7).

A reset in mid-operation gave no failing case in any of the four changes,
provided that the fence register, its marks and count, the express warp, the
held acknowledgment, ``reach_r`` and the clear pass are reset with the rest
of the control state, because reset abandons everything in flight (interface
specification, Reset). The budgets in the notes were recomputed and agree
with them: three cycles from acknowledgment to answer for an express pick,
a jump rule that keeps the answers a ready fence has seen plus the warps
still ahead of it at or below ``N_WARP`` - 1, a largest ``reach_r`` of 95,
which fits its 7 bits, about 350 flops for the express pick and 38 for the
clear pass, the 36-cycle bound of ``test_park_fairness``, and the MSHR hold
of about 220 cycles with its 23 lines in flight per bank.

The notes are silent on four cases that could fail, and would need to say
the following.

* The interface specification (CU contract) does not say whether the two
  beats of a store are consecutive on the CU port. The checker assembles a
  store at the queue tail, and the fence register waits between the beats of
  a store, so both assume it. The contract would need to require it, or the
  L1 tile note would need to say what the checker does with a beat of
  another request, such as a fence, between them.
* The L2 miss handling note lists the reports of the read side to the table,
  but not the cycle in which a host R beat is reported. The table must see
  it when the beat is written into fill storage, not when the host queue
  takes it, or a line could be read out with a beat still queued, which the
  proof of the MSHR file does not check (verification note, What is not
  proved).
* The same note cancels a pick of fill storage when a merge lands in that
  cycle, but its reports go only from fill storage to the table. It would
  need to say how fill storage learns of the cancel, or that the table drops
  its read-out request in that cycle.
* The bank pipeline note keeps an installed flag for every MSHR in
  ``rl_l2_pipe_stage``, and the table can give an entry released by fill
  done at P2 in cycle N to a new allocation in cycle N + 1. The note would
  need to say that the flag is clear by then, so that the new MSHR is not
  taken for an installed one.

Review of the replay turns, fence registers and seam budgets
------------------------------------------------------------

Six more changes were reviewed against the requirements: the tile turns of
the L2 replay queue, the wait of held window requests for the end of the
hold, the five fence registers of the request checker, the direct pick and
the release wait laps of the scope engine, the fill that never writes a
failed sector, and the seam budgets of ``make pnr``. The text read was the
bank pipeline note, the L1 tile note, the scope engine note, the interface
specification and the synthesis and timing note (Seam budgets), and the RTL
was read where the notes are silent. Rows that found no fault list the cases
worked. C8 was traced in the RTL and then simulated on the request checker
alone. No other case was simulated beyond the tests in the last column. C16
was found later, by a layout run, and is listed here because it is a case
of C15's budget method.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C8
     - The CU sends a two-beat store of warp 2, a release fence of warp 2
       and a release fence of warp 1, whose stores were acknowledged long
       before, in consecutive cycles. The pipeline refuses the store's first
       beat once, in the cycle warp 2's fence is accepted and written into a
       register to wait for the store. In cycle c the first beat leaves and
       warp 1's fence is accepted. No fence is offered between the beats, at
       c + 1, and the oldest fence goes first at c + 2. That is warp 2's
       fence, which then waits in the table for the store just sent. Warp
       1's fence reaches the engine at c + 3, takes the direct pick, and the
       CU sees its answer at c + 5, one cycle over the target, although no
       other fence is ready. A fence accepted at c + 1 also reaches the
       engine three cycles after its acceptance, behind two older fences.
       The L1 tile note (Request path) says that such a fence waits for at
       most one older fence and reaches the engine one or two cycles after
       its acceptance.
     - target miss
     - Not fixed. A fence cannot be offered between the beats of a store
       (row C1), and the age order sends the store's own fence first. For
       example, offering first a fence whose warp had nothing queued when it
       was accepted would save the cycle, but the count of five registers
       and the bound in the scope engine note (Fences) would have to be
       worked again.
     - No test. With this sequence on the checker alone, warp 1's fence
       was accepted in cycle 9 and reached the engine in cycle 12.
       ``test_target_fence_latency_warps`` sends one-beat stores, and the
       lead of three cycles in its bound hides the case.
   * - C9
     - The tables under ``syn/budgets`` were generated again from the
       current sources, but the synthesis and timing note (Seam budgets)
       still gives the figures of the earlier tables. For ``rl_l1`` the
       tables hold 4,999 seams with boundary times from 421.9 ps to
       2,647.7 ps, against 4,995, 400.3 ps and 2,531.8 ps in the note. For
       ``rl_l2_bank`` they run from 400.1 ps to 2,696.1 ps, against 396.7 ps
       and 2,756.0 ps. In the note's example, ``i_p4[239]`` of
       ``rl_l2_pipe_decide`` now has a boundary of 417.8 ps and
       ``o_pass[29]`` one of 2,503.8 ps, so the block gets 2,086.0 ps for
       that path, not 2,193.5 ps. The least slack and stretch given beside
       the old figures come from the same earlier run.
     - documentation
     - Not fixed in this review, because the least slack and stretch are
       printed only by ``make budgets``, which was not run here. The note
       needs the figures of the run that wrote the current tables.
     - ``make budgets`` and ``make pnr`` use the tables. Nothing checks the
       note against them.
   * - C10
     - No failing case in the replay turns. Cases worked: a four-sector load
       claimed while two one-sector replays of its tile each hold one of the
       tile's credits, a claimed head whose line gets a new entry (the entry
       joins the chain behind the head, so the claim stays on a ready head),
       a pick out of turn in the cycle a turn is found, a follower of its
       tile while the tile's turn is claimed, a claimed turn that lacks its
       credits for 32 cycles while write-through acknowledgments of its tile
       go on, and a reset with a claim held. The bound was worked again. The
       tile's pointer only moves toward a ready head, and every pick of the
       tile out of turn is followed by a claim that moves it, so a head is
       passed over by at most 2 x (``L2_REPLAY`` - 1) picks, inside the
       bound of 2 x ``L2_REPLAY`` + 1.
     - none
     - None needed.
     - ``test_turn_among_replays``, ``test_turn_stops_input``,
       ``a_pass_bound`` in every simulation and the
       ``l2_pipe_replay_progress`` run, which is bounded to 24 cycles on a
       queue of four entries
   * - C11
     - No failing case in the wait for the end of the hold. Cases worked:
       the hold drops in the cycle the held request's cause is recorded at
       P3 (the queue compares the cause with the hold's level, so the entry
       is ready at once), the hold drops and rises again before the entry is
       picked (P2 parks it again), a window fetch under hold whose line has a
       pending MSHR (it waits for the fill, then for the hold), and window
       busy, which counts no replay, so the hold can end while entries wait
       for it.
     - none
     - None needed.
     - ``test_hold_woken_two_beats``, ``test_hold_drains`` and the
       top-level ``test_window_hold_progress``
   * - C12
     - No failing case in the direct pick. Cases worked: a fence that
       arrives while the slot refuses the answer register (it enters the
       table and is picked from there, as before the change), a direct
       answer in the cycle another warp's last acknowledgment is on the port
       (that warp takes the express pick in the next cycle, which the slot
       cannot refuse because the acknowledgment took the port, unless an
       error beat waits as in row C6), a fence
       that arrives with its own last acknowledgment (it takes the express
       pick instead), a ready fence in the table, a device acquire fence
       with a load of its warp in P1, and a system acquire fence. None of
       the last three is answered directly, and the direct pick sets no
       express warp.
     - none
     - None needed.
     - ``test_fence_latency`` and ``test_target_fence_latency_warps``, a
       listed known failure, and the assertions ``a_direct_after_acks`` and
       ``a_direct_passes_none``
   * - C13
     - No failing case in the release wait laps. Worked for stamps taken at
       cycle counts 0, 1 and 65,535: a wait of exactly 65,535 cycles reads
       65,535 with no lap and with one, a wait of 65,536 reads 65,535 from
       the 17-bit difference, and a wait of 131,071 reads 65,535 with one
       lap (stamp at 0) and with two (stamp at 1). A stamp taken in the
       cycle the count wraps starts at one lap. Reset clears the laps, and
       every release writes its stamp before the stamp is read.
     - none
     - None needed.
     - ``test_release_wait_cap``, the top-level
       ``test_release_wait_saturates`` and ``a_lap_saturated``
   * - C14
     - No failing case in the fill. Cases worked: MSHR A installs sector 1
       and the chained MSHR B's fetch of sectors 0, 1 and 3 fails as one
       error beat, written directly and from the holding buffer, a first
       beat without error and a last beat with one in the holding buffer, a
       stale sector of B (written and left invalid), and a store that
       invalidates sector 1 between A's install and B's fill. In each case
       no failed sector is written, a valid sector keeps the data of the
       fill that installed it, and the loads merged into B answer with
       ``err``.
     - none
     - None needed.
     - ``test_error_fill_keeps_valid``, ``test_random_fetch_errors``, the
       top-level ``test_fill_error_after_install`` and
       ``a_failed_unwritten``
   * - C15
     - No failing case in the budget method. Cases worked: a path through
       two blocks between three seams, where each block gets its stretched
       delay plus a crossing of 150 ps because the boundary times follow the
       arrivals along the path and share one factor, a seam with two
       receivers, which both get its boundary time while the longer receiver
       path was timed whole in the unit, and hold on a seam that a block
       passes through, whose output changes no earlier than its input at
       62.5 ps. A receiver with a tree longer than 62.5 ps repairs hold for
       the difference, as the note says.
     - none
     - None needed.
     - ``make pnr``, which times every block against its table
   * - C16
     - Found by the layout of ``rl_l1_lookup``, not in the cases of C15. The
       tile's synthesis found ``o_forward`` independent of ``i_look_full``
       and left no path between them, so the table put the output's boundary
       (709.5 ps) before the input's (1,696.9 ps). The lookup synthesized
       alone kept the path through the allocation stall, and its layout
       (``make pnr PNR_DESIGN=rl_l1_lookup``) missed setup by 1,248.8 ps.
     - timing
     - The lookup writes its read, merge, forward and retire decisions
       without the stall terms (proved equivalent with
       ``dv/formal/equiv.py``), and ``make pnr`` fails a block whose own
       synthesis has a path from an input to an output with negative slack
       (``syn/budgets.py --check``).
     - ``syn/budgets.py --check`` in ``make pnr`` (−1,254.6 ps on the former
       lookup synthesized by the flow of ``make pnr``)

The five fence registers showed no fault other than C8 in the cases worked:
every register full (the fence takes the queue and leaves it as its head), a
fence written in the cycle the last queued request of its warp leaves, the
age order after a register is freed and written again, a fence accepted
while a two-beat store is split (row C1), and a reset with fences held. The
count of five registers in the L1 tile note was worked again through these
cases and holds, because the checker accepts no fence while its queue is
full.

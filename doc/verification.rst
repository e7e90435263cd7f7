Verification
============

Testbench
---------

The top-level tests run ``rl_top`` under cocotb on Verilator. A thin wrapper,
``rl_tb_top``, splits the per-CU packed ports into one set of ports per CU
(``cu0_req_valid`` to ``cu3_rsp_data``), gives the DRAM and host ports the
names cocotbext-axi looks for (``dram0_``, ``dram1_`` and ``host_`` followed by
the plain AXI names) and the APB port the ``apb_`` names of cocotbext-apb. Each
DRAM port and the host port reach their AxiRam models through latency stages
(``rl_axi_delay``).

Memory latency
~~~~~~~~~~~~~~

AxiRam answers in a cycle or two, so we put a timed FIFO in front of it.
``rl_axi_delay`` holds each AR and AW beat until ``mem_latency`` cycles have
passed since it was accepted, and later beats queue behind it. The memory is
therefore pipelined: 64 reads at 200 cycles take about 200 cycles plus their
data beats, not 64 times 200. The latency is a wrapper input (0 to 200) that a
test can change at any time. A beat's release cycle is fixed when it is
accepted, so a change never withdraws a beat that is already presented. Write
data goes through a stage with no delay, so the block can hand over a whole
write-back while its address waits. The stages' ready outputs can be held low
from Python (``ar_hold``, ``aw_hold``, ``w_hold``), and this is the DRAM
backpressure the block sees.

The host port has the same three stages with their own latency input
(``host_latency``) and holds (``host_ar_hold``, ``host_aw_hold``,
``host_w_hold``), so a test can make the host slow while DRAM is fast. The B
and R channels of every port go straight to the models.

Environment
~~~~~~~~~~~

``rl_env.py`` builds one ``Env`` per test. A single coroutine runs every cycle:
it samples the CU ports, steps the drivers and the DRAM monitor, and feeds the
scoreboard (see Reference model).

.. list-table::
   :header-rows: 1

   * - Part
     - Role
   * - ``Env``
     - 320 MHz clock, synchronous reset, the per-cycle loop, the watchdog and
       the knobs below
   * - ``CuDriver`` (one per CU)
     - Takes requests from a queue, picks a free tag when the test gave none,
       splits stores into beats and holds each beat until it is accepted. A
       warp with an acquire or fence outstanding waits. Random gaps can be
       put between requests and between the beats of a store
   * - ``DramMonitor``
     - Checks the DRAM ports at the block side of the latency stages, logs
       every read and write-back with its strobes and response, and counts R
       data beats for the streaming target
   * - AxiRam ``dram0`` and ``dram1``
     - Share one sparse memory, so a line reads the same from either model.
       Tests fill the lines they use with random bytes first
   * - AxiRam ``host``
     - Host memory, a sparse memory of its own of 1 MiB. Host addresses wrap
       at 1 MiB, so a test keeps its window lines within 1 MiB of each other.
       The test acts as the host with ``host_write`` and ``host_read``, which
       go to that memory directly and tell the scoreboard (see Host memory)
   * - ``HostMonitor``
     - Checks the host port, takes addresses and write beats at the block
       side of the latency stages, and logs every fetch and write-through with
       its strobes, data and write response cycle
   * - ``ApbMaster``
     - Register accesses. ``program_window`` writes the window base, limit and
       ``WIN_CTRL`` and sets ``env.window``, from which the environment takes
       initial values of window lines from host memory. A test that writes
       the window registers itself sets ``env.window`` too. The monitor
       accepts a host address that lay in any window in effect within eight
       cycles of it, since ``env.window`` follows the register write a little
       late

Besides the scoreboard, the environment checks these rules of the interface
specification:

* Every AR and AW uses the port of its line's bank, AxSIZE 5, INCR, AxCACHE
  ``0011``, zero AxLOCK, AxPROT and AxQOS, and ID bit 5 equal to bit 0 of the
  bank. A read starts on a sector and ends inside its line. A write is four
  beats from the line base with ID bits 4 to 2 clear, and WLAST is on its
  fourth beat.
* No line is read while a write of that line is outstanding on its port, and
  an ID is reused by an outstanding read only for the same line.
* On the host port every AR and AW lies in the window and uses AxSIZE 5, INCR,
  AxCACHE ``0011`` and zero AxLOCK, AxPROT and AxQOS. ARID bits 6 and 5 are
  the bank, a read starts on a sector and ends inside its line, and no line is
  fetched while a write-through of it waits for its response. A write-through
  is four beats from the line base with AWID ``{bank, 5'b00000}``. No window
  line is read from DRAM once the window has been in place for eight cycles.
* While reset is asserted, ``o_cu_req_ready``, every RREADY and BREADY and
  PREADY are low, and ``o_cu_req_ready`` stays low for the first 64 cycles
  after reset. Every test records faults of this kind, but only the two reset
  tests fail on them, so one reset fault does not hide the rest of the suite.
* A test fails when requests are outstanding and nothing has been accepted or
  answered for 4,000 cycles.

The wrapper asserts that our CU models hold a beat stable until it is
accepted, that the CU and DRAM ready outputs are low in reset and that the
host port's valid outputs are low in reset. ``rl_axi_delay`` asserts that the
block holds its AXI address and write beats stable until accepted. The
interrupt is left to the register tests.

Knobs
~~~~~

.. list-table::
   :header-rows: 1

   * - Call or name
     - Effect
   * - ``set_latency(n)``, ``vary_latency(period, low, high)``
     - DRAM latency, fixed or redrawn every ``period`` cycles
   * - ``set_axi_pauses(p)``
     - Random stalls on every channel of the DRAM and host models and on the
       ready outputs of the latency stages
   * - ``set_cu_delays(p, max, beat_p)``
     - Random gaps between requests and between store beats
   * - ``read_error_lines``
     - Every read beat of these lines returns SLVERR. The scoreboard shares
       the set
   * - ``write_error_lines``
     - A write-back to these lines is answered with SLVERR. The data is still
       written, so the memory holds what the block sent and the model stays
       exact
   * - ``hold_reads(True)``
     - The DRAM models stop taking read addresses, so fetches stay in flight
   * - ``hold_dram_reads(mask)``
     - The latency stages of the DRAM ports in the mask take no read address,
       on top of any random stalls, so the misses of their banks stay in
       flight
   * - ``set_host_latency(n)``, ``vary_host_latency(period, low, high)``
     - Host latency, fixed or redrawn every ``period`` cycles
   * - ``hold_host_reads(True)``
     - The host model takes no read address. The block's fetches wait in the
       latency stage and stay outstanding
   * - ``hold_host_write_responses(True)``
     - The host model writes its memory but holds every B beat
   * - ``program_window(base, limit)``, ``disable_window()``
     - Window registers over APB. ``read_register``, ``write_register`` and
       ``generation()`` reach any register
   * - ``SCOPE_ENGINE_BUILT``, ``ATOMIC_UNIT_BUILT``
     - Module flags in ``rl_env.py``. While false, fences, non-relaxed
       accesses and atomics must get an error response

Tests
~~~~~

Every test runs on a fixed seed and checks its responses through the
scoreboard. The tests in ``test_top.py`` are:

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_l1_hit_miss``
     - Workgroup misses fetch each line once as one four-beat burst, L1 hits
       and L2 hits add no DRAM read, and six lines in one L1 set evict each
       other
   * - ``test_merge_eight_warps``
     - Eight warps of each CU miss on one line at 200-cycle latency and cause
       one DRAM read, then merges with mixed sector masks and a ninth warp
   * - ``test_bypass_loads``
     - Device- and system-scope loads see acknowledged stores of other CUs and
       remove the L1 copy, mixed with random stores
   * - ``test_partial_store_full_read``
     - Partial stores to lines the L2 does not hold, then full reads from
       other CUs (fetch and merge)
   * - ``test_set_conflict_misses``
     - 17 to 32 misses in flight to one L2 set, then mixed traffic on 32 lines
       of that set
   * - ``test_dirty_partial_eviction``
     - A partially written line is evicted by 24 other lines of its set. The
       strobes cover the written bytes, and DRAM differs from its old
       contents only in strobed bytes
   * - ``test_writeback_reread``
     - A dirty line is evicted and loaded again while its write-back is in
       flight. The block waits for the write response and reads again
   * - ``test_axi_read_error``
     - SLVERR on the fetch of a line: every waiting load gets ``err``, nothing
       is installed, and later loads fetch again and succeed
   * - ``test_axi_write_error``
     - SLVERR on a write-back: no response carries ``err`` and traffic goes on
   * - ``test_malformed``
     - One request of every malformed kind in the Errors section, each
       answered with one error beat and without effect
   * - ``test_scoped_requests``
     - Fences and non-relaxed accesses of every scope mixed with relaxed
       loads, checked against the ordering rules
   * - ``test_atomic_operations``
     - Every atomic operation and size among loads and stores, checked against
       the ordering rules
   * - ``test_reset_mshr_full``
     - Each CU has 32 lines missing with eight warps merged on each (1,024
       loads) when reset is asserted. No response follows, and the lines read
       back normally
   * - ``test_first_cycle_after_reset``
     - Reset under traffic, with a store and a load on every port valid from
       the first cycle after reset and held until ready rises
   * - ``test_apb_host_idle``
     - APB accesses end in their first access cycle with PSLVERR and zero
       PRDATA, the host port stays idle with RREADY and BREADY high, and
       ``o_irq`` stays low
   * - ``test_random_seed1`` to ``test_random_seed3``
     - 20,000 random requests each (loads of every scope, stores with random
       sector and byte masks, some fences, atomics and malformed requests) over
       six colliding lines and 96 lines in four L2 sets, from random memory,
       with random latency, AXI stalls and CU gaps
   * - ``test_dr01_stale_mshr_replay``
     - Design-review finding 1
   * - ``test_dr02_fill_error_not_installed``
     - Design-review finding 2
   * - ``test_dr08_victim_in_use``
     - Design-review finding 8
   * - ``test_dr11_streaming_misses``
     - Design-review finding 11 and the miss-streaming target
   * - ``test_target_hit_bandwidth``
     - The L2 hit bandwidth target

The three random tests differ in their latency range and in how often the
DRAM models and CU drivers stall. The stall figure is the chance in each cycle
that a stall of one to six cycles starts on a channel, and the gap figure the
chance of a gap of up to six cycles after a request.

.. list-table::
   :header-rows: 1

   * - Test
     - Latency (cycles)
     - AXI stall
     - CU gap
   * - ``test_random_seed1``
     - 0 to 40
     - 0.1
     - 0.2
   * - ``test_random_seed2``
     - 0 to 200
     - 0.3
     - 0.4
   * - ``test_random_seed3``
     - 100 to 200
     - 0.2
     - none

Atomics tests
~~~~~~~~~~~~~

The tests in ``test_atomics.py`` expect the atomic unit integrated in the
banks, whatever ``ATOMIC_UNIT_BUILT`` says, so they fail while every atomic
still gets an error response. The scoreboard checks them like any other test.
Where the order of a test's own requests fixes the outcome, the test also works
out every old value from the initial memory, using the reference model's
atomic results (softfloatpy for the FP adds).

For concurrent atomics to one word we rebuild the serial order from the old
values. Each atomic is an edge from its old value to its result, and the edges
must form one trail from the initial value that uses each of them once. A value
can therefore be returned exactly as often as it was produced, plus once if it
is the initial value. The trail must end at the value that a device-scope load
reads afterwards. For example, if three FP32 adds of 1.0 to a word holding 0.0
return 0.0, 1.0 and 1.0, then 1.0 was returned twice but produced once, and an
update was lost.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_atomic_fp32_chain``
     - The four ports together issue 192 FP32 adds to one word in each of
       four phases (subnormal, normal, cancelling and wide operands, mixed
       signs). The old values form one chain that softfloatpy reproduces bit
       for bit
   * - ``test_atomic_fp16x2_chain``
     - The same with packed FP16x2 adds
   * - ``test_atomic_int_serial``
     - Every integer operation in 32 and 64 bits on 18 words, several to a
       sector, and two words that take every operation, first on cold lines at
       80-cycle latency and then with CU gaps. For an operation that commutes,
       the chain must also end at the fold of all operands
   * - ``test_atomic_cas``
     - CAS success and failure in every sector and size, with noise in the
       unused request bytes and the right compare value in the wrong lanes.
       Counters incremented by CAS from all ports, and a spin lock (CAS 0 to
       1, a counter and a signature stored under the lock, exchange 1 to 0)
       whose critical sections must not overlap and must see the previous
       holder's stores
   * - ``test_atomic_partial_sector``
     - Atomics to cold lines, after a partial store that covers the word,
       misses it or covers part of it, after loads of the other sectors,
       behind a store of the same CU, and in pairs while the fetch is in
       flight. The sector must be read from DRAM before the atomic answers,
       and the stored bytes must survive in the L2 and after write-back
   * - ``test_atomic_cas_dirty_partial_evict``
     - A line with a dirty partial sector is the oldest way of its set, and
       the miss that evicts it comes from 3 cycles after to 16 cycles before a
       CAS to that sector, with a store of another CU to the same sector. The
       CAS must succeed on the merged value, at least one round must write the
       line back while the CAS is in flight, strobes stay inside written
       sectors and carry values their bytes held, and DRAM ends with every
       store
   * - ``test_atomic_malformed``
     - 21 kinds of malformed atomic among valid adds to the same words, each
       answered with one error beat. The error registers capture the first
       one, and a line named only by malformed atomics is never fetched
   * - ``test_dr05_atomic_forwarding``
     - Design-review finding 5. An atomic, a store of another CU and, once the
       store is acknowledged, a second atomic to the same sector, in single
       rounds and then beside a stream of atomics from two CUs to another
       word of the sector. The second atomic must return the stored word
   * - ``test_atomic_mixed_words``
     - Second-reading case R5. Patterns such as word 0, word 1, word 0 and a
       32-bit atomic followed by an overlapping 64-bit one, back to back from
       one CU so that acceptance order fixes every result, then spread over
       the four ports
   * - ``test_target_hot_atomics``
     - The hot-address target

Targets
~~~~~~~

``test_target_hit_bandwidth`` first loads 1,024 consecutive lines with
device-scope loads, which makes them resident (four lines per bank and set).
Then every port streams device-scope four-sector loads to random lines of that
pool. After 500 cycles of ramp we count, for 20,000 cycles, the requested bytes
of every response beat that arrives. The figure is that count divided by
20,000 times 256 bytes, and it must be at least 80%.

``test_dr11_streaming_misses`` runs at 200-cycle latency and reads 1 MiB (8,192
lines) with device-scope four-sector loads, spread over the four ports. A
cycle is busy on a port when RVALID and RREADY are both high. Both ports are
measured over one span, from the first R beat on either port to the last, and
the worse port must be busy at least 85% of it.

``test_target_hot_atomics`` has every port issue FP32 adds of small integers
to one word without gaps. After 1,000 cycles of warm-up we read the
``ATOMICS`` counter of the word's bank, wait until at least 5,000 more atomics
have answered and read it again. The figure is the rise of the counter divided
by the cycles between the two reads, and it must be at least 0.9 atomics a
cycle. The rise must match the atomics answered in the same cycles to within
64, which allows for those in flight, and once the traffic has drained the
counter must equal the number of atomics answered.

Memory-ordering tests
~~~~~~~~~~~~~~~~~~~~~

``test_litmus.py`` checks the release and acquire rules of the interface
specification at the CU ports, on top of the scoreboard. Its tests set the
scoreboard's ``scope_built`` whatever ``SCOPE_ENGINE_BUILT`` says, so without
the scope engine they fail on the first error response.

The four litmus tests (message passing, store buffering, load buffering and
IRIW) run eleven instances at a time for 220 rounds, about 2,400 instances a
test. Each instance has its own lines and four warps on every CU, and it draws
one variant from the test's list. Its threads run on one CU or on different
CUs, its two locations lie in different banks, in one bank or in two sectors
of one line, and its threads start after random delays. In about half of the
instances another warp of a reading CU loads one of the locations into its L1
at a random time. DRAM latency, AXI stalls, CU gaps and the traffic of four
more warps per CU vary all the time. An outcome bit is 1 when a load returned
the value stored in that round. The log shows, per variant, the forbidden
outcomes and how often each outcome was seen, and a forbidden outcome fails
the test.

The forbidden outcomes come from the specification's rules. With all threads
on one CU, the outcomes 10 of message passing, 00 of store buffering and 11
of load buffering are forbidden for relaxed stores and any fences, because
requests of one CU to a line reach the L2 in acceptance order and a load sees
every earlier store of its CU to the line. One-CU variants have no
store-release, which loads of other warps can pass. Across CUs an outcome is
forbidden only when every thread orders its two accesses, and IRIW forbids
1010 when both readers do.

.. list-table::
   :header-rows: 1

   * - Accesses
     - Ordered by
   * - Store, store
     - A store-release, or a release or acq_rel fence between them, of any
       scope
   * - Load, load
     - A device or system load-acquire, acquire fence or acq_rel fence. A
       workgroup load-acquire, a release fence or a workgroup acq_rel fence
       when the second load is device or system scope
   * - Load, store
     - Any load-acquire or store-release, a release or acq_rel fence of any
       scope, or a device or system acquire fence
   * - Store, load
     - A release or acq_rel fence when the load is device or system scope, or
       a device or system acq_rel fence

For example, a workgroup store-release of F on CU 0 with a workgroup
load-acquire of F and then a workgroup load of X on CU 1 may return F new and
X old, because a workgroup acquire does not clear CU 1's L1. A device-scope
load of X in its place must return the new X.

Most directed tests congest bank 0. The reads of DRAM port 0 are held, and CU 3
sends 100 device-scope misses to the bank until its port has waited 40 cycles
in a row. By then the bank's MSHRs and replay queue are full, and it takes no
request from any CU. Three instances run at once on CUs 0 to 2 in a random
order, and a few device loads of other warps are queued ahead of the request
under test, so that a request sent later by another CU can reach the bank
first. No CU queues more than four requests for bank 0, to keep its tile
from stalling. The hold is released after a random 150 to 450 cycles (300 to
500 for the store-release test).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_litmus_mp``, ``test_litmus_sb``, ``test_litmus_lb``,
       ``test_litmus_iriw``
     - The litmus tests above, 20, 14, 13 and 10 variants
   * - ``test_dr03_fence_blocks_younger``
     - Design-review finding 3. Stores wait at bank 0, then one or more
       release fences of any scope or a workgroup acq_rel fence, with a
       store-release between them in some instances, then a flag store. Every
       fence answers after every older store, and a CU that acquires the flag
       sees every older store
   * - ``test_release_behind_full_bank_queue``
     - A store-release waits behind stores stuck at bank 0 while three to eight
       younger stores of its warp go to other banks, sometimes followed by a
       second store-release. Every younger store is acknowledged before the
       bank is released, and a CU that acquires the flag sees the stuck stores
   * - ``test_release_behind_full_source_queue``
     - The same with four one-beat stores of the warp to bank 0 and no other
       request of its CU there, so the crossbar queue from its tile to bank 0
       is full while the store-release waits and the younger stores pass,
       twelve episodes
   * - ``test_lb_congested_older_load``
     - Load buffering with the older load stuck in the loader's queue to bank
       0, ordered by a store-release or a release or acq_rel fence. The other
       CU polls the flag with an acquire and then stores the target, and the
       older load must not return that store
   * - ``test_lb_merged_load``
     - Second-reading case R4 and the counterexample "Merged load rewinds the
       load record". As above, and the loader's warp also loads P, which merges
       into another warp's MSHR. P is in another line or the other sectors of
       the target's line, and its fetch is either granted before the flood or
       queued just ahead of the target load
   * - ``test_mp_wg_device_chain``
     - Second-reading case R1 and the counterexample "Workgroup-release chain".
       Warp A stores data stuck at bank 0 and releases a flag at workgroup
       scope, warp B of the same CU polls it with workgroup acquires and releases
       a relay flag at device scope, and another CU, whose L1 holds the old
       data, acquires the relay and must see the new data
   * - ``test_mp_acquire_fence_older_load``
     - The counterexample "Acquire fence with an older load still queued". A
       workgroup flag load waits at bank 0, a device or system acquire fence
       follows, and a workgroup data load after the fence must not return old
       data when the flag load returned the new flag
   * - ``test_acquire_during_fill``
     - Two warps share a workgroup fetch of a sector while another CU stores to
       it and a third warp acquires (a device load-acquire of the same sector,
       or an acquire fence or a load-acquire of another line after the store
       was acknowledged), with other warps streaming loads on the port. The
       waiting loads are answered, and a later workgroup load sees the store.
       At least 50 acquires must meet a fetch of old data still in flight
   * - ``test_target_fence_latency``, ``test_dr04_fence_latency_with_pending_load``
     - The fence latency target below, and design-review finding 4 with an
       older load missing to DRAM at 200 cycles in every trial
   * - ``test_target_fence_latency_warps``
     - The fence latency target with release fences of several warps of one
       CU whose last acknowledgments leave the port in neighbouring cycles

The fence latency target is measured with every response port at least 75%
busy with loads of other warps. In each trial a warp sends one to four stores,
in 30% of the trials after one or two loads (every trial in the finding 4
test), and then a device release fence. The figure is the cycle of the fence's
response minus the cycle of the last older store acknowledgment, and the worst
of at least 500 trials must be at most four cycles. A trial is not counted
when its stores were all acknowledged before the fence was accepted, or when
one of its loads might still be queued for its bank, which is the
specification's one exception. Each trial load goes to a line nobody else
uses and misses the L2, so a load is known to have been taken by its bank when
it has answered or its line has been read from DRAM by the cycle of the last
acknowledgment. ``test_target_fence_latency`` records the worst delay as an
upper-bound target figure once 500 trials were counted, and the log also shows
how often each delay occurred.

``test_target_fence_latency_warps`` measures the same figure when several
warps of one CU release at about the same time. In each of 150 rounds every CU
runs one burst of two to eight warps. Each warp sends one to three one-beat
stores and then a device release fence. In half of the bursts all stores go to
one bank, and the requests are sent all stores first, warp by warp or
interleaved, so the last acknowledgments of different warps leave the port in
neighbouring cycles. Four fences in ten are held back for 4 to 28 cycles and
reach the port around the time their acknowledgments return. Each burst draws
the other traffic of its CU from four kinds: none, the load stream of the test
above, rival fences (three to six warps that send release fences without older
stores back to back), or both. Trials are counted as above, and there are no
trial loads.

A trial is grouped by what its fence waited for after the acknowledgment, as
far as the ports show. The fence table can pick the fence in the next cycle at
the earliest, and its answer then reaches the CU two cycles later. An answer of
another warp that arrives from that cycle on and before the fence's own
therefore means that its pick followed another warp's. A fence accepted less
than four cycles before its acknowledgment may still be in the tile's
three-beat request queue, and so may one that had a request waiting for ready
behind it and fewer than three later requests of its CU accepted by then.
These are counted as still on their way. The test fails when any trial takes
more than four cycles, when fewer than 500 trials are counted or when fewer
than 100 fences saw an answer of another warp on the port between their
acknowledgment and their own answer, which shows that the bursts contend for
the slot. That last count used to be the fences picked behind another warp's
answer, but with the express pick of the scope engine almost none are. The
test records its worst delay under a figure of its own, which the run summary
prints after the four targets.

With the fence register of the request checker and the express pick of the
scope engine, seed 604 counted 2,802 trials and the worst took 12 cycles, so
the test is still listed as a known failure. Before them the worst of 2,790
trials was 17 cycles, with 453 fences picked behind another warp's answer and
up to 14 cycles for those. The table gives how often each delay occurred, in
cycles, with the share of cycles in which the CU response port was busy
during the bursts.

.. list-table::
   :header-rows: 1

   * - Other traffic
     - Own pick
     - Pick behind another warp's
     - Still on its way
   * - None (33% busy)
     - 3: 609, 4: 7
     - none
     - 3: 25, 4: 7, 5: 2
   * - Loads (85% busy)
     - 3: 722, 4: 10, 6: 1
     - none
     - 3: 32, 4: 8
   * - Rival fences (72% busy)
     - 3: 391, 4: 299
     - 6: 1, 12: 1
     - 3: 18, 4: 10, 5: 4
   * - Loads and rival fences (89% busy)
     - 3: 496, 4: 138
     - none
     - 3: 12, 4: 7, 5: 2

Of 2,802 trials, 11 took more than four cycles. In 1,418 trials an answer of
another warp reached the CU between the fence's acknowledgment and its own
answer, and in 443 the last acknowledgments of two warps left the port within
a cycle of each other. Eight of the late trials took five cycles, and in each
the fence was accepted in the cycle of its own acknowledgment. It reaches the
engine one cycle later, is picked one cycle after that and answers in four
cycles, or five when the slot had sent answers in the two cycles before and
refuses it once. For example, warp 4 of CU 3 was accepted and acknowledged
in cycle 2171 while rival fences answered in cycles 2169 to 2173, and it
answered in cycle 2176.

The trial at 12 cycles (CU 2, warp 12, rival fences only) was acknowledged in
cycle 18667, and eight answers of other warps reached the CU in cycles 18671
to 18678 before its own in cycle 18679. A rival fence without older stores
waited up to 30 cycles in the same run, because each express pick that jumps
over the rival fences above the pointer sends the round robin back to the
lower warps. The budget of the express pick then refuses further jumps over
such a rival, and the fence falls back to the round robin, behind every ready
rival. We did not trace this trial inside the engine, so this explanation is
inferred from the port and not confirmed. The trial at 6 cycles behind other
answers is of the same kind. The one at 6 cycles with its own pick (CU 2,
warp 0, with loads, accepted in cycle 8217 and acknowledged in cycle 8221) had
no other answer around it, and its cause was not found.

L1 hits across releases
~~~~~~~~~~~~~~~~~~~~~~~

``test_release_hits.py`` checks that a parked release leaves the rest of its
CU's L1 in place. The ports do not say whether a load hit, so we tell it in two
ways. The first is by data. Another CU rewrites a line that a CU holds in its
L1, and we wait for the acknowledgment, so from then on the L2 holds the new
bytes. A workgroup load of the holding CU that returns other bytes in every
sector it asked for can only have read its L1, and a load that went to the L2
returns the rewrite. The second is by latency. A load that goes to the L2
passes at least the tile's P0 and P1, two crossbar cycles each way (Crossbar,
Timing rules), the bank's P0 to P4, the tile's fill register and the CU port
register, so it answers 11 or more cycles after acceptance. A load answered
within 10 cycles must have hit. A hit that waits for a busy port takes
longer and counts as a miss, so the latency count is a lower bound.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_parked_release_keeps_hits``
     - Twelve rounds. Every CU fills 24 lines into its L1, and the next CU
       rewrites them. In four rounds a warp of each CU then sends a window
       store and a store-release or release atomic of any scope to a fifth
       line while the host holds its write responses, so the release stays
       parked. In four rounds the release has nothing to wait for, and four
       rounds have no release. Then every CU loads each of its 24 lines once,
       with random sector masks and a few loads of the release's line between
       them. Every load of the 24 lines must hit by data, no release may
       answer while the host holds the write response of its older store,
       and no load that read the L2 may answer within 10 cycles. The log
       shows the hits of each kind of round and the latency of hits and
       misses
   * - ``test_release_mix_hit_rate``
     - Every CU sends 1,500 requests over 16 shared lines from 16 warps: 55%
       workgroup loads, 20% one-sector stores and 25% one-sector
       store-releases of any scope. Then the same stream over 16 other lines
       with relaxed stores in place of the store-releases. The log shows the
       workgroup loads answered within 10 cycles in both. The scoreboard
       checks every value, and the test has no bound of its own

An earlier design cleared the whole L1 as a release parked. On it,
``test_parked_release_keeps_hits`` failed with 0 of 768 loads hitting in the
rounds with a release and 384 of 384 in the rounds without, and the shortest
latency of a load that read the L2 was 20 cycles. With the clear pass of the
release's own sectors it passes. The release mix went from 0.9% to 34.1% of
workgroup loads answered within 10 cycles, against 39.4% with relaxed stores
only (the L1 note, Parked releases, has the table).

System-scope tests
~~~~~~~~~~~~~~~~~~

``test_system.py`` runs the block with a 4 GiB window at 512 GiB
(``0x80_0000_0000``), programmed over APB after reset, and the host model
behind its latency stages. Window lines start with random bytes in host
memory. Every test also goes through the scoreboard, which judges CU loads and
host reads with the host memory rules of the reference model. Where the
specification's generation rules promise more than the model checks (see Host
memory), the test checks the data itself. Other traffic can keep the
environment's watchdog quiet while one request starves, so the tests' own
acquires and single loads fail when they stay unanswered for 3,000 cycles.

Two more litmus tests in ``test_litmus.py`` treat the host as a thread that
reads and writes host memory at once, in program order, with random delays.
In half of the instances the host's first read polls until it returns the
value of its round (for at most 1,000 cycles), because a write-through takes
a host round trip and one early read would nearly always see the old value.
Message passing runs from a CU to the host (forbidden 10 when the stores are
ordered, since a release waits for acknowledgments and a window store is
acknowledged only once the host holds it) and from the host to a CU (forbidden
10 only after a system-scope load-acquire of the flag, whose own read comes
before its generation advance). IRIW has two CU writers, a CU reader and the
host as the second reader. Write-throughs of different banks are not ordered,
so 1010 is forbidden only when both locations lie in one bank and the CU
reader's loads are ordered, and the log shows how often it occurs otherwise.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``test_litmus_system_mp``, ``test_litmus_system_iriw``
     - The litmus tests above, 14 and 7 variants, 220 rounds of eleven
       instances. Their window stores also go through the write-through
       check of ``test_system_write_through_order``
   * - ``test_system_mp_cu_to_host``
     - 24 warps each store data (4, 32 or 64 bytes), release it with a
       store-release, release fence or acq_rel fence (system scope in 60% of
       rounds) and store a flag, 100 rounds each. The host polls every flag in
       host memory at random intervals and must find data of at least the
       flag's round
   * - ``test_system_mp_host_to_cu``
     - The host writes data and then a flag in 16 places, 150 rounds each. A
       warp per place polls the flag with system-scope load-acquires, or with a
       system load and then a system acquire fence, and loads the data at a
       random scope. The data must be of at least the flag's round
   * - ``test_system_write_through_order``
     - Stores of every CU to eight shared window lines and four counters, each
       incremented by one warp. Every answered window store or atomic has one
       write-through with exactly its bytes, whose write response came before
       the store's response, and stores of one CU to one line are written
       through in acceptance order. The host never sees a counter go back, and
       at the end the L2 copies hold what host memory holds
   * - ``test_system_ack_after_write_response``
     - The host holds its write responses while every CU sends window stores,
       an atomic and a release fence. No window store, atomic or release may
       answer until the responses flow, six times
   * - ``test_system_one_warp_stores_held``
     - The host holds its write responses (its model taking every write
       meanwhile) while one warp sends 120 one-beat window stores over the
       four banks and then a release, three times with different CUs and
       release kinds. Once the port takes nothing more, none may have
       answered, and the warp must have at least 80 and at most 111 stores
       outstanding (the 108 the tile can count and the checker's three). The
       release must answer after the last store
   * - ``test_dr09_generation_refetch``
     - Design-review finding 9. Some sectors of a window line are cached in
       the L2 (and an L1), the host changes one byte, a warp acquires at
       system scope and loads the line in pieces. Every byte must match host
       memory, and ``GENERATION`` must have moved, 120 rounds
   * - ``test_dr07_scrub_priority``
     - Design-review finding 7. 120 warps spin on a CAS-acquire lock in one
       bank while three warps of another CU take turns at 50 system acquires,
       loading window lines of that bank between them. Every acquire and load
       answers within 3,000 cycles, ``GENERATION`` steps by one each time, and
       lock holders release and never overlap. Each CAS stores its own nonce,
       which keeps the old values of the hot word apart for the model's chain
       check
   * - ``test_system_acquire_refill_race``
     - Second-reading case R2. The host rewrites a window line that the L2
       holds at the current generation, and while one warp's system acquire
       runs, twenty other warps of its CU load the line at workgroup scope. The
       first warp's workgroup load after the acquire must return the host's
       data, 150 rounds
   * - ``test_generation_wrap_late_fill``
     - Second-reading case R3 and the requirements' corner case. A host fetch
       is held while 15 system acquires bring the counter to just below the
       generation it was allocated under, and two CUs keep the line's bank busy
       with DRAM traffic. The 16th advance must wait (``SCRUB_STATUS`` bit 8).
       The fill is let go and the host then changes the line. After the wrap
       a load of the line must fetch it again and return the new data, three
       rounds
   * - ``test_system_reset_mid_traffic``
     - Reset with window loads, stores, atomics and system acquires in
       flight (once with the write responses held), stores and loads valid in
       the first cycle after reset, ``GENERATION`` zero, then the window
       programmed again and loads after a system acquire matching host memory,
       three times

The test of a window change under traffic (``WIN_CTRL`` written to 0 while
warps poll host flags) belongs with the register and window tests.

Running
~~~~~~~

``make test`` runs the model self-tests and then

.. code-block:: sh

   python3 dv/cocotb/run_tests.py --build build/sim --jobs 8 [test ...]

The script builds the testbench once with Verilator (``--assert``,
``--x-assign unique``, ``--x-initial unique``) and runs every test of every
cocotb test module in ``dv/cocotb`` in its own simulator process with
``+verilator+rand+reset+2``, as many at once as ``--jobs`` allows. Test names
must be unique across the modules. It prints one line per test, the target
figures and a closing line ``N passed, N failed``. It exits with an error when
a test fails that is not a known failure, the build fails, no test ran or a
target test that ran recorded no figure. The log of each test is
``build/sim/tests/<test>/sim.log``.

The target table has a line for each of the requirements' four targets, with
the figure, its bound and PASS or MISS. A target whose test was not selected
reads ``not run in this selection``, and one whose test ran without recording
a figure reads ``unmeasured``.

.. list-table::
   :header-rows: 1

   * - Target
     - Test
     - Bound
   * - L2 hit bandwidth
     - ``test_target_hit_bandwidth``
     - At least 80% of 256 B a cycle
   * - Miss streaming
     - ``test_dr11_streaming_misses``
     - At least 85% R data-busy on the worse DRAM port
   * - Hot-address FP32 atomics
     - ``test_target_hot_atomics``
     - At least 0.9 atomics a cycle at one bank
   * - Release fence latency
     - ``test_target_fence_latency``
     - At most 4 cycles after the last older store acknowledgment

A test that is expected to fail for now is listed in
``dv/cocotb/known_failures.txt``, one line each with the test name, a tab and
the reason. A listed test still runs. When it fails, its line reads
``known failure`` with the reason, and when it passes, ``passed (listed as
known failure)``, which means the entry can go. Known failures are named on a
line of their own before the closing line and are not counted as failed there
or in the exit status. A listed test that never started (no results) still
counts as failed.

Reference model
---------------

The top-level testbench checks every compute-unit response against a
transaction-level model of the memory model in the Memory ordering section of
the Rillet-L2 interface specification. The scoreboard (``rl_scoreboard.py``)
matches responses to requests and checks the beats. The model
(``rl_model.py``) decides, byte by byte, which values a load or an atomic may
return. Neither one looks inside the design. Expected values come from the
requests, the initial memory and the cycles at which things were accepted and
answered.

The environment drives the scoreboard with five calls:

.. list-table::
   :header-rows: 1

   * - Call
     - When
   * - ``on_accept(cu, cycle, req)``
     - The last beat of a request is accepted
   * - ``on_beat(cu, cycle, beat)``
     - Any response beat is presented
   * - ``on_reset(cycle, read_memory)``
     - Reset is asserted
   * - ``expect_error(cu, warp, tag)``
     - A test knows that a request must fail
   * - ``final_check()``
     - End of test

The constructor takes ``scope_built`` and ``atomics_built``. While they are
false, every fence, every non-relaxed access and every atomic must answer with
an error, as the Errors section requires. ``read_error_lines`` is a set of line
addresses on which the test injects AXI read errors. A load or atomic to such a
line may fail, and a failed atomic has no effect.

What is checked
~~~~~~~~~~~~~~~

For every response the scoreboard checks that a request with the same CU, warp
and tag is outstanding, and that the beats follow the Responses section. A load
has one beat per half-line, in ascending order, with ``last`` on the final
one. A store, atomic or fence has one beat with ``last``, on half 0 or on the
atomic's half. An error response is one beat with ``err`` and ``last``. A
request that must fail has to fail, and nothing else may. At the end of a test,
every accepted request must have been answered once. The scoreboard also
checks that the CU models keep their contract: no tag is reused while it is
outstanding, and a warp sends nothing while an acquire or fence of that warp is
open.

The data of every requested sector of a load and the old value of every atomic
are checked against the per-byte rule of the Memory ordering section. We keep,
for every 32-byte sector, the writes of each CU in acceptance order. For a read
we collect the writes it must see, and every other write that is not known to
be older than one of them is allowed. A workgroup load is judged from the last
refresh point of the sector in its own CU, and a bypass load or atomic from its
own acceptance.

For example, say CU 0 stores ``0xAA`` to a byte and the store is acknowledged
at cycle 15. A workgroup load of CU 1 accepted at cycle 20 may still return the
old value, because nothing has refreshed that sector in CU 1. A device-scope
load of CU 1 accepted at cycle 20 must return ``0xAA``, and so must a
workgroup load of CU 1 issued after a device-scope load of CU 1 to the same
sector.

Atomic results are computed by the model, with softfloatpy for the FP32 and
FP16x2 adds. A read that may have returned the result of an atomic that has
not answered yet is parked until that atomic answers. For atomics to one
naturally aligned word, every old value must be the whole word of one write the
atomic may read (the initial value, a store or another atomic), and no write
may supply the old value of two atomics. At the end of a test, the atomics of a
word that no store touched must form one serial chain from the initial value,
with each atomic an edge from its old value to its result. A cycle of
exchanges that never reads the initial value fails this check.

A release is checked at the ports in two ways. A release fence, store-release
or release atomic must not answer before every older store and atomic of its
warp has answered. A read that can only have returned the value of a release
write must not answer before the writes older than that release have answered.
After a device- or system-scope acquire that read a release, the older writes
of that release are must-see writes for the later loads of the acquiring warp.

A release write is held in its tile while other warps of its CU pass it, so
only the younger must-see writes of its own warp are known to follow it. Every
such write hides it, also where a younger must-see write of another warp
already hides that one. A release atomic is itself a held reader: writes of
other warps of its CU accepted after it are candidates of its old value.

Reset ends an epoch. Outstanding requests are forgotten, a response for one of
them fails, and memory starts again from ``read_memory``. Initial values are
read the first time a sector is touched, so a live view of the DRAM model can
be passed.

Host memory
~~~~~~~~~~~

The host is a second agent with its own order. ``on_host_write(cycle, addr,
data)`` enters a host write that completed at that cycle, before the memory
changes, so that a sector seen for the first time keeps its old value.
``check_host_read(cycle, addr, data)`` checks bytes the host read. The host's
writes sit in the sector history like the writes of a fifth CU.

* A host read must see every host write before it and every window store or
  atomic acknowledged by then, since the acknowledgment comes after the write
  response. Anything not known to be older is allowed.
* A CU load or atomic must see a host write only when a system-scope acquire of
  its own warp responded before the load was accepted and was accepted after
  the host write completed. Before that, any older value remains allowed.
* A host write and a CU store follow each other in the usual way: one that
  was answered before the other was accepted is older. So after a system
  acquire, a host write that completed before a store was accepted is hidden
  by it, and racing ones are both allowed.

For example, the host writes ``0xAA`` at cycle 10. A device-scope load of warp
3 may return the old value at cycle 20. If warp 3 does a system acquire fence
accepted at cycle 11 and answered at cycle 15, its loads accepted from cycle
16 on must return ``0xAA`` or something newer. An acquire accepted at cycle 10
would not oblige it. Host bytes that only an unanswered atomic can explain are
counted but not checked.

Cost
~~~~

History is dropped when no present or future read can return it. This is
decided from the oldest bound that any CU, outstanding read or parked read
still has on the sector. A CU that never refreshes a sector keeps that bound
at reset, so its workgroup loads may return anything written since then. For
such loads we summarise the writes of other CUs above the bound as a set of
values per byte, because every one of them is allowed. A parked read waits on
the atomics it depends on and is rechecked only when the last of them answers.

What the model allows
~~~~~~~~~~~~~~~~~~~~~

The model accepts some behaviour that the specification forbids. A failure
that only shows in these cases is not caught:

* Every byte is judged alone. A bypass load reads the L2 at one point, but the
  model accepts bytes of one load that come from different points.
* Loads are not checked against each other. Two later loads may disagree on
  which of two concurrent stores was performed last.
* The ordering of one CU's requests to one line is used only between writes
  to the same byte and for the reader's own CU, not through writes to other
  bytes of the line.
* Workgroup loads may return any value since the last refresh point. The model
  does not track which sectors an L1 actually holds.
* The single-use check on atomics is made only on words that were written
  whole, and the serial-chain check only on words that only atomics wrote.
  Neither uses the order of acceptance and response between atomics, which is
  left to the per-byte rule.
* The release checks apply only when the value read identifies the release
  write. Older loads of a release are not checked, because when a bank takes
  a load cannot be seen at the ports.

* A CU load without a system-scope acquire of its warp may return any value
  host memory held since the history began, because the model does not track
  which generation the L2 holds.
* After a system-scope acquire, host writes are judged from the acquire's
  acceptance, as the specification states. The generation advance comes after
  the acquire's own access, which lets message passing from the host promise
  more, so those tests check the data themselves.

The model does not cover the DRAM and host ports or the registers. The
environment checks the ports as described under Environment.

Readings of the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Where the specification leaves a choice, the model takes these readings:

* A store refreshes only the sectors in which it writes at least one byte.
  A sector in its mask with a zero byte mask is not a refresh point.
* A workgroup load must see a store of its own CU to the same line that was
  accepted before it, even when the store has not been performed yet, as the
  table in Where requests meet states.
* A store-release is ordered with the other requests of its CU to the same
  line by acceptance, like any store.
* The ``half`` of an error beat is not checked.

Self-tests
~~~~~~~~~~

``dv/cocotb/test_model_unit.py`` runs the model and scoreboard on hand-made
traces, without a simulator. Each case has a legal trace that must pass and,
where it applies, an illegal one that must fail. Random legal traces come from
a small behavioural system of four write-through L1s over one L2 that follows
the ordering rules. The same system with one of three faults injected must
fail.

.. list-table::
   :header-rows: 1

   * - Group
     - Cases
   * - Stale reads
     - Workgroup load of another CU's store, bypass load, refresh by a bypass
       load and by a device-scope acquire, a long stale history
   * - Own stores
     - Load after store, load before store, store of another CU in between
   * - Two writers
     - Concurrent and ordered stores of two CUs, an acknowledged store and a
       later bypass load
   * - Responses
     - Missing and duplicate responses, wrong beat count, half and ``last``,
       interleaved responses
   * - Atomics
     - Old value used twice, repeated values, a cycle, a torn old value, FP32
       and FP16x2 NaNs, CAS, a read parked on an atomic, a 200-atomic FP32
       chain
   * - Errors
     - Every malformed case, units not built, declared and read errors
   * - Release and acquire
     - Message passing, a release seen before its older store was
       acknowledged, a release fence answering early, a held release atomic
       that may not read a release hidden by a younger write of its warp
   * - Host memory
     - A host write before and after a system acquire of the loading warp, an
       acquire accepted with the write, another warp's acquire, host writes
       and CU stores in order and racing, host reads of acknowledged stores
       and atomics, reset
   * - Other
     - CU contract, reset, allowed-value queries
   * - Random
     - Three legal runs of 1,500 cycles, one with a reset in mid-traffic, a
       relaxed run, and three faults that must be caught (stale L1 fill,
       reordered line, early release)
   * - Random with the host
     - The behavioural system with every line in the window: write-through
       to host memory, random host reads and writes, and a generation that
       system acquires advance after their own access, so that the next
       access to an older line refetches it. Two legal runs, one with a
       reset, and a run whose acquires never advance the generation, which
       must be caught

Run them from the repository root with
``python3 -m pytest -q dv/cocotb/test_model_unit.py``.

Unit testbenches
----------------

Every unit has its own cocotb testbench on Verilator, in a folder of
``dv/unit`` with its wrapper, its test modules and a short ``run.py`` that
names the sources, the top module and the test modules. They all go through
one runner, ``dv/unit/runner.py``. It builds with ``--assert``, ``--x-assign
unique`` and ``--x-initial unique``, runs with ``+verilator+rand+reset+2`` and
counts the test cases of the cocotb results file. It prints ``<unit>: N
passed, N failed`` and fails when a test failed, when no test ran or when the
simulator left no results. ``make test-units`` runs every unit, and one unit
runs with

.. code-block:: sh

   python3 dv/unit/<unit>/run.py --build <folder> [--test <name>] [--seed <n>]

.. list-table::
   :header-rows: 1

   * - Unit
     - Top
     - Tests
   * - ``common``
     - ``rl_arb_rr_age`` (four inputs, age limit 16)
     - 3
   * - ``xbar``
     - ``rl_xbar``
     - 5
   * - ``l1``
     - ``tb_l1`` (``test_l1`` and ``test_scope``)
     - 19
   * - ``l2``
     - ``tb_l2_bank``
     - 21
   * - ``l2_mshr``
     - ``tb_l2_mshr``
     - 8
   * - ``atom``
     - ``rl_l2_atom``
     - 8
   * - ``csr``
     - ``tb_csr``
     - 15

Planted faults
--------------

The planted faults of ``dv/mutants`` check that the unit tests catch real
bugs. Each row of its table is one RTL line drawn at random (seed ``rillet``)
with a one-token fault, such as ``==`` turned into ``!=`` or a reset value of
zero turned into ones, and the test that must catch it. The table was written
before any run, and half of the rows are on control lines. ``make mutants``
plants each row in a copy of its file and runs its test on a build of the
row's testbench that takes the copy in place of the file. A row is killed
only when the test fails on a check or on the testbench's cycle watchdog. A
build error or a wall-clock time-out is no kill.

The table has 38 rows: 29 from the first draw over the common blocks, the
crossbar, the L1 tile and the L2 bank and MSHR files, eight more over the
scope engine (three), the atomic ALU (three) and the register block (two),
and one over the system-scope unit. Rows 30 and 39 left the table with their
lines. Of these, 34 are killed, two are waived (19 and 20) and two are proved
equivalent to the design (33 and 35, by ``dv/mutants/prove.py`` with eqy or
the Yosys equivalence passes). The table allows at most two waivers. The
reasons and the proofs are in the folder's README.

Register and host window tests
------------------------------

``test_registers.py`` and ``test_window.py`` check the register block, the
error capture, the counters and the host window at the top, from the
Registers and Host port and system scope sections of the interface
specification. Their expected values come from those sections and from our
own port monitor, never from the design.

Port monitor
~~~~~~~~~~~~

A monitor in ``test_registers.py`` numbers the rising edges and samples at
each one the APB port, ``o_irq`` and every event a counter counts: response
beats per CU port, and R and W handshakes per DRAM port at the block side of
the latency stages. It keeps a running total of each, so the events between
any two edges are known exactly. An APB transfer is recorded with its setup
edge, the edge that ends it, its access cycles, PSLVERR and PRDATA. The
monitor checks that PRDATA is zero on every write and every refused access,
and each access helper checks PSLVERR against the register map and that the
access took one access cycle (a ``WIN_CTRL`` write two or more).

The counter rules then become edge arithmetic. For example, after a
``CLEAR`` that ends at edge C and a ``FREEZE`` that ends at edge F, a counter
must read the events at edges C+1 to F-1, and a live read whose setup cycle
ends at edge S includes the events up to edge S-2. Moving either bound by one
edge makes the test fail, which we tried once to be sure the check is exact.

Window tests
~~~~~~~~~~~~

The reference model knows only DRAM, so the window tests keep requests to
their window lines away from the scoreboard and check those responses
themselves, from the host and DRAM images they wrote. Requests to other lines
still go through the scoreboard. A host monitor records every host read and
write with its edge and checks that each names a line of the window in force
when it was issued, that no host read or write is outstanding when a
``WIN_CTRL`` write ends, and that the host port stays quiet once the window
is off. Host errors are injected in the host model. A read error answers
every beat of a line with SLVERR. A write error answers with SLVERR and
leaves host memory unchanged, so only the L2 holds the written bytes.
``WIN_CTRL`` writes run under a watchdog of 3,000 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``test_register_map``
     - The software header against the register map, reset values, PSLVERR
       with zero PRDATA on every unmapped word address and on the three
       unaligned addresses beside every register, refused writes to
       read-only registers, 300 random byte-strobed writes to the window and
       interrupt-enable registers with the reserved bits, ``CNT_CTRL`` and
       ``ERR_STATUS`` writes with nothing logged
   * - ``test_window_registers``
     - Six rounds of enabling and disabling the window beside DRAM traffic.
       Both writes are held for at least two access cycles, base and limit
       writes are refused while enabled, and a ``WIN_CTRL`` write without
       PSTRB bit 0 changes nothing and is not held
   * - ``test_error_capture``
     - A malformed request above 4 GiB, then a DRAM read error. The first
       capture is kept until the last bit is cleared, then reads 0. A DRAM
       read error and a write-back error captured alone with their line
       addresses, and malformed requests at all four tiles in one cycle,
       where tile 0 is captured
   * - ``test_error_irq``
     - ``o_irq`` changes exactly one cycle after an ``IRQ_ENABLE`` write and
       an ``ERR_STATUS`` clear, stays low without a matching enable bit, and
       is high one cycle after a status read shows a new error
   * - ``test_counters_random``
     - 2,500 random requests between a ``CLEAR`` and a ``FREEZE`` written
       while idle, with every counter exact, including the atomics per bank.
       Then 2,500 requests without atomics, with a live read of each counter,
       a ``CLEAR``, a ``FREEZE`` and a release all in mid-traffic, and
       ``CLEAR`` with ``FREEZE`` together
   * - ``test_counter_coherent_read``
     - High words return the shadow taken with the last low read, and two
       reads of ``CYCLES`` differ by the cycles between their setup cycles
   * - ``test_cycles_after_reset``
     - ``CYCLES`` read twelve times after each of three resets, the first
       read in cycle 0 or 1 and the others 0 to 200 cycles apart. Each read
       must return exactly one less than the edges that sampled reset
       released before its setup cycle
   * - ``test_release_wait_freeze``
     - A release fence behind a window store whose write response the host
       holds for 150 cycles sets ``RELEASE_WAIT_MAX``. With ``FREEZE`` set, a
       fence and a store-release that wait about 400 cycles leave it
       unchanged, and it is still unchanged once ``FREEZE`` is cleared. A
       release that then waits about 280 cycles sets it again
   * - ``test_dr10_window_move``
     - Design-review finding 10, both ways. A window line with a
       write-through is left behind by a move of the window: a load must
       return DRAM data, and a partial store written back by eviction must
       put only DRAM data and the store into DRAM. A dirty DRAM line is then
       covered by the window: a load must return host data, the dirty bytes
       must reach DRAM and not the host, and a later store must reach the
       host and not DRAM
   * - ``test_window_disable_under_traffic``
     - Design-review case R6. Three CUs poll 16 window lines with
       system-scope acquire loads and store to them while the window is
       switched off and on six times. Every ``WIN_CTRL`` write ends under the
       watchdog, no request is lost or answered with ``err``, and every
       loaded byte is one that the host, the DRAM or a store held
   * - ``test_window_host_errors``
     - A host read error answers four loads of any scope and an atomic with
       one error beat each and logs ``HOST_READ`` with the line address. A
       write error on a store's and on an atomic's write-through sets
       ``err`` in its response and logs ``HOST_WRITE``, and the L2 keeps the
       written bytes
   * - ``test_generation_advance``
     - 40 system-scope acquires of every kind, one at a time, each advancing
       ``GENERATION`` by one modulo 16, with requests that must not advance
       it in between. Then 120 overlapping acquires. ``SCRUB_STATUS``, read
       throughout, must show a sweep, because values were reused

What these tests do not check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some rules cannot be seen at the ports, or only loosely:

* When a unit reports an error is not visible, so the status is read a few
  cycles after the error response. An error reported in the cycle of a clear,
  and the capture order between tiles, banks and the system-scope unit when
  they report in one cycle, are not checked. Only the order among tiles is.
* Counts stay far below 2^32, so every high word reads 0 and the wrap case of
  the coherent read is never reached.
* The specification measures a release wait inside the scope engine. We
  check that ``RELEASE_WAIT_MAX`` lies between the longest wait of a release
  for its warp's older acknowledgments, less 8 cycles for the path into the
  engine, and the longest time from acceptance to response of any release.
  The same bounds judge the waits of ``test_release_wait_freeze``, so a
  frozen wait is told apart only because it is longer than every wait taken.
* ``SCRUB_STATUS`` bit 8 and a sweep's length are only logged.

Formal proofs
-------------

``make formal`` runs SymbiYosys proofs of ten units at small sizes. Each
proof is one task of a ``.sby`` file in ``dv/formal``, and each unit has a
small harness module that instantiates it, assumes its input protocol and
states the properties as immediate assertions. Yosys takes only immediate
assertions or a clocked ``assert property`` of one expression, so the RTL is
read with ``SYNTHESIS`` defined and its own concurrent assertions stay with
the Verilator testbenches. Every harness asserts reset in its first cycle,
and every unit has a cover task that shows the assumptions still reach the
interesting cases.

``dv/formal/run.py`` runs the proofs four at a time (``FORMAL_JOBS``), prints
one line a proof with its kind and wall-clock time, and ends with ``formal: N
passed, N failed``. A proof counts only when SymbiYosys reports PASS. A failed
assertion, an error, an induction that does not close, an unreached cover or
a time-out (1,800 s a proof, ``FORMAL_TIMEOUT``) fails the target. The target is not part of
``make ci``. One proof runs with

.. code-block:: sh

   python3 dv/formal/run.py --build <folder> --only <proof>

.. list-table:: Proofs, with the wall-clock times of one run of the target
   :header-rows: 1

   * - Proof
     - Unit and size
     - Engine
     - Kind
     - Time (s)
   * - ``fifo_depth3``, ``fifo_depth4``
     - ``rl_fifo``, ``WIDTH`` 2, ``DEPTH`` 3 and 4
     - abc pdr
     - unbounded
     - 1.1 and 2.2
   * - ``arb_age3``, ``arb_age16``
     - ``rl_arb_rr_age``, ``N`` 4, ``AGE_LIMIT`` 3 and 16
     - abc pdr
     - unbounded
     - 1.6 and 3.6
   * - ``sys_gen_safety``
     - ``rl_sys_gen`` as built (``GEN_LATENCY`` 4, ``GEN_SETTLE`` 8, 16
       values, four tiles and banks)
     - smtbmc yices
     - unbounded (k-induction, depth 6)
     - 1.6
   * - ``sys_gen_safety_small``
     - ``rl_sys_gen``, ``GEN_LATENCY`` 1, ``GEN_SETTLE`` 2
     - smtbmc yices
     - unbounded (k-induction, depth 6)
     - 1.7
   * - ``sys_gen_progress_small``
     - ``rl_sys_gen``, ``GEN_LATENCY`` 1, ``GEN_SETTLE`` 2
     - abc bmc3
     - bounded, depth 64
     - 80
   * - ``xbar_req_bank``
     - ``rl_xbar_req_bank`` as built (four sources, queues of four)
     - abc pdr
     - unbounded
     - 34
   * - ``l2_wt``
     - ``rl_l2_wt`` as built (eight entries, two lines)
     - smtbmc yices
     - unbounded (k-induction, depth 8)
     - 4.9
   * - ``scope_safety``
     - ``rl_scope`` at ``RL_FORMAL`` (two warps, four L1 MSHRs), safety
       properties
     - abc pdr
     - unbounded
     - 52
   * - ``scope_bound``
     - ``rl_scope`` at ``RL_FORMAL``, bound of 11 cycles, ``STALL`` 1
     - abc bmc3
     - bounded, depth 32
     - 104
   * - ``scope_fair``
     - ``rl_scope`` at ``RL_FORMAL`` with three warps (``RL_FORMAL_FAIR``),
       fairness of its picks
     - abc pdr
     - unbounded
     - 81
   * - ``l2_pipe_replay``
     - ``rl_l2_pipe_replay`` at ``RL_FORMAL`` widths, ``DEPTH`` 4
     - smtbmc yices
     - unbounded (k-induction, depth 4)
     - 12
   * - ``xbar_rsp_port_small``
     - ``rl_xbar_rsp_port``, ``DEPTH`` 3, ``AGE_LIMIT`` 3
     - abc pdr
     - unbounded
     - 104
   * - ``l1_mshr``
     - ``rl_l1_mshr`` with ``rl_l1_fill``, ``RL_FORMAL`` sizes (four MSHRs,
       two merge slots, four sets)
     - abc pdr
     - unbounded
     - 167
   * - ``l2_mshr``
     - ``rl_l2_mshr`` with its entry table, read side, fill storage and
       write-back buffer, ``RL_FORMAL`` sizes (four MSHRs, two write-back
       entries, four sets)
     - abc pdr
     - unbounded
     - 74
   * - ``l2_mshr_bursts``
     - as ``l2_mshr``, with the burst and read ID properties
     - abc bmc3
     - bounded, depth 13
     - 151
   * - ``l1_mshr_cover``, ``l2_mshr_cover``
     - as above
     - smtbmc yices
     - depth 24 and 24
     - 5.5 and 26
   * - Cover tasks (``fifo_cover``, ``arb_cover``, ``sys_gen_cover_small``,
       ``xbar_req_bank_cover``, ``l2_wt_cover``, ``scope_cover``,
       ``l2_pipe_replay_cover``, ``xbar_rsp_port_cover``)
     - as above
     - smtbmc yices
     - depth 12, 24, 50, 16, 48, 16, 24 and 16
     - 0.9, 1.2, 86, 11, 95, 5.9, 4.8 and 3.3

The times of every proof but the MSHR proofs are from one run of the target
with two jobs (``FORMAL_JOBS=2``), before the MSHR proofs joined it, on a
shared machine with eight cores and a load average of about 9. That run took
5 minutes 6 seconds of wall-clock time, and earlier runs at a load average of
about 25 took up to three times as long per proof. The five MSHR tasks, run
alone two at a time, took 225 s on the same machine at a load average of
about 10. With every proof in, the whole target took 7 minutes 16 seconds
with two jobs.

``dv/formal/equiv.py`` proves a unit of the working tree equivalent to the
same unit at an earlier revision, reading both flattened with the RAM wrappers
as black boxes and proving every output and every register paired by name with
the Yosys passes ``equiv_make`` and ``equiv_simple``. In this way we proved
that moving logic into ``rl_l1_xreq``, ``rl_l1_data`` and
``rl_l2_pipe_stage`` left ``rl_l1_core`` (product sizes, 3.5 minutes) and
``rl_l2_bank`` (``RL_LAYOUT`` sizes, 16 minutes) unchanged.

FIFO
~~~~

The harness runs a reference queue beside ``rl_fifo`` that shifts on every
pop. In every cycle the count, ``o_empty``, ``o_full`` and the head must match
it, so no entry is lost, duplicated or reordered. The inputs never push into a
full FIFO unless it pops in the same cycle and never pop an empty one. Depth 3
checks the pointer wrap of a depth that is not a power of two. The cover task
reaches a full FIFO, a push and pop while full, and a refill after a wrap. A
wrapping pointer planted in a copy fails the proof.

Arbiter
~~~~~~~

The grant is one-hot or zero, only to requesters, present whenever there is a
request, and ``o_grant_idx`` names it. For progress we assume that a request
is held until it is granted in a cycle with ``i_advance``, and that
``i_advance`` comes at most one cycle late while a grant is offered. A held
request then waits at most 8 cycles before its advance with ``AGE_LIMIT`` 3
and at most 7 with ``AGE_LIMIT`` 16. Both bounds are tight, because the
proof with one cycle less fails. When every grant is taken at once the bound
is 3 cycles (``N`` - 1). The bound does not hold for a requester that drops
its request before the grant, as a crossbar source does when its room falls.

Generation counter
~~~~~~~~~~~~~~~~~~

The harness keeps its own reuse bookkeeping for one value that the solver
picks and keeps for the run, so every value is covered. After reset every
value but 0 is free. A value becomes free again when a sweep has ended in all
four banks whose ``o_sweep_start`` pulse came after the last cycle the value
was current, in a cycle where no bank held it, and no bank has held it since
that pulse. The proved properties are:

* G only moves to G+1, and only to a free value.
* A sweep starts only when every bank has ended the previous one.
* A done goes only to a tile whose request is high, once per request, and
  exactly ``GEN_LATENCY`` + 1 cycles after the first cycle that shows the G of
  a move made while the request was pending.
* With the progress bounds below, no request waits more than 16 cycles for
  its done.

The environment holds each request until its done and drops it in the next
cycle, pulses a bank's sweep done only while that bank sweeps, and raises a
held bit for value g no later than ``GEN_SETTLE`` cycles after the last cycle
in which ``o_gen`` showed g. The other held bits are free. One cycle later is
too late. With that lag, BMC at the small setting finds a 47-cycle trace in
which G moves to a value that is not free, so this is a timing rule the banks
must keep. The induction needs invariants on the unit's own registers
(retired, clean and covered bits of the watched value, the settle and delay
counters, the sweep and batch state). The harness states them as assertions
on hierarchical references, so they are proved too.

The progress proof adds two bounds: every bank ends a sweep within 4 cycles,
and no bank holds a value later than 40 cycles after it was last current. It
is bounded. In the first 64 cycles after reset, which include a wrap of G and
advances that wait for a value to become free, no request waits more than 16
cycles. A bound one cycle lower fails. The cover task reaches a value freed by
a sweep, a done shared by two tiles and a blocked advance.

Eight faults planted in a copy of ``rl_sys_gen`` were each run once by BMC to
depth 90 without the helper invariants, and each failed one of the
properties above: settle time ignored, held bits ignored, unclean values
covered, no answer delay, the done cycle taken as a request, a sweep ended by
one bank, the free check left out and a settle count one short.

Crossbar request side
~~~~~~~~~~~~~~~~~~~~~

The beats of one source, picked by the solver, carry a running number modulo
8 in their low data bits. ``rl_xbar_req_bank`` must hand them to the bank in
that order, which rules out loss, duplication and reordering within a source,
and it never holds more than five of them (queue and output register). Beats
of the other sources have free contents, so a beat of another source labelled
with the watched source fails the order check for some data. Sources push only
while ready, and a first beat is followed by the last beat of its request.
Room and the bank's ready are free. Popping the arbiter's choice while the
lock is held, planted in a copy, fails the proof.

Write-through unit
~~~~~~~~~~~~~~~~~~

Every push to ``rl_l2_wt`` carries a running number modulo 16 in the low bits
of its line address and of its response's old value. The AWs must leave in
that order, an acknowledgment is offered exactly while a B has returned that
has not been acknowledged, the acknowledgments carry the responses in push
order, and each carries the error of its own B. At most eight writes are
inside. The environment pushes only while ``o_free`` is non-zero, returns a B
only for a burst whose last W beat has gone, takes an acknowledgment only
while one is offered, and gives the Bs an error pattern that alternates with
their number from a start the solver picks. The AW, W and B readies and
valids are otherwise free. As for the generation counter, the induction needs
invariants on the unit's pointers, counts and queued entries, stated on
hierarchical references. Acknowledgments offered before their B, planted in a
copy, fail the order and error checks, and an AW register that never loads
from the push fails the invariants. The cover task reaches all eight entries
in use and the ninth acknowledgment, which reuses an entry.

Scope engine
~~~~~~~~~~~~

The scope engine is proved at the ``RL_FORMAL`` sizes (two warps, four L1
MSHRs), where the releases, fences and parked accesses of both warps compete
for the port, the fence slot and the parking sequencer. The harness counts
every store and atomic whose last beat the engine hands to the pipeline, with
the warp and epoch the engine gives it, and every acknowledgment on the CU
port. When a release of a warp is accepted, every store of that warp still in
flight becomes older than it, and every later one is younger. The solver
decides for each acknowledgment whether it belongs to an older or a younger
store of its warp and epoch. A younger store that wrongly shared the
release's epoch could therefore be acknowledged first, and the release would
then complete too early. The proved properties are:

* A release fence answers on the slot, and a parked store-release or release
  atomic is offered to the pipeline, only when no older store or atomic of its
  warp is unacknowledged.
* Every acknowledgment counter equals the number of stores and atomics of its
  warp and epoch in flight, so it neither overflows nor underflows as long as
  at most 255 of them are in flight. The engine does not limit them itself,
  but the queues and entries of the block hold at most 108 of one warp (scope
  engine note, Store acknowledgments and epochs).
* A warp has at most one release pending.
* Once a release may go, it completes within 11 cycles, whatever younger
  stores and acknowledgments arrive meanwhile. A release may go when its
  older stores are acknowledged and, for a fence, its warp's load records are
  clear and nothing of its warp is in P1, the park register or the event
  register, or, for a parked access, its snapshot is clear (the conditions of
  the Fences and Parked releases sections of the scope engine note). BMC
  checks this property to depth 32 only.

The environment gives requests as the checker does (known opcodes, scopes and
semantics, atomics in one sector, a two-half store's second beat in the cycle
after its first, every beat held until taken, except that a fence may be
offered in front of a waiting beat that is not the second beat of a store,
as the checker's fence register does). A warp stays silent while its
fence or acquire is outstanding (also while its answer waits in the slot),
acknowledgments come only for stores in flight, the generation advance is
done only while requested, and a held response beat is not taken. The CU
port refuses the slot only after it took slot beats in the two cycles
before, as ``rl_l1_rsp`` does, and a fence completes when the slot takes its
answer. The pipeline's ready is at most one cycle late
(``STALL`` 1), and the pipeline takes no store while 255 of its warp and
epoch are in flight. Once a fence may go, no further P1, park register or
load event of its warp appears, because the warp is blocked. Load events,
grants and response beats are otherwise free. System-scope acq_rel fences are
left out of the bound, because they also wait for the generation advance.

The safety proof needs invariants that tie the engine's epochs to the
reference counts: younger stores count in the current epoch and older ones in
the other, and a pending fence or parked access waits on the epoch it flipped
away from. With a bound of 10, BMC found an 11-cycle wait: both warps have a
parked two-beat store-release ready while a store passes through, warp 0
issues first, and the pipeline is late on every beat. That was measured
before the round-robin picks and the slot that can refuse a fence answer,
and was not repeated since; the proof at 11 passes with both. PDR did not finish the
bound within 15 minutes. The cover task reaches a release fence and a parked
release that each waited for an older acknowledgment, the parked one with
younger stores of its warp in flight, and an express pick of a fence other
than the one the round robin would have answered (step 4). A fence that waits on the counter of
its new epoch instead of its old one, planted in a copy, fails the first
property after eight cycles.

Two warps cannot show whether the engine's picks are fair, because a warp
that was just served cannot be ready again in the next cycle, so the other
warp always gets its turn. The fairness task therefore builds the engine with
three warps (``RL_FORMAL_FAIR``) under the same environment and counts, for
every warp, how often another warp is served while it waits: while its fence
is ready, while its parked access is ready, and while its fence waits for the
generation advance. PDR proves that none of these counts reaches three. For
parked accesses and advances every other warp is therefore served at most
once ahead of a waiting warp. For fences the express pick can put one warp
ahead twice, but no more than two answers in all, which is the bound the
engine keeps for ``N_WARP`` warps (scope engine note, Fences). With the
budget check of the express pick removed in a copy, PDR finds the fence
count reaching three at step 35. It also
counts the advances for held response beats that start while a fence waits
for the advance, and proves that there are at most three, one ahead of each
fence advance including the fence's own. At three
warps the parking register file is past the flop limit of ``rl_ram_1r1w``, so
the task reads a model of the register-file macro with the eight rows it
uses, which asserts that no other row is addressed. With the fixed-priority
pick of the earlier engine planted in a copy, one pick at a time, BMC finds
that pick's count reaching three in 6 cycles for fences, 10 for parked
accesses and 8 for generation advances.

Replay queue
~~~~~~~~~~~~

The harness runs ``rl_l2_pipe_replay`` with the ``RL_FORMAL`` widths and four
entries, two fewer than the ``RL_FORMAL`` queue, inside a small model of P0 to
P3. Each cycle P0 takes the pick or issues a new request, and each pass
reaches P3 three cycles later, where a released entry completes or replays
and a new request may go to the queue. A reference keeps, per entry, whether
it is in use and in flight, its line address and tag, and which entries
arrived before it. The proved properties are:

* The free count matches the entries in use, and a new entry never lands on
  one in use.
* A pick names an entry in use that is not in flight, with the line address
  and tag it arrived with, so no entry is lost, duplicated or changed.
* Every outcome at P3 is for an entry in flight.
* Entries of one line are released in arrival order. An entry is released
  when no older entry of its line is left, or as a follower while every older
  entry of its line is in flight and one of them is the pass in P1.

P0 takes only an offered pick and issues a new request only while the queue
has room for it and the new requests ahead of it. A follower completes only
in the cycle after its predecessor completed, because P2 sends it back when
its predecessor replays. Wake-ups, credits, busy slots and the outcome of
every pass are otherwise free. The k-induction needs invariants on the
queue's own state, stated on hierarchical references: entries match the
reference, arrival order is a strict order, each line's entries form one
chain in that order with the youngest as its tail, and the passes in P1 to P3
are exactly the entries in flight, a follower one stage behind its
predecessor. Note that a follower can be released while two or more older
entries of its line are still in flight, because a chain of same-word
atomics drains at one a cycle (see the Replay queue section of the L2
bank pipeline note). The cover task reaches a full queue, a replay
with an older entry left, a follower and an entry used again. A chain lookup
that ignores the tail flag, planted in a copy, fails the release order by
BMC after seven cycles.

Crossbar response port
~~~~~~~~~~~~~~~~~~~~~~

A bank pushes a beat into ``rl_xbar_rsp_port`` only with a credit, and the
tile's ready is free. Every beat carries its bank and a running number of
that bank in its low data bits, and the solver follows one of them. The
proof counts only the cycles in which the tile does not stall the port (no
beat offered, or the beat taken), so it holds however long the tile stalls.
Its properties are:

* While a queue holds beats, at most ``PASS`` beats of other queues are
  loaded before it is popped, with ``PASS`` = ``AGE_LIMIT`` + 2.
* The followed beat leaves unchanged within (``PASS`` + 1) x ``DEPTH`` + 1
  such cycles of its push.

The proof runs with queues of three (``DEPTH`` 3) and an age limit of three,
where ``PASS`` is 5 and the bound 19 cycles. ``PASS`` 4 fails, so the first
property is tight there. The bound follows from it and is not known to be
tight. At the ``RL_FORMAL`` depth of two with the built age limit of 16, PDR
gave no result within seven minutes, so the built age limit is not proved. The
assertion in the module uses the same formula, which gives 18 at the built
age limit. The cover task reaches a beat pushed behind a full queue and
leaving after other queues went first, and a queue passed over twice. A
port that never pops bank 0's queue, planted in a copy, fails the proof.

L1 MSHR file and fill stage
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness connects ``rl_l1_mshr`` and ``rl_l1_fill`` as the tile does and
plays the rest of the pipeline. P1 fires at most one allocation, merge or
invalidating access a cycle and only while it holds no replay. A replay is
taken only as P1 empties, and the replay that carries an entry's last load
retires the entry when it leaves P1, after any number of cycles. An
allocation obeys the tile's rules: a free entry, no merge possible, no full
usable entry, the way of the line's chain or else an unreserved way, and no
second blocked entry. Addresses, sectors, warps and flashes are otherwise
free. The crossbar answers every fetch with one beat per half in any order,
marks the last, may end a fetch early with an error beat, and holds a beat
until it is taken.

The harness keeps its own shadow of every entry (line, way, the sectors
invalidated by a flash or by an invalidating access to the line since
allocation, and how many loads were placed and answered). The proved
properties are:

* No fill makes a sector valid that was invalidated after its entry was
  allocated. A flash or an invalidating access in the same cycle as the fill
  write counts as clearing the sector, because the tile applies it after the
  fill.
* A fill writes only an allocated entry, into the set and way of its line.
* A replay is taken only for an entry with loads left to answer, only after
  every beat of its fetch has been written, and names the entry's line and
  way. An entry retires only once all of its loads have been answered, and
  no entry takes more loads than it has merge slots.
* One load, picked by the solver among all allocations and merges, carries
  a tag no other load has. It is answered at most once, from its own entry,
  with its warp, line and sectors, and its entry never retires before it has
  been answered.

Invariants that tie the shadow counts to the entries' counts and replay
slot are stated on hierarchical references, so they are proved as well. The
cover task reaches a fill of a stale sector, a fill drained from the holding
buffer, the answer of a load merged into a full entry, every entry full with
both merge slots used, the retirement of an entry that unblocks the next one
on its line, and an early error beat. Each of four faults planted in copies
and run once by BMC (abc bmc3, depth 20) failed the proof: a fill that
ignores the stale bits, an allocation that ignores a flash in the same cycle,
a store invalidation that skips sector 0, and a replay that stops one load
early.

The concurrent assertions ``a_fill_fresh``, ``a_merge_placed``,
``a_answer_once`` and ``a_retire_answered`` at the end of ``rl_l1_mshr`` and
``a_install_fresh`` at the end of ``rl_l1_fill`` state the same properties in
every Verilator build. ``rl_l1_mshr`` keeps the shadow for them under
``ifndef SYNTHESIS``: the sectors invalidated since allocation, and the loads
placed in each entry with a replayed bit each. A replay must match a placed
load that has not been replayed, and a retiring entry must have none left.

L2 MSHR file
~~~~~~~~~~~~

The harness drives ``rl_l2_mshr`` through its ports only, so it does not
depend on how the file is divided into modules. It plays the bank pipeline,
a DRAM port and the host port. The pipeline allocates only when an entry is
free (and a write-back entry, for a dirty victim), never for a line that a
live MSHR holds, merges only into the entry that its lookup reports as
accepting merges, sends a victim line only to an entry reserved in an
earlier cycle, and reports a fill done only for a fill it has taken. The
ports answer only bursts in flight, the bursts of one ID in order and with
RLAST on the last beat, may interleave IDs, hold a host beat until it is
taken, and send a B only for a write whose last W beat has gone. Line
addresses are drawn from eight lines (two sets of four tags), because the
unit only compares them. Readies, sectors, errors and reset are otherwise
free.

The harness keeps a shadow of every MSHR (alive from allocation to its fill
done, line, way, window, generation, the sectors asked for, and whether its
fill was taken), of the bursts in flight on every read ID, and of every
write-back entry. The checked properties are:

* An allocation takes an entry that is not alive, and an entry is offered
  for allocation whenever one is not alive. The lookup hits exactly the line
  of a live entry.
* Every fill is the first of its entry and carries the entry's line, way,
  window, generation and at least the sectors asked for by its allocation
  and merges.
* A write-back entry is reserved only when free and offered whenever one is
  free. Its AW carries its own ID and line once its victim has arrived, W
  beats follow accepted AWs, and its release comes exactly once, in the
  cycle after its B. The entry itself is free again from the B on.

These are proved unbounded by ``l2_mshr``. The burst properties are checked
by ``l2_mshr_bursts``:

* An allocation takes an entry whose read ID has no burst in flight, and
  every fill comes only after every burst of its entry has returned.
* Every DRAM or host read carries the ID of its own entry and this bank, for
  a live entry without a fill, on the right port and for the entry's line,
  with at most two bursts open on the ID.

The second task checks all of the properties above and is bounded: none of
them fails in the first 13 cycles after reset. The cover task shows that 13 cycles reach an entry used
a second time after its fill and done, two bursts open on one ID, a host
fill, a merge after the first burst has left, every MSHR and write-back
entry in use, and a write-back entry reserved again in the cycle of its
release. abc pdr did not close the burst and ID properties within ten
minutes. It would need invariants that tie the shadow bursts to the
entries' burst counts, beat pointers and the host beat queue, which the
harness does not state because it sees only the ports. BMC needs
about twice as long for each further cycle.

The concurrent assertions ``a_alloc_quiet``, ``a_ar_live``,
``a_host_ar_live``, ``a_fill_once`` and ``a_free_room`` at the end of
``rl_l2_mshr`` and ``a_reserve_unheld``, ``a_free_room``, ``a_aw_unique``,
``a_release_once`` and ``a_release_due`` at the end of ``rl_l2_wb`` state the
same properties in every Verilator build, with the shadow under ``ifndef
SYNTHESIS``.

Assertions in the RTL
~~~~~~~~~~~~~~~~~~~~~

The properties of the scope engine, replay queue and response port proofs
that the RTL can state on its own, and the order properties of the FIFO,
crossbar request and write-through proofs, are also concurrent assertions at
the end of their modules. They run in every unit and top-level test, because
both runners build with ``--assert``. Where an assertion needs bookkeeping,
the bookkeeping sits next to it under ``ifndef SYNTHESIS``.

.. list-table::
   :header-rows: 1

   * - Module
     - Assertions
     - Bookkeeping
   * - ``rl_fifo``
     - ``a_ref_count``, ``a_ref_order``: the count and the head match a
       reference queue
     - Reference queue of the pushed entries
   * - ``rl_xbar_req_bank``
     - ``a_source_order``: the bank takes every source's beats in push order
     - Reference queue per source
   * - ``rl_l2_wt``
     - ``a_aw_order``, ``a_ack_order``: AWs in push order, acknowledgments in
       push order with their own response and their own B's error
     - Reference queues of pushed lines, responses and B errors
   * - ``rl_l2_pipe_replay``
     - ``a_alloc_free``, ``a_pick_waiting``, ``a_pick_order``
     - Arrival order of the entries
   * - ``rl_xbar_rsp_port``
     - ``a_queue_served``: a queue with beats is passed over at most
       ``AGE_LIMIT`` + 2 times
     - Pass count per queue
   * - ``rl_scope``
     - ``a_fence_after_acks``, ``a_park_after_acks``: a release fence answers
       and a parked access issues only with the counter of its old epoch at
       zero, beside the existing overflow and underflow assertions
     - None

The scope engine's bound has no assertion in the module, because it rests on
the environment assumptions above (the pipeline late by at most one cycle,
two warps), which the simulations do not keep. The acknowledgment counters'
exactness needs the reference counts of the harness, so the module keeps its
overflow and underflow assertions instead.

What is not proved
~~~~~~~~~~~~~~~~~~

Progress of the generation counter is bounded and shown only at the small
setting. The arbiter bound assumes held requests. The crossbar request proof
covers one bank input and the order within a source, not fairness between
sources or the back-to-back delivery of a store's two beats. The write-through
proof does not look at W data, strobes, the lookup port or the error event.
The scope engine's bound is shown to depth 32 only and for two warps. Its
fairness is proved at three warps as a count of the warps served ahead of a
waiting one, not as a number of cycles. That at most 108 stores of one warp are in
flight is a count of the block's queues and entries, not a proof, and it is
checked in simulation by ``a_count_overflow`` and
``test_system_one_warp_stores_held``. The response port is proved at a
queue depth and age limit smaller than built. The concurrent assertions at the
end of each module are not part of these proofs.

The L1 MSHR proof shows no progress: a load is never answered twice or lost
at retirement, but nothing bounds how long its fetch or replay takes. It
does not look at fill or replay data, and it takes a sector as valid when the
fill stage installs it, because the tag and valid arrays stay outside the
harness.

The L2 MSHR burst and read ID properties are bounded at 13 cycles, and the
proof shows no progress, so an entry that never produces its fill is not
caught. It does not look at fill data,
error bits or the error events. A host beat counts as returned once the
unit's host queue has taken it, so a fill offered while a beat of its entry
still waits in that queue would not be caught.

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench
again with Verilator's line and user coverage (``--coverage-line
--coverage-user``, the ``--coverage`` option of both runners), runs every unit
test and every top-level test, and merges the ``coverage.dat`` file of each
simulation with ``verilator_coverage``. The merged data, its lcov form and the
annotated sources are left in ``build/coverage``. ``dv/coverage/report.py``
then counts the files under ``rtl`` only and prints a table per file, the
exclusions, the cover points and the lines and branches that no test
reached. It is the test step of ``make ci`` (see CI time).

A line counts as covered when any Verilator point on it was hit: a statement
block, an arm of an ``if``, a ``?:`` or a ``case``. The branches are the
``if`` and ``else`` arms (an ``if`` without ``else`` has an empty one), both
arms of every ``?:`` and every ``case`` arm. Counts are added over every
instance, parameter set and testbench, so a branch taken in one bank or in one
unit testbench is covered. Continuous assignments and concurrent assertions
carry no points, and toggles and expression terms are not measured. Each
``cover property`` of the RTL or of the top-level testbench is a cover point
and must be hit (see Cover points).

The target fails when lines or branches are under 90%, when a top-level test
or a unit left no data, when a file with procedural code has no points, when a
line of the data, the lcov file or the exclusion list cannot be read, when an
exclusion matches nothing, when a cover point has no data or a count of 0, or
when a suite fails. The figures are printed in every case.

.. list-table::
   :header-rows: 1

   * - Build
     - Lines
     - Branches
   * - Before the system-scope unit, every test passing
     - 2,619 of 2,623 (99.8%)
     - 808 of 811 (99.6%)
   * - With the system-scope unit
     - 3,119 of 3,123 (99.9%)
     - 959 of 961 (99.8%)

The second row was measured while two top-level tests
(``test_random_seed2`` and ``test_dr07_scrub_priority``) and two ``sys`` unit
tests failed, so ``make coverage`` exits with an error there. The data of a
failing test ends where it stopped.

The lines that remain are in ``rl_l2_pipe_replay`` (lines 145 to 151). They
wake a replay entry whose MSHR installs in the cycle of the entry's update or
the cycle before, which no test has produced, including
``test_fill_store_meets_fetch``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.tsv`` lists code that no test can reach, one row each
with the file, a line range (``N`` or ``N-M``) or one branch (``N:kind``, such
as ``194:if``) and the reason. Rows name lines, so a row must move with its
code, and the report shows the first excluded line of each row to make a stale
row easy to spot.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
   * - Default arm of the register write decode (``rl_csr``)
     - A write reaches the decode only when it was not refused, and every
       writable register has its own arm
   * - Default arm of the system-acquire state machine (``rl_scope``)
     - The state register is reset and only loaded with its three states
   * - The ``if`` arm of the pseudo-LRU pick (``rl_l1_lookup``)
     - Verilator 5.052 places the counter of an ``if`` arm that ends in
       ``return`` after the return, so it reads zero. The arm is taken, because
       the ``?:`` inside it counts on every pass

Cover points
~~~~~~~~~~~~

The cover points are the corner cases of the requirements and the other
events of this plan that a test must reach at least once. They sit in three
checker modules of the testbench, each bound into every instance of a design
module with ``bind``, so the RTL carries none of them. The files are listed in
``dv/rtl_tb.f``, so only the top-level testbench has them and only the
top-level tests count for them.

.. list-table::
   :header-rows: 1

   * - Module
     - Bound into
     - Cover points
   * - ``rl_cover_tile``
     - ``rl_l1`` (four tiles)
     - Acquires meeting fills, full MSHR files, L1 fill errors
   * - ``rl_cover_bank``
     - ``rl_l2_pipe`` (four banks)
     - Full replay queue and write-back buffer, atomic forwarding, L2 fill
       errors, a CAS meeting a partial victim, the generation wrap
   * - ``rl_cover_top``
     - ``rl_top``
     - A release behind a full crossbar queue, the window change, the
       generation advance, host write errors

Verilator counts a cover point once for every clock edge at which its
expression holds, outside reset unless the point is about reset, and adds the
counts of every instance and generate iteration. ``get_coverage()`` reads 0 in
Verilator, so ``dv/coverage/report.py`` takes the counts from the merged
coverage data. It finds every labelled ``cover property`` in the files of
``rtl/rl.f`` and ``dv/rtl_tb.f`` and fails when one of them has no data or a
count of 0, or when a cover property has no label. For each point it prints
the count and the top-level tests whose own data counts it, most hits first.

The points read ports and internal signals through hierarchical paths, given
below relative to the module they are bound into. Paths through
``u_core.u_mshr`` reach the L1 MSHR file inside the L1 pipeline and must
follow any change of the pipeline's instance tree. The internal signals read
are those of ``rl_scope``, ``rl_l1_mshr`` (``match``, ``count_r``),
``rl_xbar_req_bank`` and ``rl_l2_pipe_stage`` (``u_stage.p3_r`` from
``rl_l2_pipe``), so a change of their names breaks the build of the top-level
testbench rather than a point.

The hits are those of the named test alone, from coverage builds of the
top-level testbench (``run_tests.py --coverage`` with the tests named). Other
tests hit most points too, and the report lists them.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Holds in a cycle when
     - Signals read
     - Test that hits it
     - Hits
   * - ``c_acquire_clear_meets_fill``
     - An acquire clears the L1 (a device acquire fence answers, the response
       of a device load-acquire leaves, or the generation advance of a system
       acquire ends) while an MSHR still fetches a sector that is not yet
       stale
     - ``u_scope``: ``fence_rsp_valid_r``, ``fence_flash_r``, ``sys_done``,
       ``beat_done``, ``beat_sys``. ``u_core.u_mshr``: ``o_active``,
       ``o_pending``, ``o_stale``
     - ``test_acquire_during_fill``
     - 891
   * - ``c_acquire_load_meets_fill``
     - A device or system load-acquire (its warp has an acquire outstanding)
       passes P1 and invalidates a sector that an MSHR of its line still
       fetches
     - ``u_scope.acq_valid_r``. ``u_core.u_mshr``: ``i_inval``, ``i_warp``,
       ``i_sectors``, ``match``, ``o_pending``, ``o_stale``
     - ``test_acquire_during_fill``
     - 371
   * - ``c_release_behind_full_queue``
     - A store of warp w is accepted at CU port c while a store-release of w
       is parked in tile c with stores of its epoch unacknowledged, and the
       crossbar queue from c to some bank is full with a store of w in that
       epoch at its head
     - ``i_cu_req_valid``, ``o_cu_req_ready``, ``i_cu_req_warp``,
       ``i_cu_req_op``. ``g_tile[c].u_l1.u_scope``: ``parked``,
       ``park_epoch_r``, ``count_zero``. ``u_xbar.g_req_bank[b].u_req_bank``:
       ``queue_full``, ``queue_head``
     - ``test_release_behind_full_source_queue``
     - 197
   * - ``c_cas_meets_partial_victim``
     - A CAS that the bank has taken and not yet answered is for a sector
       that is only partly valid in a dirty victim of its line, which waits in
       the write-back buffer for its write response
     - ``i_req_valid``, ``o_req_ready``, ``i_req``, ``o_rsp_valid``,
       ``o_rsp``, ``o_wb_data_valid``, ``o_wb_data``, ``i_wb_release_valid``,
       ``i_wb_release_idx``
     - ``test_atomic_cas_dirty_partial_evict``
     - 722
   * - ``c_gen_wrap_stale_line``
     - After the generation seen by the bank moved from 15 to 0, and before
       it moves again, a scrub pass clears a window line of an older
       generation
     - ``i_gen``, ``u_stage.p3_r``
     - ``test_window_disable_under_traffic``
     - 26
   * - ``c_gen_advance_waits``
     - A system acquire's generation advance waits because the next value has
       not been swept yet
     - ``u_sys.u_gen.o_advance_wait``
     - ``test_generation_wrap_late_fill``
     - 1,181
   * - ``c_mshr_full_merges_full``
     - All 32 MSHRs of a tile are in use and one of them has all eight merge
       slots taken
     - ``u_core.u_mshr``: ``o_active``, ``count_r``
     - ``test_reset_mshr_full``
     - 24
   * - ``c_reset_mshr_full``
     - Reset is asserted in that state
     - ``i_rst_n``, and the signals above
     - ``test_reset_mshr_full``
     - 4
   * - ``c_replay_queue_full``
     - Fewer replay-queue entries are free than ``RQ_MARGIN`` (5), so the bank
       takes no crossbar request
     - ``o_init_done``, ``u_replay.o_free_count``
     - ``test_release_behind_full_bank_queue``
     - 17,997
   * - ``c_wb_buffer_full``
     - Every write-back entry of the bank is reserved or holds a victim
     - ``o_init_done``, ``i_wb_free``
     - ``test_fill_writeback_buffer_full``
     - 409
   * - ``c_atomic_forward``
     - An atomic at P4 takes its old word from the result of the atomic just
       ahead of it
     - ``u_data.u_atom``: ``i_valid``, ``i_forward``
     - ``test_dr05_atomic_forwarding``
     - 1,594
   * - ``c_l2_fill_error``
     - A fill with a read error on one of its sectors enters the bank
       pipeline
     - ``i_fill_valid``, ``o_fill_ready``, ``i_fill``
     - ``test_axi_read_error``
     - 2
   * - ``c_l1_fill_error``
     - A fill with an error sector reaches an L1 MSHR
     - ``u_core.u_mshr``: ``i_fill``, ``i_fill_err``
     - ``test_axi_read_error``
     - 2
   * - ``c_window_change_under_traffic``
     - A ``WIN_CTRL`` write is held while a bank reports window traffic in
       flight
     - ``u_sys``: ``i_window_hold``, ``i_window_busy``
     - ``test_window_disable_under_traffic``
     - 160
   * - ``c_host_write_error``
     - A host write response with SLVERR or DECERR is taken
     - ``i_host_bvalid``, ``o_host_bready``, ``i_host_bresp``
     - ``test_window_host_errors``
     - 2

Directed tests
~~~~~~~~~~~~~~

``test_coverage_fill.py`` holds top-level tests written for cases the other
suites rarely produce. ``test_fill_malformed_second_beat`` alternates loads
with two-beat stores whose second beat writes a byte outside the sector mask,
so the store is found malformed only at its second beat, at 96 different
offsets in each port's request stream. ``test_fill_store_meets_fetch`` sends
stores of two CUs to a line 0 to 119 cycles after a device load that misses on
it, at 40-cycle latency, and reads every line back. ``test_fill_writeback_buffer_full``
makes all 16 ways of one L2 set dirty with full-line stores and then, at
200-cycle latency, sends device loads of eight more lines of that set from the
four ports at once. Eight dirty victims then need the bank's four write-back
entries. Every line that was written back must hold its stored data in DRAM,
and every line is read back.

Netlist checks
--------------

``make netlist`` runs outside CI and checks the synthesized netlists of one
tile and one bank, as ``make synth SYN_DESIGN=rl_l1`` and ``make synth
SYN_DESIGN=rl_l2_bank`` leave them (``1_2_yosys.v``, before placement). It
needs ``FLOW_HOME`` for the ASAP7 cell models and Liberty files, and it fails
when a netlist, the cell models or the Liberty files are missing. ``NETLIST_L1_BUILD`` and ``NETLIST_BANK_BUILD``
name the ORFS work folders of the two runs (``SYN_BUILD`` by default), and
``NETLIST_TEST`` the top-level tests (``test_l1_hit_miss`` and
``test_random_seed1`` by default).

``dv/netlist/run.py`` prepares the build folder and leaves the design as it
is. It copies each netlist with ``nl_`` before every module name, so that its
modules never meet the RTL modules of the same name, and it copies the RTL
source of ``rl_l1`` (``rl_l2_bank``) with the module renamed to ``rl_l1_rtl``
(``rl_l2_bank_rtl``). A module with the original name and header then
instantiates the netlist where ``CU`` (``BANK``) is 0, the value the netlist
was synthesized with, and the renamed RTL everywhere else. It stops the build
if any other parameter differs from the value the netlist was built with. The
macros get simulation models with the pins of their Liberty views
(``dv/netlist/rl_macro_models.v``). The three macros are thin wrappers around
one model, ``rl_macro_model``, which has a read port and a write port with a
per-bit mask, as the register file has. A fakeram maps its single port onto
it: a cycle with ``ce_in`` and ``we_in`` writes the whole row, and one with
``ce_in`` alone reads it. Read data are unknown in every cycle that follows
no read, which is all the RAM wrappers promise, and a read of the row written
in the same cycle returns the old row.

Two checks follow.

* Reset from unknown state. Icarus runs each netlist alone with the ASAP7
  cell models (``*RVT*.v`` and ``empty.v``) and every register and macro row
  unknown. All inputs are held at zero through 8 cycles of reset, then the
  ready inputs go high, and the tile's ``i_init_done`` 66 cycles later. The
  harness samples the control outputs (every valid and ready, and the room,
  done, busy, held and request flags, listed in the script) half a cycle
  after each edge, from the second edge in reset to 200 cycles after it. One
  unknown bit fails the check. The harness also counts the control outputs
  that are unknown before the first edge, and it fails when there are none,
  because the run would then not have started from unknown state. With reset
  never asserted, every control output of the tile stayed unknown and the
  check failed, which we tried once.
* Top-level tests. Verilator builds the top-level testbench with tile 0
  and bank 0 replaced by their netlists and the same options as ``make test``,
  and runs the tests with the usual scoreboard and checks. The cover
  modules of the tile and the top (``rl_cover_tile``, ``rl_cover_top``) are
  left out of this build, because their binds reach into ``rl_l1`` by
  instance path, and every tile is then the module that picks the netlist or
  the renamed RTL, which has none of those instances. They hold cover points
  only, which ``make netlist`` does not count. Only the testbench wrapper's
  signals are made public, because the runner's ``--public-flat-rw`` would
  keep every net of the netlists. Verilator did not finish elaborating the
  top with the 360,000 cell instances of the two netlists in 30 minutes, so
  Yosys first replaces every cell by its logic,
  taken from the function of the cell in the ASAP7 Liberty files (typical
  corner), inside the netlist's own modules. The flip-flops come from
  ``dv/netlist/rl_asap7_flops.v``, because the library's Verilog flip-flops
  load through nets that only their specify blocks drive, and Verilator
  ignores specify blocks. Both netlists use one flip-flop cell
  (``DFFHQx4``), and the mapping fails on a netlist with a sequential cell
  that the file lacks. The C++ of this build is compiled without
  optimization, which took about a fifth of the time of ``-Os``.

The target prints one line per check and a closing line ``N passed, N
failed``.

.. list-table:: Netlist checks
   :header-rows: 1

   * - Check
     - Result
   * - Reset from unknown state, ``rl_l1`` (147,932 cells, 28 macros)
     - Pass. 5 of the 7 control outputs were unknown before the first edge,
       and none from the second edge in reset to 200 cycles after it
   * - Reset from unknown state, ``rl_l2_bank`` (219,376 cells, 39 macros)
     - Pass. All 21 control outputs were unknown before the first edge, and
       none afterwards
   * - ``test_l1_hit_miss`` and ``test_random_seed1`` with both netlists
     - Pass, 6 s and 91 s
   * - ``test_bypass_loads``, ``test_scoped_requests``,
       ``test_atomic_operations``, ``test_partial_store_full_read``,
       ``test_first_cycle_after_reset``, ``test_reset_mshr_full`` and
       ``test_axi_read_error`` with both netlists
     - Pass, on earlier sources and netlists

The first three rows are one run of ``make netlist`` with ``JOBS=2`` on the
sources with the pipeline seams, before the fence register of the request
checker and the express pick of the scope engine changed the tile, with the
netlists of ``make synth SYN_DESIGN=rl_l1`` and
``SYN_DESIGN=rl_l2_bank`` on the same sources (see Synthesis and timing,
Units alone). It took 18 minutes on a loaded machine. Its largest process was
Verilator, which took 8 minutes and at most 7.6 GiB before the C++ compile.
The same checks also passed on the sources just before the bank's pipeline
stage and the tile's data array and crossbar request logic were split into
modules of their own. The first run there stopped in the Verilator step at
the binds of the tile and top cover modules, which are now left out as
described above. The other tests ran by hand on an earlier build made by the
same steps of ``dv/netlist/run.py`` and were not repeated.

CI time
-------

``make ci`` runs six steps. Lint, elab, the model self-tests and the formal
proofs share no build, so they run side by side (``make -j4``). The planted
faults and coverage follow, one after the other, because each of them spreads
its own simulations over the machine. ``JOBS`` sets how many proofs, planted
faults or simulations a step runs at once. It is ``nproc`` unless given on
the command line, and ``FORMAL_JOBS`` and ``COVERAGE_JOBS`` follow it. The
Verilator builds of the two large unit testbenches use up to four threads,
never more than the machine has. CI must finish within 120 minutes on a
machine that may have only two cores.

Every Verilator build compiles through ccache (``OBJCACHE``), which
``.ci/run`` installs, and the cache is kept in ``build/ccache``. A planted
fault is built from the repository's own files except its one planted copy,
so the C++ of its testbench matches the earlier rows of that testbench
outside the planted logic, and only the files that differ are compiled. The
Verilator runtime library and the precompiled headers are compiled once for
all builds of one kind (with or without coverage). Without ccache on the
machine the builds still work, only slower.

Every step runs even when an earlier one failed, and each is stopped after
``CI_STEP_LIMIT`` seconds (5,400 by default). The target ends with a table of
the wall-clock time, CPU time (user and system time of every process of the
step) and result of each step, after a line that names the steps run side by
side and ``JOBS``, and fails when any step failed, was stopped or did not
run. The steps and their own bounds are:

.. list-table::
   :header-rows: 1

   * - Step
     - Target
     - Runs at once
     - Own bound
   * - Lint
     - ``make lint``
     - Verilator and slang on the simulation and synthesis builds, one after
       the other
     - none
   * - Elab
     - ``make elab``
     - One Yosys run
     - none
   * - Model self-tests
     - ``make test-model``
     - One pytest run
     - none
   * - Formal
     - ``make formal``
     - ``FORMAL_JOBS`` proofs, longest first
     - 1,800 s a proof
   * - Planted faults
     - ``make mutants``
     - ``JOBS`` rows, each with its own build of its testbench, one row of
       each testbench first
     - 1,200 s a row
   * - Coverage
     - ``make coverage``
     - ``COVERAGE_JOBS`` unit suites (one compile job each), then the
       top-level build with ``COVERAGE_JOBS`` compile jobs, then
       ``COVERAGE_JOBS`` top-level tests, longest first
     - 900 s a top-level test

Measured times
~~~~~~~~~~~~~~

The table gives three runs of ``bash .ci/run`` on a clean clone, in seconds.
The first is the earlier run on a machine of eight cores and 24 GiB with no
other load, before the compiler cache (22 min 30 s in all, with the Python
packages, and 124 min of CPU time). The other two ran on two cores of the same
kind of machine (``taskset -c 0,1`` with ``JOBS=2``, an empty ``HOME``) while
other jobs ran on its other six cores. The second was made on the sources just
before the compiler cache, and the third on the sources with the cache, after
the L1 and L2 restructuring (three new modules), the fence changes of the
scope engine and the request checker, and the fence latency test of several
warps. The two-core CPU time is user and system time, which the eight-core run
did not record per step. A later eight-core run, also before the cache, took
20.6 min (formal 154 s, planted faults 343 s, coverage 737 s).

.. list-table::
   :header-rows: 1

   * - Step
     - 8 cores, before (wall)
     - 2 cores, before (wall, CPU)
     - 2 cores, with the cache (wall, CPU)
   * - Lint
     - 67
     - 147, 96
     - 130, 96
   * - Elab
     - 62
     - 133, 48
     - 114, 43
   * - Model self-tests
     - 11
     - 26, 9
     - 19, 7
   * - Formal
     - 143
     - 559, 847
     - 398, 647
   * - Planted faults
     - 379
     - 1,256, 1,971
     - 317, 608
   * - Coverage
     - 817
     - 1,598, 3,027
     - 988, 1,935
   * - Total of ``make ci``
     - 1,339
     - 3,413 (56.9 min), 5,998
     - 1,703 (28.4 min), 3,336

With the cache, the whole of ``bash .ci/run`` took 1,720 s (28.7 min),
including ``apt-get`` and the Python packages, and 515 of the run's 1,037
compiles came from the cache. A run on the sources one merge earlier, with the
600 s limit of a proof, took 2,169 s (``make ci`` 2,152 s, planted faults
442 s, coverage 1,305 s), and two runs on the sources before the fence changes
took 1,836 s and 1,869 s (``make ci`` 1,822 s and 1,851 s, planted faults
322 s and 319 s, coverage 1,170 s and 1,126 s). The first four steps run side
by side, so each of their wall-clock times is that of a step sharing the
machine.

CPU times change with the load of the other cores by as much as a third. In
the two runs before the fence changes the formal step, whose proofs were
the same as in the second run of the table, took 542 and 675 CPU seconds
against 847, and the top-level tests of the coverage step took 1,532 s and
1,528 s added up against 1,993 s. On two cores the formal step sets the length
of the first group, and its time is almost all in the solvers
(``scope_bound``, ``xbar_rsp_port_small`` and ``scope_fair`` took 540 of the
1,110 s of proofs in the second run). In an earlier run of ``make ci JOBS=2``
on a machine whose load average was between 9 and 23, ``sys_gen_cover_small``
took 479 s and ``sys_gen_progress_small`` 441 s, so the limit of a proof was
raised from 600 s to 1,800 s once the express pick of the scope engine made
``scope_fair`` larger. A run of ``.ci/run`` on three cores beside
layouts stopped it at 600 s, and alone on one loaded core it passed in 893 s.
In the third run of the table, which has the express pick, it passed in 132 s,
and in 159 s in the run before it with the 600 s limit.

Before the cache, 1,800 of the 1,971 CPU seconds of the planted faults were
C++ compiles, because each row built its testbench from nothing in a copy of
the repository, and about 30 s of every build were the Verilator runtime
library and the precompiled headers. The copy gave every generated file
different source paths (they are in the assertion messages), so no two rows
could share an object file, which is why the rows now build from the
repository's own files. With the cache, ``make mutants`` alone on two cores,
on the sources before the fence changes, spent 388 CPU seconds in compiles
and 568 in all.

Coverage is the only step that builds the unit testbenches and the
top-level testbench without a fault, and it is the test step as well, so no
model is built twice. Of its CPU time before the cache, about 2,000 s were
top-level tests, 340 s the top-level coverage build and 460 s the unit
builds. A profile of ``test_litmus_mp`` gave 67% of its time to the
Verilated model and 29% to Python. Two C++ settings of the top-level coverage
build were measured on two cores, and neither was changed:

.. list-table::
   :header-rows: 1

   * - Setting
     - Compile (CPU s)
     - ``test_litmus_mp`` (CPU s)
   * - ``OPT_FAST`` ``-Os`` (Verilator's default), ``--output-split 3000``
     - 282
     - 62, 65, 69, 73
   * - ``OPT_FAST`` ``-O2``
     - 302
     - 61, 62
   * - ``OPT_FAST`` ``-O1``
     - 219
     - 77, 77
   * - ``--output-split 20000``
     - 338
     - not run
   * - ``--output-split 1000``
     - 327
     - not run

The three optimization levels were compiled from the same generated C++, and
each test of ``-O2`` or ``-O1`` ran beside one of ``-Os`` on the other core
(the first two ``-Os`` times beside ``-O2``). The same build with the split
of 3,000 took 282 s here and 337 s in the second run above, so neither other
split size is clearly cheaper. ``-O2`` is no faster, and ``-O1`` saves about
60 s of compile but costs more than that in the 77 top-level tests.

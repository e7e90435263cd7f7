Verification
============

Testbench
---------

The top-level tests run ``rl_top`` at the product sizes under cocotb on
Verilator, with a 320 MHz clock. A thin wrapper, ``rl_tb_top``, gives each CU
its own set of ports (``cu0_`` to ``cu3_``), names the DRAM and host ports as
cocotbext-axi expects (``dram0_``, ``dram1_``, ``host_``) and the APB port as
cocotbext-apb expects (``apb_``).

Each DRAM port and the host port reach an AxiRam model through latency stages
(``rl_axi_delay``). A stage holds each AR or AW beat for the port's latency
after it was accepted while later beats queue behind it, so memory is
pipelined. For example, 64 reads at 200 cycles take about 200 cycles plus
their data beats, not 64 times 200. The latency (``mem_latency`` 0 to 200
cycles, ``host_latency`` 0 to 1,000) can change at any time, and a beat's
release cycle is fixed when it is accepted. Write data passes without delay,
which lets the block hand over a whole write-back while its address waits. The
stages' ready outputs can be held low from Python, and this is the
backpressure the block sees. B and R go straight to the models.

``rl_env.py`` builds one ``Env`` per test, whose loop samples the CU ports,
steps the drivers and monitors and feeds the scoreboard every cycle. A
``CuDriver`` per CU takes requests from a queue, picks a free tag, splits
stores into beats, holds each beat until it is accepted and keeps a warp
silent while its acquire or fence is outstanding. The two DRAM models share
one sparse memory, so a line reads the same from either. The host model is a
memory of its own of 1 MiB, so host addresses wrap at 1 MiB, and the test acts
as the host through ``host_write`` and ``host_read``. ``DramMonitor`` and
``HostMonitor`` check the ports at the block side of the latency stages and
log every read, write-back and write-through. ``ApbMaster`` reaches the
registers, and ``program_window`` also tells the environment where the window
lies, from which it takes the initial values of window lines.

Besides the scoreboard, the environment checks these rules of the interface
specification:

* Every AR and AW uses the port of its line's bank, AxSIZE 5, INCR, AxCACHE
  ``0011``, zero AxLOCK, AxPROT and AxQOS, and ID bit 5 equal to bit 0 of the
  bank. A read starts on a sector and ends inside its line. A write is four
  beats from the line base with ID bits 4 to 2 clear and WLAST on the fourth.
* No line is read while a write of that line is outstanding on its port, and
  an ID is reused by an outstanding read only for the same line.
* Every host AR and AW lies in the window, with AxSIZE 5, INCR, AxCACHE
  ``0011`` and zero AxLOCK, AxPROT and AxQOS. ARID bits 6 and 5 are the bank,
  a read starts on a sector and ends inside its line, and no line is fetched
  while a write-through of it waits for its response. A write-through is four
  beats from the line base with AWID ``{bank, 5'b00000}``. No DRAM read of a
  window line is raised (ARVALID) once the window has been in place for eight
  cycles. Because the environment learns of a window change a little late, a
  host address is accepted when it lay in any window in effect within eight
  cycles of it.
* While reset is asserted, ``o_cu_req_ready``, every RREADY and BREADY and
  PREADY are low, and ``o_cu_req_ready`` stays low for 64 cycles after reset.
  Every test records such faults, but only the reset tests fail on them.
* A test fails when requests are outstanding and nothing has been accepted or
  answered for 4,000 cycles.

The wrapper asserts that our CU models hold a beat stable until accepted and
that the block's CU and DRAM readies and host valids are low in reset.
``rl_axi_delay`` asserts that the block holds its AXI address and write beats
stable until accepted.

Tests steer the environment with a few calls. ``set_latency`` and
``vary_latency`` (``set_host_latency``, ``vary_host_latency`` for the host)
fix the latency or redraw it every period, ``set_axi_pauses`` puts random
stalls on every channel of the memory models and stages, and
``set_cu_delays`` puts random gaps between requests and between store beats.
``read_error_lines`` and ``write_error_lines`` give SLVERR on the reads or
write-backs of chosen lines, whose written data still reaches memory so that
the model stays exact. ``read_error_sectors`` gives SLVERR on the read beats
of chosen sectors only. A load or atomic of a line that has had an injected
read error may answer with an error for the rest of the test, because a
waiting request can be answered from that fetch long after it failed. ``hold_reads``, ``hold_dram_reads`` and
``hold_host_reads`` stop the models or stages taking read addresses, so
fetches stay in flight, and ``hold_host_write_responses`` holds every host B
beat. ``program_window``, ``read_register`` and ``write_register`` reach the
registers.

Reference model
---------------

The scoreboard (``rl_scoreboard.py``) checks every compute-unit response
against a transaction-level model (``rl_model.py``) of the Memory ordering
section of the Rillet-L2 interface specification. The scoreboard matches
responses to requests and checks the beats, and the model decides, byte by
byte, which values a load or an atomic may return. Neither looks inside the
design. The environment calls ``on_accept`` when the last beat of a request
is accepted, ``on_beat`` for every response beat, ``on_reset`` at reset,
``expect_error`` when a test knows a request must fail and ``final_check`` at
the end. The scoreboard can also judge a block built without the scope
engine or the atomic unit, where every fence, non-relaxed access and atomic
must fail. The release has both, and ``rl_env.py`` sets
``SCOPE_ENGINE_BUILT`` and ``ATOMIC_UNIT_BUILT``.

Every response must belong to an outstanding request of the same CU, warp and
tag. A load has one beat per half-line in ascending order with ``last`` on
the final one, a store, atomic or fence one beat with ``last`` on half 0 or on
the atomic's half, and an error response one beat with ``err`` and ``last``.
A request that must fail has to fail, and nothing else may. Every accepted
request must be answered once by the end of the test. The CU models are held
to their contract too, so no tag is reused while outstanding and a warp sends
nothing while its acquire or fence is open.

The data of every requested sector of a load and the old value of every
atomic are checked against the per-byte rule of the Memory ordering section.
For every 32-byte sector we keep the writes of each CU in acceptance order.
For a read we collect the writes it must see, and every other write not known
to be older than one of them is allowed. A workgroup load is judged from the
last refresh point of the sector in its own CU, a bypass load or atomic from
its own acceptance. For example, CU 0 stores ``0xAA`` to a byte and the store
is acknowledged at cycle 15. A workgroup load of CU 1 accepted at cycle 20 may
still return the old value, because nothing has refreshed that sector in
CU 1, but a device-scope load of CU 1 accepted at cycle 20 must return
``0xAA``.

Atomic results are computed with softfloatpy for the FP32 and FP16x2 adds. A
read that may have returned the result of an unanswered atomic is parked until
that atomic answers. Every old value of an atomic to one aligned word must be
the whole word of one write it may read, and no write may supply the old value
of two atomics. At the end of a test, the atomics of a word that no store
touched must form one serial chain from the initial value, each an edge from
its old value to its result, so a cycle of exchanges fails.

A release fence, store-release or release atomic must not answer before every
older store and atomic of its warp has answered. A read that can only have
returned a release write must not answer before the writes older than that
release have answered. After a device or system acquire that read a release,
the writes older than the release must be seen by later loads of the
acquiring warp. A release write is held in its tile while other warps of its
CU pass it, so only younger must-see writes of its own warp are known to
follow it.

Reset ends an epoch. Outstanding requests are forgotten, a response for one of
them fails, and memory starts again from the memory view the environment
passes, which is read the first time a sector is touched. History is dropped
once no present or future read can return it.

The host is a second agent whose writes sit in the sector history like those
of a fifth CU (``on_host_write``, ``check_host_read``). A host read must see
every earlier host write and every window store or atomic acknowledged by
then. A CU load or atomic must see a host write only when a system-scope
acquire of its own warp was accepted after the host write completed and
responded before the load was accepted. A host write and a CU store are
ordered when one was answered before the other was accepted, and racing ones
are both allowed. For example, the host writes ``0xAA`` at cycle 10. If warp 3
does a system acquire fence accepted at cycle 11 and answered at cycle 15, its
loads accepted from cycle 16 on must return ``0xAA`` or newer. An acquire
accepted at cycle 10 would not oblige it.

Limits
~~~~~~

The model accepts some behaviour that the specification forbids, so a failure
that shows only in these cases is not caught:

* Every byte is judged alone, so one bypass load may return bytes from
  different points in time.
* Loads are not checked against each other, so two later loads may disagree on
  which of two concurrent stores was performed last.
* The order of one CU's requests to one line is used only between writes to
  the same byte and for the reader's own CU.
* Workgroup loads may return any value since the last refresh point, because
  the model does not track which sectors an L1 holds.
* The single-use check of atomics applies only to words written whole, and the
  chain check only to words that only atomics wrote.
* Release checks apply only when the value read identifies the release write.
  Older loads of a release are not checked, because when a bank takes a load
  cannot be seen at the ports.
* Without a system-scope acquire, a CU load may return any value host memory
  held since the history began, because the model does not track generations.
  After one, host writes are judged from the acquire's acceptance, although
  the generation advance promises more, so the host message-passing tests
  check the data themselves.
* Host bytes that only an unanswered atomic can explain are counted but not
  checked. The DRAM and host ports and the registers are outside the model.

Where the specification leaves a choice, the model reads it as follows. A
store refreshes only the sectors in which it writes at least one byte. A
workgroup load must see a store of its own CU to the same line accepted before
it, even when the store has not been performed (Interface specification, Where
requests meet). A store-release is ordered with the other requests of its CU
to the same line by acceptance. The ``half`` of an error beat is not checked.

Self-tests
~~~~~~~~~~

``make test-model`` runs ``dv/cocotb/test_model_unit.py`` under pytest,
without a simulator. Its cases feed hand-made traces of stale reads, own
stores, two writers, response structure, errors, atomic chains, release and
acquire, host memory and reset, each legal trace with an illegal twin where
one applies. Random traces come from a behavioural system of four
write-through L1s over one L2 that follows the ordering rules. Its legal runs
(1,500 cycles, with and without a reset, with and without the window) must
pass, and runs with an injected stale L1 fill, reordered line, early release
or missing generation advance must fail.

Top-level suite
---------------

``make test`` runs the model self-tests, every unit suite (see Unit suites)
and the top-level suite. ``make test-top`` runs the top-level suite alone, and
a selection of its tests runs with

.. code-block:: sh

   python3 dv/cocotb/run_tests.py --build build/sim --jobs 8 [test ...]

The script builds the testbench once (``--assert``, ``--x-assign unique``,
``--x-initial unique``) and runs every test of the modules in ``dv/cocotb`` in
a simulator process of its own with ``+verilator+rand+reset+2``, longest
first, ``--jobs`` at a time. Test names must be unique across the modules.
Every test runs on a fixed seed and is stopped after 900 s. The script prints
a line per test, the target figures and ``N passed, N failed``, and keeps
each log in ``build/sim/tests/<test>/sim.log``. It fails when a test fails
that is not a known failure, the build fails, no test ran or a target test
recorded no usable figure. An assertion in the RTL or the testbench stops the
simulator, and the test it stopped fails.

``--size RL_FORMAL`` builds the testbench with the ``RL_FORMAL`` size set of
``rl_pkg`` (two warps, a replay queue of six entries, two response credits)
in its own build folder and runs only the tests listed for that set in
``SIZE_TESTS`` of ``run_tests.py``. Those tests read the set's counts through
``dv/unit/sizes.py``, and every other test assumes the product sizes. At the
reduced sizes the 64 cycles of ``o_cu_req_ready`` low after reset are not
checked, because they belong to the product's 64 L2 sets. ``make
test-top-formal`` runs them in ``build/sim-formal``.

``dv/cocotb/known_failures.txt`` lists tests expected to fail. A line gives the
test, the start of its failure message with ``{}`` in place of the figure, a
bound on that figure (``at most N`` or ``at least N``) and the reason,
separated by tabs. A listed test still runs, and its failure is accepted only
when it is the test's one failure, an ``AssertionError`` whose message begins
with the listed text, and the figure in it is within the bound. Such a failure
is reported as a known failure and counts neither as failed nor in the exit
status. Any other failure of a listed test fails the run as it would for any
other test: a time-out, a crash, the watchdog, a scoreboard or model mismatch,
another assertion, or the listed assertion with a figure beyond its bound. So
does a listed test that never started. When a listed test passes, its line
says so and the entry can go.

The release lists ``test_target_fence_latency_warps`` (see Targets). Its
latency check fails with a message that begins ``fence latency above target:
worst N cycles``, and the list accepts it for N of at most 12. Every other
check of the test, such as a fence answered before its warp's older stores
were acknowledged, a wrong answer or a request never answered, fails the run.

The directed tests of ``test_top.py`` cover hits and misses (each miss
fetches once as one four-beat burst, and six lines of one L1 set evict each
other), eight warps of each CU merging on one line, bypass loads, full reads
of partly written lines, 17 to 32 misses in flight to one L2 set, dirty
partial evictions (DRAM changes only in strobed bytes), a line loaded again
while its write-back is in flight, AXI read and write errors, every malformed
kind of the Errors section, every scope, semantics and atomic operation,
reset with every L1 MSHR full of merged loads, requests valid from the first
cycle after reset, and an idle host port and APB accesses of one access cycle.
``test_dr01_stale_mshr_replay``, ``test_dr02_fill_error_not_installed`` and
``test_dr08_victim_in_use`` reproduce design-review findings 1, 2 and 8, as
every ``test_drNN`` test does for its finding (Design review, Findings on the
first architecture).

Three random tests send 20,000 requests each (loads of every scope, stores
with random sector and byte masks, fences, atomics and malformed requests)
over six colliding lines and 96 lines in four L2 sets. They differ in their
latency range, in the chance that a stall of one to six cycles starts on an
AXI channel in a cycle, and in the chance of a gap of up to six cycles after
a request.

=====================  ================  =========  ======
Test                   Latency (cycles)  AXI stall  CU gap
=====================  ================  =========  ======
``test_random_seed1``  0 to 40           0.1        0.2
``test_random_seed2``  0 to 200          0.3        0.4
``test_random_seed3``  100 to 200        0.2        none
=====================  ================  =========  ======

Atomics
~~~~~~~

Where a test's own request order fixes the outcome, ``test_atomics.py`` also
works out every old value from the initial memory. For concurrent atomics to
one word it rebuilds the serial order. Each atomic is an edge from its old
value to its result, and the edges must form one trail from the initial value
that uses each once and ends at the value a later device load reads. For
example, if three FP32 adds of 1.0 to a word holding 0.0 return 0.0, 1.0 and
1.0, then 1.0 was returned twice but produced once, and an update was lost.

The FP chain tests issue 192 FP32 or packed FP16x2 adds from the four ports
to one word in each of four operand phases and must match softfloatpy bit for
bit. The other tests cover every integer operation in 32 and 64 bits, CAS in
every sector and size with CAS counters and a spin lock, atomics after partial
stores and during fetches, a CAS to a dirty partial sector while its line is
evicted, and 21 kinds of malformed atomic. ``test_dr05_atomic_forwarding`` and
``test_atomic_mixed_words`` cover design-review finding 5 and case R5, and
``test_target_hot_atomics`` is a target.

Memory ordering
~~~~~~~~~~~~~~~

``test_litmus.py`` checks the release and acquire rules at the CU ports, on
top of the scoreboard. The litmus tests run eleven instances at a time for 220
rounds. Each instance has its own lines and draws a variant of its test. Its
threads run on one CU or several, its two locations lie in different banks,
one bank or two sectors of one line, and its threads start after random
delays. In about half of the instances another warp of a reading CU loads a
location into its L1 at a random time. Latency, stalls, gaps and background
traffic vary throughout. The log counts each outcome per variant, and a
forbidden outcome fails the test.

With all threads on one CU, outcome 10 of message passing, 00 of store
buffering and 11 of load buffering are forbidden for relaxed stores and any
fences, because requests of one CU to a line reach the L2 in acceptance order.
One-CU variants have no store-release, which loads of other warps may pass.
Across CUs an outcome is forbidden only when every thread orders its two
accesses, and IRIW forbids 1010 when both readers do.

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

For example, a workgroup store-release of F on CU 0, with a workgroup
load-acquire of F and then a workgroup load of X on CU 1, may return F new and
X old, because a workgroup acquire does not clear CU 1's L1. A device-scope
load of X in its place must return the new X.

Most directed tests congest bank 0. The reads of DRAM port 0 are held, and CU
3 sends misses to the bank until its port has waited 40 cycles in a row, by
which time the bank takes no request. Three instances run at once on CUs 0 to
2 with loads of other warps queued ahead, so that a request sent later by
another CU can reach the bank first. No CU queues more than four requests for
bank 0. The hold is released after 150 to 450 cycles (300 to 500 for the
store-release tests).

The four litmus tests have 20, 14, 13 and 10 variants (``test_litmus_mp``,
``_sb``, ``_lb``, ``_iriw``). The directed tests put a store-release behind
stores stuck at bank 0 or behind a full crossbar queue while younger stores of
its warp pass, run load buffering with the older load stuck, and require at
least 50 acquires to meet a fetch of old data still in flight
(``test_acquire_during_fill``). Design-review finding 3, cases R1 and R4 and
finding M1 have tests of their own (``test_dr03_fence_blocks_younger``,
``test_mp_wg_device_chain``, ``test_lb_merged_load`` and
``test_mp_acquire_fence_older_load``).

L1 hits across releases
~~~~~~~~~~~~~~~~~~~~~~~

``test_release_hits.py`` checks that a parked release leaves the rest of its
CU's L1 in place. A load that goes to the L2 passes the tile's P0 and P1, two
crossbar cycles each way (Crossbar, Timing rules), the bank's P0 to P4, the
tile's fill register and the CU port register, so it answers 11 or more
cycles after acceptance, and a load answered within 10 cycles must have hit.
A hit by data is a workgroup load that returns bytes which another CU has
since overwritten in the L2.

``test_parked_release_keeps_hits`` runs twelve rounds in which every CU fills
24 lines into its L1 and the next CU rewrites them, with a release parked
behind a held window store, parked briefly or absent. Every later load of the
24 lines must hit by data, no release may answer while its older store's
write response is held, and no load that read the L2 may answer within 10
cycles. ``test_release_mix_hit_rate`` logs the share of workgroup loads
answered within 10 cycles in a mix with 25% store-releases and in the same mix
with relaxed stores, and has no bound of its own.

System scope
~~~~~~~~~~~~

``test_system.py`` runs with a 4 GiB window at 512 GiB
(``0x80_0000_0000``), programmed over APB after reset, with random bytes in
host memory. The scoreboard applies the host memory rules, and where the
generation rules promise more, the test checks the data itself. The tests'
own acquires and single loads fail when unanswered for 3,000 cycles, because
other traffic can keep the watchdog quiet while one request starves.

Two litmus tests treat the host as a thread reading and writing host memory
in program order. Message passing from a CU to the host forbids 10 when the
stores are ordered, since a window store is acknowledged only once the host
holds it. From the host to a CU it forbids 10 only after a system-scope
load-acquire of the flag. IRIW with the host as second reader forbids 1010
only when both locations lie in one bank and the CU reader's loads are
ordered, because write-throughs of different banks are not ordered.

The host litmus tests have 14 and 7 variants. The other system tests check
message passing with many flags both ways, that every window store or atomic
has one write-through of exactly its bytes, answered before it and in
acceptance order per CU and line, that nothing answers while the host holds
its write responses, and reset with window traffic in flight. With write
responses held, one warp must have 80 to 111 stores outstanding (the 108 a
tile can count unacknowledged and the checker's three). Design-review
findings 7 and 9 and cases R2 and R3 have tests of their own, and in R3 the
16th generation advance must wait for a held fetch.

Registers and host window
~~~~~~~~~~~~~~~~~~~~~~~~~

``test_registers.py`` and ``test_window.py`` take their expected values from
the Registers and Host port and system scope sections of the interface
specification and from their own monitors. A monitor numbers the rising edges
and keeps a running total of every event a counter counts, so counter rules
become edge arithmetic. After a ``CLEAR`` ending at edge C and a ``FREEZE``
ending at edge F, a counter must read the events of edges C+1 to F-1, and a
live read whose setup cycle ends at edge S includes the events up to edge
S-2. PRDATA must be zero on every write and refused access, and every access
must take one access cycle (two or more for a ``WIN_CTRL`` write, which runs
under a 3,000-cycle watchdog).

The window tests check responses to window lines themselves, from the host
and DRAM images they wrote. A host monitor checks that every host access names
a line of the window in force when it was issued, that none is outstanding
when a ``WIN_CTRL`` write ends, and that the port stays quiet once the window
is off.

The tests cover the register map, reset values and refused accesses, window
enable, first-error capture, ``o_irq`` one cycle after its cause, every
counter exact over random traffic, coherent high words, ``CYCLES`` after
reset, ``RELEASE_WAIT_MAX`` with ``FREEZE`` and after a wait of more than
131,072 cycles (it must read 65,535), one generation advance modulo 16 per
system acquire, design-review finding 10 and case R6.

When a unit reports an error cannot be seen at the ports, so the status is
read a few cycles after the error response. An error reported in the cycle of
a clear and the capture order between tiles, banks and the system-scope unit
in one cycle are not checked (the order among tiles is). Counts stay far below
2^32, so the wrap case of the coherent read is never reached.
``RELEASE_WAIT_MAX`` is only checked to lie between the longest wait of a
release for its older acknowledgments, less 8 cycles for the path into the
engine, and the longest time from acceptance to response of any release.
``SCRUB_STATUS`` bit 8 (an advance waiting) is checked in
``test_generation_wrap_late_fill``, and sweep lengths are only logged.

Corner cases
~~~~~~~~~~~~

``test_corners.py`` holds cases in which an error, a held register write or a
short reset meets traffic that is already in flight. Only the last two of its
tests also run at the ``RL_FORMAL`` sizes.

==================================  ===================================================
Test                                Case
==================================  ===================================================
``test_fill_error_after_install``   One cold line whose sector 3 always reads with
                                    SLVERR. On one CU, warp 2 loads sector 1, warp 5
                                    sectors 0, 1 and 3, warp 1 sectors 1 and 3, warp 4
                                    sectors 1 and 2, then warps 3 and 0 the whole line,
                                    one per cycle. Warp 4 must return the bytes the
                                    model allows or ``err``, and every load of sector 3
                                    must fail. Seven rounds at 20 to 150 cycles of DRAM
                                    latency, the first with warp 2 accepted at cycle
                                    399
``test_random_read_errors``         700 clusters of two to six workgroup or device
                                    loads of one CU to one line, over 40 DRAM and 40
                                    window lines that evict each other in the L2,
                                    while three whole lines and six sectors fail for
                                    50 to 300 cycles at a time
``test_window_hold_progress``       A window of 256 lines. Every warp of every CU
                                    loads 40 window lines of bank 2 at full rate, with
                                    any scope and random sectors, 2,400 loads a CU.
                                    Host reads take 250 to 1,000 cycles, ARREADY is
                                    high in half of the cycles and RVALID in 60 %.
                                    ``WIN_CTRL`` is written with 1 (PSTRB 1) 0 to 20
                                    cycles after the last write ended, and every write
                                    must end within 3,000 cycles
``test_reset_one_cycle``            Four times, system-scope acquire fences and device
                                    loads of window lines in flight on every CU, then
                                    ``i_rst_n`` low for one cycle. Stores and loads on
                                    every CU and an APB read of ``ID`` are presented in
                                    the first cycle after it, and window traffic
                                    follows
==================================  ===================================================

Targets
-------

The top-level suite measures the four targets of the requirements, so the
figures come from ``make test`` and, in CI, from ``make coverage``. Each target
test records its figure, and the run summary prints each target with its
figure, bound and PASS or MISS. A target whose test ran without a figure reads
``unmeasured`` and fails the run.

==========================  ==================================  ===============================
Target                      Test                                Bound
==========================  ==================================  ===============================
L2 hit bandwidth            ``test_target_hit_bandwidth``       At least 80% of 256 B a cycle
Miss streaming              ``test_dr11_streaming_misses``      At least 85% R data-busy on the
                                                                worse DRAM port
Hot-address FP32 atomics    ``test_target_hot_atomics``         At least 0.9 atomics a cycle at
                                                                one bank
Release fence latency       ``test_target_fence_latency``       At most 4 cycles after the
                                                                later of acceptance and the
                                                                last older store
                                                                acknowledgment
==========================  ==================================  ===============================

The hit bandwidth test makes 1,024 consecutive lines resident with device
loads (four lines per bank and set), then every port streams device-scope
four-sector loads to random lines of that pool. After 500 cycles of ramp, the
requested bytes of every response beat over 20,000 cycles are divided by
20,000 times 256 bytes.

The streaming test reads 1 MiB (8,192 lines) at 200-cycle latency with
device-scope four-sector loads from all four ports. A cycle is busy on a DRAM
port when RVALID and RREADY are both high, and both ports are measured over
one span from the first R beat on either to the last.

The hot-atomic test has every port issue FP32 adds to one word without gaps.
After 1,000 cycles of warm-up it reads the ``ATOMICS`` counter of the word's
bank, waits for at least 5,000 more answers and reads it again, and divides
the rise by the cycles between the reads. The rise must match the atomics
answered meanwhile to within 64, and the drained counter must equal the
atomics answered.

The fence latency test keeps every response port at least 75% busy with loads
of warps 40 to 47. It runs 80 rounds, and in every round warps 0 to 11 of each
CU run a trial at the same time, so up to twelve fences of one CU wait
together. In a trial the warp sends one to four one-word stores of any scope,
in 30% of the trials after one or two loads, then a device release fence. The
figure is the fence's response cycle minus the later of its acceptance and
the cycle of its last older store acknowledgment, worst of at least 500
counted trials. A trial is not counted when one of its loads might still be
queued for its bank by then, which is the specification's one exception.
Trial loads miss on lines of their own, so a load is known to have been taken
by its bank once it has answered or its line has been read from DRAM. ``test_dr04_fence_latency_with_pending_load`` applies
the same bound with an older load missing at 200 cycles in every trial.

Fence latency of several warps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_target_fence_latency_warps`` measures release fences when several warps
of one CU release together, and its worst latency is printed as a figure of
its own after the four targets. On every CU, warps 0 to 11 each repeat one to
three one-word device-scope stores to resident lines, the first after 0 to 3
idle cycles, followed at once by a device release fence, and start again once
the fence has answered. Warps 24 to 47 keep six four-sector device loads of
64 resident lines waiting at every CU port, so the response ports stay busy.
This runs for 20,000 cycles, and then for 10,000 cycles in which four fences
in ten are held back for 4 to 28 cycles after their stores, so that many are
accepted after their last older acknowledgment.

Every release fence is counted, from the later of its acceptance and its last
older acknowledgment. For every fence the test also counts the answers of
other warps that went out on the port after the fence could first be picked,
and it compares the latency with the bound of the scope engine note (Fences)
for that number. A fence can be picked one cycle after its last older
acknowledgment, or three cycles after its acceptance when that came last.
The checks run in the order of the table, and the first that fails ends the
test.

.. list-table:: Checks of ``test_target_fence_latency_warps``
   :header-rows: 1
   :widths: 25 45 30

   * - Check
     - Fails when
     - Message begins with
   * - Ordering and data
     - A fence answers before an older store of its warp is acknowledged, a
       response differs from the reference model, or a request is not
       answered
     - ``fence latency, several warps:`` and the failures, or the
       scoreboard's message
   * - Traffic
     - Fewer than 500 fences are counted, a response port is busy in less
       than 75% of the cycles, or fewer than 100 fences see an answer of
       another warp go out ahead of them
     - ``fence latency, several warps:``
   * - Answers ahead
     - A fence sees two answers of one warp go out ahead of it, so the count
       of the bound does not hold
     - ``fence latency, several warps:``
   * - Wait explained
     - A fence takes longer than the answers ahead of it explain
     - ``fence latency, several warps:``
   * - Bound
     - A fence takes more than 21 cycles, the bound for twelve releasing
       warps
     - ``release fence latency above its bound``
   * - Target
     - A fence takes more than four cycles
     - ``release fence latency target missed``

The test misses the target and is the one entry of the known-failure list, for
the last check only. In the top-level suite (``make test``) it counted 16,891
fences over 30,165 cycles, with every response port busy in 81% to 83% of
them. One fence took more than four cycles, and the slowest took five. The
table gives how often each latency occurred, in cycles.

.. list-table:: Latency of ``test_target_fence_latency_warps``, seed 604
   :header-rows: 1

   * - Counted from
     - Fences
     - Cycles
   * - The last older acknowledgment
     - 16,835
     - 3: 16,683, 4: 152
   * - The acceptance
     - 56
     - 3: 44, 4: 11, 5: 1

Of the fences, 14,916 saw no answer of another warp ahead of them and 1,975
saw one. The shortest store round trip was 15 cycles, far longer than any
wait. The five-cycle fence was accepted 15 cycles after its acknowledgment,
a cycle after a fence of another warp that still had a store in the
checker's queue. That store left, and the checker offered the older fence
first. When the five-cycle fence reached the scope engine, a third warp's
fence was ready through the express pick, so it went into the table instead
of taking the direct pick, and it answered a cycle later. Its bound was six
cycles.

Unit suites
-----------

Every unit has a cocotb testbench on Verilator in a folder of ``dv/unit``,
with a short ``run.py`` that names the sources, the top module and the test
modules. All go through ``dv/unit/runner.py``, which builds with
``--assert``, ``--x-assign unique`` and ``--x-initial unique``, runs with
``+verilator+rand+reset+2``, counts the cases of the cocotb results file and
prints ``<unit>: N passed, N failed``. A unit fails when a test failed, no
test ran or the simulator left no results. One unit runs with

.. code-block:: sh

   python3 dv/unit/<unit>/run.py --build <folder> [--test <name>] [--seed <n>] [--size RL_LAYOUT]

===========  ========================================================  =====
Unit         Top                                                       Tests
===========  ========================================================  =====
``common``   ``rl_arb_rr_age`` with four inputs and age limit 16,      3
             against a cycle model
``xbar``     ``rl_xbar``                                               5
``l1``       ``tb_l1``, with the tile tests (``test_l1``) and the      28
             scope engine tests (``test_scope``)
``l2``       ``tb_l2_bank``                                            37
``l2_mshr``  ``tb_l2_mshr``                                            12
``l2_wt``    ``tb_l2_wt``                                              6
``atom``     ``rl_l2_atom``, against softfloatpy and a Python model    8
``csr``      ``tb_csr``, against a cycle model of the register block   15
``sys``      ``tb_sys``                                                13
===========  ========================================================  =====

The Verification sections of the unit notes describe their suites (L1 tile,
Scope engine, Crossbar, L2 miss handling for ``l2_mshr`` and ``l2_wt``,
Atomic ALU, System-scope unit) and so does the Unit tests section of the L2
bank pipeline note.

``make test-units`` runs every unit at the product sizes, and the ``l1`` and
``l2`` suites once more at the ``RL_LAYOUT`` sizes that ``make pnr`` lays
out, with the counts read from ``rl_pkg`` by ``dv/unit/sizes.py``. At those
sizes the banks cannot cover a 200-cycle memory, so ``test_stream`` of the
``l2`` suite holds that build to the lower figures it measured (L2 bank
pipeline note, Unit tests). No unit test is an expected failure. The ``l2``
suite also builds at the ``RL_FORMAL`` sizes (``--size RL_FORMAL``, not part of
``make test``), where a tile has two response credits a bank. Two credits
cannot carry the product's rates, so ``test_hit_bandwidth``, ``test_stream``,
``test_atomic_chain`` and ``test_atomic_throughput`` are skipped in that build.
CI runs the unit suites at the product sizes only, inside ``make coverage``,
so the ``RL_LAYOUT`` runs belong to ``make test`` alone.

Coverage
--------

``make coverage`` builds every unit testbench and the top-level testbench
again with ``--coverage-line --coverage-user``, runs every unit test and every
top-level test, and merges their ``coverage.dat`` files with
``verilator_coverage`` into ``build/coverage``, with an lcov file and
annotated sources. ``dv/coverage/report.py`` counts the files under ``rtl``
only and prints a table per file, the exclusions, the cover points and the
lines and branches that no test reached.

A line is covered when any Verilator point on it was hit (a statement block,
an arm of an ``if``, a ``?:`` or a ``case``). The branches are the ``if`` and
``else`` arms (an ``if`` without ``else`` has an empty one), both arms of
every ``?:`` and every ``case`` arm. Counts are added over every instance,
parameter set and testbench, so a branch taken in one bank or in one unit
testbench is covered. Continuous assignments and concurrent assertions carry
no points, and toggles and expression terms are not measured.

The target prints its figures in every case and fails when lines or branches
are under 90%, when a unit or top-level test left no data, when an RTL file
with procedural code has no points, when a line of the data, lcov file or
exclusion list cannot be parsed or the lcov file and the data disagree, when
an exclusion matches nothing, when a cover point has no data, a count of 0 or
no label, or when a suite fails. The top-level suite runs through
``run_tests.py`` with the same known-failure rule, so a listed test fails the
step unless its failure is the listed assertion within its bound.

==========================================  ======================  ====================
Build                                       Lines                   Branches
==========================================  ======================  ====================
Every unit suite and the top-level suite    3,528 of 3,532 (99.9%)  1,077 of 1,079 (99.8%)
==========================================  ======================  ====================

These figures are from the ``make coverage`` step of the run of ``bash
.ci/run`` under Measured times, in which every unit test and every
top-level test passed except the listed known failure
``test_target_fence_latency_warps``, whose data counts as well. The
uncovered lines are in ``rl_l2_pipe_replay`` (lines 170, 171, 174 and 175,
and the two ``if`` branches above them), which wake a replay entry whose
MSHR installs in the cycle of the entry's update or the cycle before.

``dv/coverage/exclusions.tsv`` lists code that no test can reach, a row each
with the file, a line range (``N`` or ``N-M``) or one branch (``N:kind``) and
the reason. A row must move with its code, and the report prints the first
excluded line of each row so that a stale row is easy to spot.

================================================  ==================================================
Code                                              Reason
================================================  ==================================================
Write decode default arm (``rl_csr``)             A write reaches the decode only when it was not
                                                  refused, and every writable register has its own
                                                  arm
System-acquire state default arm (``rl_scope``)   The state register is reset and only loaded with
                                                  its three states
Pseudo-LRU pick ``if`` arm (``rl_l1_lookup``)     Verilator 5.052 places the counter of an ``if``
                                                  arm that ends in ``return`` after the return, so
                                                  it reads zero. The arm is taken, because the
                                                  ``?:`` inside it counts on every pass
Same-warp fence check (``rl_l1_check``)           Assertion support only. It is set when two fence
                                                  registers hold fences of one warp, which the CU
                                                  contract rules out
================================================  ==================================================

Cover points
~~~~~~~~~~~~

The cover points are the corner cases of the requirements and other events
that a test must reach. They sit in three checker modules bound into every
instance of a design module (``rl_cover_tile`` into ``rl_l1``,
``rl_cover_bank`` into ``rl_l2_pipe``, ``rl_cover_top`` into ``rl_top``), so
the RTL carries none, and only the top-level tests count for them. A point
counts once for every clock edge at which it holds, added over instances.
``report.py`` takes the counts from the merged data, because
``get_coverage()`` reads 0 in Verilator, and prints each point's count and the
tests that hit it. The points read internal signals by hierarchical path
(``u_core.u_mshr`` in the tile, ``u_stage.p3_r`` in the bank, and signals of
``rl_scope``, ``rl_xbar_req_bank`` and the atomic ALU), so a renamed instance
or signal breaks the build of the top-level testbench rather than a point.

=================================  ========================================================
Cover point                        Holds in a cycle when
=================================  ========================================================
``c_acquire_clear_meets_fill``     An acquire clears the L1 while an MSHR still fetches a
                                   sector that is not yet stale
``c_acquire_load_meets_fill``      A load-acquire passes P1 and invalidates a sector that
                                   an MSHR still fetches
``c_mshr_full_merges_full``        All 32 MSHRs of a tile are in use and one has all eight
                                   merge slots taken
``c_reset_mshr_full``              Reset is asserted in that state
``c_l1_fill_error``                A fill with an error sector reaches an L1 MSHR
``c_l2_fill_error``                A fill with an error sector enters a bank pipeline
``c_replay_queue_full``            Fewer replay-queue entries are free than ``RQ_MARGIN``
                                   (5), so the bank takes no crossbar request
``c_wb_buffer_full``               Every write-back entry of a bank is reserved or holds a
                                   victim
``c_atomic_forward``               An atomic at P4 takes its old word from the atomic just
                                   ahead of it
``c_cas_meets_partial_victim``     An unanswered CAS is for a sector that is only partly
                                   valid in a dirty victim of its line waiting for its
                                   write response
``c_gen_wrap_stale_line``          After a bank's generation wrapped from 15 to 0, a scrub
                                   pass clears a window line of an older generation
``c_release_behind_full_queue``    A store of warp w is accepted while a store-release of w
                                   is parked and the crossbar queue to some bank is full
                                   with a store of w at its head
``c_window_change_under_traffic``  A ``WIN_CTRL`` write is held while a bank has window
                                   traffic in flight
``c_gen_advance_waits``            A generation advance waits because the next value has
                                   not been swept
``c_host_write_error``             A host write response with SLVERR or DECERR is taken
=================================  ========================================================

``test_coverage_fill.py`` holds three top-level tests for cases the other
suites rarely produce: a store found malformed only at its second beat, stores
of two CUs 0 to 119 cycles after a device load misses on their line, and
eight dirty victims of one L2 set that need the bank's four write-back
entries.

Formal proofs
-------------

``make formal`` runs SymbiYosys proofs of ten units at small sizes, each proof
a task of a ``.sby`` file in ``dv/formal``. Each unit has a harness that
instantiates it, asserts reset in the first cycle, assumes its input protocol
and states the properties as immediate assertions, because Yosys takes only
immediate assertions or a clocked ``assert property`` of one expression. The
RTL is read with ``SYNTHESIS`` defined, so its own concurrent assertions stay
with the simulations. Where an induction needs invariants on the unit's
registers, the harness states them as assertions on hierarchical references,
so they are proved too. Every unit has a cover task that shows the
assumptions still reach the interesting cases.

``dv/formal/run.py`` runs ``FORMAL_JOBS`` proofs at a time (``JOBS`` by
default), longest first, prints a line per proof with its kind and time, and
ends with ``formal: N passed, N failed``. A proof counts only when SymbiYosys
reports PASS, so a failed assertion, an error, an induction that does not
close, an unreached cover or a time-out (``FORMAL_TIMEOUT``, 1,800 s) fails
the target. One proof runs with
``python3 dv/formal/run.py --build <folder> --only <proof>``.

================================  ==============================================  ====================
Proof                             Unit and size                                   Engine and kind
================================  ==============================================  ====================
``fifo_depth3``, ``fifo_depth4``  ``rl_fifo``, ``WIDTH`` 2, ``DEPTH`` 3 and 4     abc pdr
``arb_age3``, ``arb_age16``       ``rl_arb_rr_age``, ``N`` 4, ``AGE_LIMIT`` 3     abc pdr
                                  and 16
``sys_gen_safety``                ``rl_sys_gen`` as built (``GEN_LATENCY`` 4,     smtbmc yices,
                                  ``GEN_SETTLE`` 8)                               k-induction depth 6
``sys_gen_safety_small``          ``rl_sys_gen``, ``GEN_LATENCY`` 1,              smtbmc yices,
                                  ``GEN_SETTLE`` 2                                k-induction depth 6
``sys_gen_progress_small``        as above                                        abc bmc3, depth 64
``xbar_req_bank``                 ``rl_xbar_req_bank`` as built (four sources,    abc pdr
                                  queues of four)
``xbar_rsp_port_small``           ``rl_xbar_rsp_port``, ``DEPTH`` 3,              abc pdr
                                  ``AGE_LIMIT`` 3
``l2_wt``                         ``rl_l2_wt`` as built (eight entries)           smtbmc yices,
                                                                                  k-induction depth 8
``scope_safety``                  ``rl_scope`` at ``RL_FORMAL`` (two warps, four  abc pdr
                                  L1 MSHRs), ``STALL`` 1
``scope_bound``                   as above, bound of 11 cycles                    abc bmc3, depth 32
``scope_fair``                    ``rl_scope`` at ``RL_FORMAL`` with three warps  abc pdr
                                  (``RL_FORMAL_FAIR``), ``STALL`` 1
``l2_pipe_replay``                ``rl_l2_pipe_replay`` at ``RL_FORMAL`` widths,  smtbmc yices,
                                  ``DEPTH`` 4 (six at ``RL_FORMAL``)              k-induction depth 4
``l2_pipe_replay_progress``       as above, bound on passes over a ready entry    smtbmc yices, bmc,
                                                                                  depth 24
``l1_mshr``                       ``rl_l1_mshr`` with ``rl_l1_fill`` at           abc pdr
                                  ``RL_FORMAL`` (four MSHRs, two merge slots,
                                  four sets)
``l2_mshr``                       ``rl_l2_mshr`` with its table, read side, fill  abc pdr
                                  storage and write-back buffer at ``RL_FORMAL``
                                  (four MSHRs, two write-back entries, four
                                  sets)
``l2_mshr_bursts``                as above, burst and read ID properties          abc bmc3, depth 13
Ten cover tasks                   one a unit (``<unit>_cover``,                   smtbmc yices, cover,
                                  ``sys_gen_cover_small``)                        depth 12 to 50
================================  ==============================================  ====================

Of the 28 tasks, 14 run in prove mode and are unbounded, ten by abc pdr and
four by k-induction. Four run in bmc mode (``sys_gen_progress_small``,
``scope_bound``, ``l2_mshr_bursts``, ``l2_pipe_replay_progress``) and hold
only to their depth. The other
ten are cover tasks, which only show that their events are reached within
their depth and prove no property. The properties of each proof are:

* **FIFO.** The count, empty, full and head match a reference queue, so no
  entry is lost, duplicated or reordered. Depth 3 checks a pointer wrap that
  is not a power of two.
* **Arbiter.** The grant is one-hot or zero, only to requesters, present
  whenever there is a request, and named by ``o_grant_idx``. When a request is
  held until its grant and ``i_advance`` comes at most one cycle late, a held
  request waits at most 8 cycles with ``AGE_LIMIT`` 3 (reached by the cover
  task) and at most 7 with ``AGE_LIMIT`` 16. A requester that drops its
  request, as a crossbar source does when its room falls, is not covered.
* **Generation counter.** For one value the solver picks, G only moves to G+1
  and only to a free value, a sweep starts only when every bank has ended the
  last one, and a done goes once to a requesting tile, exactly
  ``GEN_LATENCY`` + 1 cycles after the first cycle that shows the G of a move
  made while the request was pending. A value is free
  again once a sweep that started after it was last current has ended in all
  four banks while no bank held it. The banks must raise a held bit for value
  g no later than ``GEN_SETTLE`` cycles after ``o_gen`` last showed g, which
  is a timing rule of the design. With sweeps of at most 4 cycles and holds of
  at most 40, no request waits more than 16 cycles for its done in the first
  64 cycles after reset, which include a wrap and blocked advances.
* **Crossbar request side.** The beats of one source picked by the solver
  reach the bank in push order, which rules out loss, duplication and
  reordering, and at most five are held.
* **Crossbar response port.** While a queue holds beats, at most ``PASS`` =
  ``AGE_LIMIT`` + 2 beats of other queues are loaded before it is popped, and
  a followed beat leaves unchanged within (``PASS`` + 1) x ``DEPTH`` + 1
  cycles in which the tile does not stall the port (19 at the proved sizes).
* **Write-through unit.** AWs leave in push order, an acknowledgment is
  offered exactly while an unacknowledged B has returned, acknowledgments
  carry the responses in push order with their own B's error, and at most
  eight writes are inside. The B errors alternate with the B's number from a
  start the solver picks, so that neighbouring writes carry different errors.
* **Scope engine.** The harness counts stores in flight per warp and epoch,
  and the solver decides whether each acknowledgment belongs to a store older
  or younger than the warp's release. A release fence answers, and a parked
  release is offered to the pipeline, only once no older store or atomic of
  its warp is unacknowledged. Every counter equals its stores in flight, so
  none overflows or underflows while at most 255 are in flight, and a warp has
  at most one release pending. A release that may go completes within 11
  cycles (``scope_bound``). When a release may go is defined in Scope engine,
  Fences and Parked releases. Every scope task, fairness included, takes the
  pipeline's ready as at most one cycle late (``STALL`` 1), because the
  harness has one stall setting and a bound in cycles needs a pipeline whose
  lateness is bounded.
* **Scope engine fairness.** At three warps, while a warp's fence is ready,
  its parked access is ready or its fence waits for the advance, other warps
  are served at most twice ahead of it, and at most three advances for held
  response beats start while a fence waits. For parked accesses and advances
  every other warp is thus served at most once, while for fences the express
  pick can put one warp ahead twice (Scope engine, Fences). The parking
  register file is then past the flop limit of ``rl_ram_1r1w``, so the task
  reads a model of the register-file macro with the eight rows it uses.
* **Replay queue.** Inside a small model of P0 to P3, the free count matches
  the entries in use, a new entry never lands on one in use, a pick names an
  entry in use and not in flight with the line and tag it arrived with, every
  outcome at P3 is for an entry in flight, and entries of one line are
  released in arrival order (a follower while every older entry of its line
  is in flight, one of them in P1). The output free count is the count or,
  while a turn starves, zero. ``l2_pipe_replay_progress`` adds, with credits
  chosen by the solver, that a ready chain head is passed over by at most
  twice ``DEPTH`` plus one (nine) picks of its own tile.
* **L1 MSHR file and fill stage.** No fill makes valid a sector invalidated
  after its entry was allocated, a fill writes only an allocated entry into
  the set and way of its line, a replay comes only after every beat of its
  fetch and names its line and way, an entry retires only once all its loads
  are answered, and one load picked by the solver is answered at most once,
  from its own entry, with its warp, line and sectors.
* **L2 MSHR file.** Through its ports only, with lines drawn from eight (two
  sets of four tags), an
  allocation takes an entry that is not alive, the lookup hits exactly the
  live lines, every fill is the first of its entry with its line, way, window,
  generation and at least the sectors asked for, and a write-back entry is
  reserved only when free, sends its own ID and line, and is released exactly
  once in the cycle after its B. ``l2_mshr_bursts`` adds that read IDs carry
  their own live entry and bank, at most two bursts are open on an ID, and a
  fill comes only after every burst of its entry has returned.

Assertions in the RTL
~~~~~~~~~~~~~~~~~~~~~

The properties that a module can state on its own are also concurrent
assertions at its end, with any bookkeeping beside them under ``ifndef
SYNTHESIS``. They run in every unit and top-level test, because both runners
build with ``--assert``.

Every assertion is disabled while ``i_rst_n`` is low, and an evaluation over
several cycles (``|=>``, ``##1``) that includes a reset edge is dropped with
it. A check that compares with the previous cycle in its first cycle
(``$past``, ``$stable``, ``$rose``, ``$fell``) would still see the cycle
before the reset edge right after a reset of one cycle. Such checks therefore
have ``past_valid_r`` in their antecedent, a register of the module's own
under ``ifndef SYNTHESIS`` that is low in the first cycle after reset. It sits
in the antecedent rather than in the disable condition because a disable
condition uses current values, not sampled ones, and would already see the
register high in that cycle.

================================  ========================================================
Module                            Assertions
================================  ========================================================
``rl_fifo``                       ``a_ref_count``, ``a_ref_order``
``rl_xbar_req_bank``              ``a_source_order``
``rl_xbar_rsp_port``              ``a_queue_served``
``rl_l2_wt``                      ``a_aw_order``, ``a_ack_order``
``rl_l2_pipe_replay``             ``a_alloc_free``, ``a_pick_waiting``, ``a_pick_order``,
                                  ``a_claim_ready``, ``a_claim_alone``, ``a_pass_bound``
``rl_scope``                      ``a_fence_after_acks``, ``a_park_after_acks``, counter
                                  overflow and underflow
``rl_l1_mshr``, ``rl_l1_fill``    ``a_fill_fresh``, ``a_merge_placed``, ``a_answer_once``,
                                  ``a_retire_answered``, ``a_install_fresh``,
                                  ``a_failed_unwritten``
``rl_l2_mshr``, ``rl_l2_wb``      ``a_alloc_quiet``, ``a_ar_live``, ``a_host_ar_live``,
                                  ``a_fill_once``, ``a_free_room``, ``a_reserve_unheld``,
                                  ``a_aw_unique``, ``a_release_once``, ``a_release_due``
================================  ========================================================

The scope engine's bound and counter exactness rest on the harness (two
warps, a pipeline at most one cycle late, reference counts), so they have no
assertion in the module.

What is not proved
~~~~~~~~~~~~~~~~~~

* Generation-counter progress is bounded to 64 cycles at the small setting,
  because that task runs without the helper invariants an induction would
  need. The arbiter proofs assume requests held until their grant and an
  advance at most one cycle late.
* The crossbar request proof covers one bank input and the order within a
  source, not fairness between sources or the back-to-back delivery of a
  store's two beats. The response port is proved at a queue depth and age
  limit of 3, not at the built depth of 6 and age limit of 16. At the built
  age limit PDR gave no result within seven minutes in a run by hand.
* The write-through proof does not look at W data, strobes, the lookup port
  or the error event, and it checks the B errors of an alternating pattern
  only.
* The scope engine's bound is shown to depth 32, for two warps and without
  system-scope acq_rel fences, and its fairness as a count of warps served
  ahead rather than cycles. Its safety and fairness proofs hold only for a
  pipeline at most one cycle late (``STALL`` 1). That at most 108 stores of
  one warp are in flight is a count of the block's queues and entries,
  checked in simulation by ``a_count_overflow`` and
  ``test_system_one_warp_stores_held``.
* The replay queue is proved at four entries, two fewer than at the
  ``RL_FORMAL`` sizes, and the scope engine and both MSHR files at the
  ``RL_FORMAL`` sizes only. The replay queue's bound on passes over a ready
  entry holds only to depth 24 in the proofs, and at every size as
  ``a_pass_bound`` in simulation. An unbounded proof would need invariants
  that tie each entry's count to its tile's pointer and claim.
* Neither MSHR proof shows progress, so a fill or replay that never comes is
  not caught. The L1 proof does not look at data and takes a sector as valid
  when the fill stage installs it. The L2 burst properties are bounded to 13
  cycles, because an unbounded proof would need invariants on the burst
  counts and host beat queue that a port-only harness cannot state. The
  unbounded ``l2_mshr`` proof still answers reads from the harness's model of
  at most two bursts a read ID, which only the bounded task and
  ``a_ar_live`` and ``a_host_ar_live`` in simulation check. Fill data, error
  bits and error events are not looked at, and a host beat counts as
  returned once the host queue has taken it.

Faults were planted by hand in copies of most of these units while the
harnesses were written, and each failed its proof. Those runs were made once,
on earlier sources, and belong to no target.

``dv/formal/equiv.py`` proves a unit of the working tree equivalent to the same
unit at an earlier revision, with the RAM wrappers as black boxes and every
output and register paired by name (``equiv_make``, ``equiv_simple``). No
target runs it. It was run by hand when logic moved into ``rl_l1_xreq``,
``rl_l1_data`` and ``rl_l2_pipe_stage`` (Synthesis and timing, Blocks), and
proved ``rl_l1_core`` at the product sizes and ``rl_l2_bank`` at the
``RL_LAYOUT`` sizes unchanged. It was run again when the read, merge,
forward and retire decisions of ``rl_l1_lookup`` left out the stall terms
(Synthesis and timing, Seam budgets), and proved the module at the product
sizes equal to its form before that change.

Planted faults
--------------

Each row of ``dv/mutants/mutants.tsv`` is one RTL line drawn at random (seed
``rillet``) with a one-token fault, such as ``==`` turned into ``!=`` or a
reset value of zero turned into one, and the unit test that must catch it.
Rows were committed before any run, and half are on control lines. ``make
mutants`` writes each row's file with its fault to a folder of its own and
runs the row's test on a build that takes the copy in place of the file. A row
is killed only when the test runs and fails on a check or the cycle watchdog.
A build error or a wall-clock time-out (1,200 s a row) is no kill, and the
target fails unless every row it runs is killed. It runs the rows of
``MUTANT_UNITS``, every unit but ``l2_wt``.

The 38 rows cover the common blocks, the crossbar, the L1 tile and scope
engine, the L2 bank, MSHR files and atomic ALU, the register block and the
system-scope unit. Row 20 is waived in ``waivers.tsv``, which may hold at
most two rows. Rows 33 and 35 cannot change what the block does and
are listed in ``equivalent.tsv``. ``make mutants`` runs neither waived nor
equivalent rows. ``dv/mutants/prove.py`` proves rows 33 and 35 equivalent
with eqy or the Yosys equivalence passes and is run by hand. The
README of ``dv/mutants`` gives the draws, the reasons and the proofs.

Netlist checks
--------------

``make netlist`` runs outside CI on the netlists of one tile and one bank as
``make synth SYN_DESIGN=rl_l1`` and ``make synth SYN_DESIGN=rl_l2_bank``
leave them (``1_2_yosys.v``, before placement). It needs ``FLOW_HOME`` for the
ASAP7 cell models and Liberty files and fails when a netlist, the models or
the Liberty files are missing. ``NETLIST_L1_BUILD`` and ``NETLIST_BANK_BUILD``
name the two work folders (``SYN_BUILD`` by default), and ``NETLIST_TEST`` the
top-level tests (``test_l1_hit_miss`` and ``test_random_seed1`` by default).

``dv/netlist/run.py`` prefixes every netlist module with ``nl_`` and renames
the RTL of ``rl_l1`` and ``rl_l2_bank`` to ``rl_l1_rtl`` and
``rl_l2_bank_rtl``. A module with the original name and header instantiates
the netlist where ``CU`` (``BANK``) is 0, the value it was synthesized with,
and the RTL elsewhere, and stops the build if any other parameter differs. The
macros get models with the pins of their Liberty views, whose read data is
unknown in every cycle that follows no read. Two checks follow.

* **Reset from unknown state.** Icarus runs each netlist alone with the ASAP7
  cell models and every register and macro row unknown. Inputs are held at
  zero through 8 cycles of reset, then the readies go high, and the tile's
  ``i_init_done`` 66 cycles later. The 7 control outputs of the tile and 21
  of the bank are sampled from the second edge in reset to 200 cycles after
  it, and one unknown bit fails the check. So does a run in which no control
  output was unknown before the first edge, because it did not start from
  unknown state.
* **Top-level tests.** Verilator builds the top-level testbench with tile 0
  and bank 0 replaced by their netlists and runs the tests with the usual
  checks. Yosys first replaces every cell by its function from the ASAP7
  Liberty files (typical corner), because Verilator elaborates hundreds of
  thousands of cell instances very slowly, and the flip-flops come from
  ``rl_asap7_flops.v``, since the library's own models rely on specify blocks
  that Verilator ignores. A sequential cell missing from that file fails the
  mapping. The tile and top cover modules are left out, because their binds
  reach into ``rl_l1`` by instance path.

On the 1.0 sources ``make netlist`` (``JOBS=2``, on a machine shared with
layout runs) passed all four checks in 62 minutes, at most 8.2 GB. It was not
repeated on the present sources. Before
the first edge 5 of the tile's 7 control outputs and all 21 of the bank's were
unknown, and every one was known from the second edge in reset on.
``test_l1_hit_miss`` passed in 10 s and ``test_random_seed1`` in 184 s with
both netlists in place. Most of the time is the Verilator build of the
testbench with the two netlists.

Continuous integration
----------------------

``.ci/run`` installs ccache and GNU time, checks that Verilator,
``verilator_coverage``, slang, Yosys, SymbiYosys, ``yosys-abc``,
``yices-smt2`` and ccache are present, installs the Python packages of
``dv/requirements.txt`` in a virtual environment and runs ``make ci``. The
first five steps share no build and run side by side. The planted faults and
coverage follow one after the other, because each spreads its own simulations
over the machine. ``make coverage`` runs every unit suite and the top-level
suite, so it is the test step of CI and no model is built twice. Only the few
top-level tests of the ``RL_FORMAL`` sizes run in a step of their own and
without coverage. ``make model`` (Protocol models) and ``make netlist`` run
outside CI.

=========================  ==================================================  ==================
Step                       Runs at once                                        Own limit
=========================  ==================================================  ==================
``make lint``              Verilator and slang on the simulation and           none
                           synthesis builds, at the product sizes and at
                           ``RL_LAYOUT`` and ``RL_FORMAL``
``make elab``              One Yosys run                                       none
``make test-model``        One pytest run                                      none
``make test-top-formal``   The ``RL_FORMAL`` top-level build, then ``JOBS``    900 s a test
                           tests
``make formal``            ``FORMAL_JOBS`` proofs                              1,800 s a proof
``make mutants``           ``JOBS`` rows, one row of each testbench first      1,200 s a row
``make coverage``          ``COVERAGE_JOBS`` unit suites, then the top-level   900 s a top-level
                           build and ``COVERAGE_JOBS`` top-level tests         test
=========================  ==================================================  ==================

``JOBS`` is ``nproc`` unless given on the command line, and ``FORMAL_JOBS``
and ``COVERAGE_JOBS`` follow it. Every step runs even when an earlier one
failed and is stopped after ``CI_STEP_LIMIT`` seconds (5,400 by default). The
target ends with the wall-clock time, CPU time (user and system, every process
of the step) and result of each step, and fails when a step failed, was
stopped or did not run. Every Verilator build compiles through ccache, with
the cache in ``build/ccache``. A planted fault is built from the repository's
own files except its planted copy, so only the C++ files that differ are
compiled again.

The requirements (Verification and sign-off) aim at half an hour for CI once
every unit runs at the top level.

Measured times
~~~~~~~~~~~~~~

The table gives the step times of ``bash .ci/run`` on a clean clone of the
present sources, in seconds, wall and CPU time, with an empty ``HOME``. The
run used ``JOBS=3`` on a machine of eight cores and 24 GiB while one layout
ran beside it. Every step passed, and the whole script took 1,505 s
(25.1 min), with ``apt-get`` and the Python packages. The first five steps
run side by side, so their times overlap. A run on two cores was not made on
these sources. On the 1.0 sources two two-core runs beside heavier load took
63.9 and 65.0 minutes.

======================  ===================
Step                    Wall, CPU
======================  ===================
Lint                    58, 72
Elab                    52, 36
Model self-tests        6, 5
RL_FORMAL top level     133, 261
Formal                  403, 772
Planted faults          162, 666
Coverage                925, 2,499
Total of ``make ci``    1,490, 4,311
======================  ===================

The longest proof was ``l2_pipe_replay_progress`` (206 s), then
``scope_fair`` (153 s).

System-scope unit (rl_sys)
==========================

``rl_sys`` sits between the register block, the four L1 tiles, the four L2
banks and the host manager port. It keeps the window generation G and decides
when a system-scope acquire may move it on, it tracks which generation values
are free to use again and starts the banks' scrubber sweeps, it shares the
host port among the banks, and it hands the window registers from ``rl_csr``
to the banks and reports back when a held ``WIN_CTRL`` write may finish. The
rules it follows are the ones of the interface specification (Host port and
system scope) and of the architecture description (System scope and host
window).

The unit has three parts. ``rl_sys_gen`` holds the generation, the advance
handshake, the reuse bookkeeping and the sweep control. The host port
arbitration and routing is ``rl_mem_mux``, the multiplexer that also puts each
pair of banks onto a DRAM port, here with four sources and the 7-bit host IDs
(see the L2 miss handling note, DRAM port multiplexer). ``rl_sys`` itself
registers the window registers, computes the idle report and merges the
write-through errors. Everything it sends to the banks comes from flops.

Generation advances
-------------------

A tile that runs a system-scope acquire raises ``o_sys_acq_req`` and holds it
until it sees a one-cycle ``i_sys_acq_done``. We call a request *pending* when
it is high and not yet part of an advance. When some request is pending, no
advance is in flight and G+1 is free, G moves to G+1 at the next edge and
every pending request joins that advance as one batch. The batch is answered
``GEN_LATENCY`` + 1 cycles after G became visible, with one done pulse to each
tile of the batch in the same cycle. A request that rises after G moved is not
part of the batch. It waits until the batch has been answered and then asks
for the next advance.

The delay covers the path from our output flop to the decision at a bank's P2.
``o_gen`` is the G register itself, and a bank may register it once at its
input and compute stale flags at P1 that P2 uses. Four cycles cover those two
stages with room to spare, and an acquire is rare enough that the extra cycles
do not matter.

For example, tiles 0 and 2 raise their requests in cycle 10. G moves from 5 to
6 at the edge that starts cycle 11, and both tiles see their done in cycle 16.
Tile 1 raises its request in cycle 12, after the move, so it waits and G moves
to 7 at the edge that starts cycle 17.

A tile drops its request in the cycle after its done, so the done cycle itself
is never taken as a new request. The done pulse goes only to tiles whose
request is high, which ``rl_scope`` checks with its own assertions.

Reuse of generation values
--------------------------

Every value is in one of four states. A value is *current* while it is G.
When G moves on, the old value becomes *retired*. A retired value becomes
*clean* once no bank holds it (the OR of the banks' ``i_gen_held`` bit is low)
and ``GEN_SETTLE`` cycles have passed since the last move, so that an
allocation made under the old value by a pass still in flight has had time
to show up in ``i_gen_held``. A clean value becomes *covered* when a sweep
starts, and it is *free* again when that sweep has ended in all four banks.
After reset every value except 0 is free, because the tag walk has cleared
every line.

The settle time is a contract with the banks. A bank must raise its held bit
for g no later than ``GEN_SETTLE`` cycles after the last cycle in which
``o_gen`` showed g. With the held bit one cycle later, a bounded run of the
generation harness at its small setting found a 47-cycle trace in which G
moves to a value that is not free. That run raises the harness's
``HELD_LAG`` above ``GEN_SETTLE`` and is not part of ``make formal``, whose
proofs keep the two equal. In the banks the held bit rises in the cycle after
the allocation at P2, which takes ``o_gen`` without a register, so it shows at
most one cycle after ``o_gen`` last showed g.

.. list-table:: Value bookkeeping in ``rl_sys_gen``
   :header-rows: 1

   * - Register
     - Bit g is set while
   * - ``retired_r``
     - g has been current and is not yet free
   * - ``clean_r``
     - g is retired, settled and held by no bank
   * - ``covered_r``
     - g was clean when the running sweep started

A sweep starts when no sweep runs and some retired value is clean. We pulse
``o_sweep_start`` to all four banks, collect each bank's ``i_sweep_done``
pulse, and when all four have come the covered values are free. A sweep that
would cover no value is not started, because it could not free anything. A
value whose host fetch is still outstanding therefore waits for the fetch to
finish, and then for one sweep that starts after that.

An advance that finds G+1 not free waits. While it waits ``o_advance_wait``
(``SCRUB_STATUS`` bit 8) and ``o_scrub_urgent`` are high, and the banks give
their scrubber priority over replays and new requests, so the running or next
sweep ends in a few hundred cycles.

Design review case R3 is the reason for the held bits. Suppose a slow host
fetch is allocated under G = 3 in the cycle that G moves to 4. The bank
reports the holder a few cycles later, which the settle time covers, so 3 is
never marked clean while the fetch is outstanding. When G comes round to 2
and an acquire asks for 3, the advance waits with the urgent flag up until the
fetch has installed its line, the held bit has fallen, and a whole sweep that
started after that has ended. That sweep clears the line the fetch installed.

Host port
---------

Every channel of the host port passes one register slice, so the port's
valids and payloads come from flops and a full channel moves one beat a cycle.

.. list-table:: Host channels
   :header-rows: 1

   * - Channel
     - Handling
   * - AR
     - Age-aware round robin (``rl_arb_rr_age``) over the four banks' ARs, the
       winner loaded into the slice
   * - AW
     - Round robin as for AR. The granted bank is pushed into a four-entry
       order FIFO, and AW is refused while that FIFO is full
   * - W
     - Taken only from the bank at the head of the order FIFO, until its beat
       with WLAST, which pops the FIFO. Beats of two bursts never interleave
   * - R
     - Taken into the slice and offered to the bank named by RID bits 6 and 5
       (``o_bank_r_valid`` is one-hot, ``o_bank_r`` is shared)
   * - B
     - As for R, by BID bits 6 and 5

RREADY and BREADY are high while the slice is empty or its beat is taken by
its bank in the same cycle, so they are high in normal operation and follow a
bank's ready only while that bank holds its beat back. Every ready output is
low while reset is asserted.

A W beat can reach the host before its AW has been accepted there, which AXI
allows. It never reaches the host before its AW is valid, because the order
FIFO gets its entry in the cycle the AW is loaded into the slice.

Window registers, hold and idle
-------------------------------

The window base, limit, enable and hold bits from ``rl_csr`` are registered
once and sent to all four banks. The hold toward the banks then stays up for
two more cycles after its register falls. A bank decodes the window at P1 and
decides at P2, so without that tail a pass decoded under the old enable in the
cycle before the change would be decided just after the hold fell, and a
window store could start a write-through after the window was switched off.
``test_window_disable_under_traffic`` (``make test``) exercises that case.

``rl_csr`` holds a ``WIN_CTRL`` write with ``o_window_hold`` until we report
``o_window_idle``. We report idle only when the hold has been high for
``HOLD_SETTLE`` (6) cycles and every bank's ``i_window_busy``, registered
once, is low. The count covers the path from the hold to the last window pass
a bank can decide without seeing it:

.. list-table:: Hold to idle, cycles after ``rl_csr`` raises the hold
   :header-rows: 1

   * - Cycle
     - Event
   * - 1
     - Our hold register reaches the banks
   * - 2
     - A bank's input register has the hold, and P2 decides no new window
       traffic from here on. A pass decided in cycle 1 is in P3
   * - 3
     - That pass shows in the bank's busy output, if the bank registers it
   * - 4
     - Our busy register shows it
   * - 6
     - Earliest idle report. Two cycles are spare, and one of them covers a
       bank that checks the hold at P1 rather than P2

Idle is low in the cycle the hold rises, as ``rl_csr`` requires, and it drops
with the hold. The write to ``WIN_CTRL`` then completes two cycles after the
idle report, so a write with no window traffic takes eight cycles.

Errors
------

A bank reports a write-through error (cause ``HOST_WRITE``, line address) on
``i_wt_err_valid`` and ``i_wt_err``. We register the four inputs, pick the
reporting bank and pass the event to ``rl_csr`` as its system source two
cycles after the bank raised it. The host port returns at most one B a cycle,
so at most one bank reports in a cycle. An assertion checks this, and the
lowest bank would win if it were broken.

Ports
-----

.. list-table:: Ports of ``rl_sys``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_window_base``, ``i_window_limit``, ``i_window_enable``
     - in
     - Window registers from ``rl_csr``
   * - ``i_window_hold``, ``o_window_idle``
     - in, out
     - Held ``WIN_CTRL`` write and its release
   * - ``o_generation``, ``o_sweep_active``, ``o_advance_wait``
     - out
     - ``GENERATION`` and ``SCRUB_STATUS`` for ``rl_csr``
   * - ``i_sys_acq_req``, ``o_sys_acq_done``
     - in, out
     - Advance handshake, one bit per tile
   * - ``o_window_base``, ``o_window_limit``, ``o_window_enable``,
       ``o_window_hold``
     - out
     - Registered window registers, to every bank
   * - ``i_window_busy``
     - in
     - A bank has window traffic decided, queued or outstanding
   * - ``o_gen``
     - out
     - Current generation G, to every bank
   * - ``o_sweep_start``, ``i_sweep_active``, ``i_sweep_done``
     - out, in, in
     - Sweep start pulse to every bank, and each bank's progress
   * - ``o_scrub_urgent``
     - out
     - An advance waits for a free value
   * - ``i_gen_held``
     - in
     - Per bank, bit g: a window MSHR allocated under g is not released
   * - ``i_wt_err_valid``, ``i_wt_err``, ``o_err_valid``, ``o_err``
     - in, out
     - Write-through errors, merged toward ``rl_csr``
   * - ``i_bank_ar*``, ``o_bank_r*``, ``i_bank_aw*``, ``i_bank_w*``,
       ``o_bank_b*`` and their readies
     - both
     - Each bank's host channels, IDs already carrying the bank
   * - ``o_host_*``, ``i_host_*``
     - both
     - The host manager port

.. list-table:: Parameters
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``GEN_LATENCY``
     - 4
     - Cycles after a move before the batch is answered, less one
   * - ``GEN_SETTLE``
     - 8
     - Cycles after a move before a low held bit is trusted
   * - ``HOLD_SETTLE``
     - 6
     - Cycles of hold before a low busy is trusted
   * - ``ORDER_DEPTH``
     - 4
     - AW grants whose W bursts have not all passed (in ``rl_mem_mux``)

Assertions
----------

``rl_sys_gen`` checks that G only moves to a free value, that the current
value is never marked retired, that covered values are clean and clean values
retired, that a done goes only to a requesting tile, that requests are held
until their done, and that sweep done pulses come once per bank and only while
a sweep runs. The host port's ``rl_mem_mux`` checks the AXI rules on the
host port (valid held, payload stable), the same rules on what the banks
present and on what it offers them, that a bank's AR and AW IDs name the
bank, one grant a channel, that W follows the AW order without interleaving,
and that readies and valids are low in reset. ``rl_sys`` checks the idle
report against the hold, the window freeze while enabled, that the enable
only changes under a hold, and the single write-through error a cycle.

Verification
------------

The unit testbench in ``dv/unit/sys`` drives ``rl_sys`` through a wrapper
with flat vectors (``tb_sys``). Python models stand in for the tiles (level
requests as ``rl_scope`` makes them), the banks (sweeps of random length,
held bits from allocations made with the generation the bank saw two cycles
earlier and reported one cycle later), the banks' host channels, the host
(random readies, interleaved read data, write responses in order per ID,
injected SLVERR), and ``rl_csr``'s window registers and held write. An
independent bookkeeping of the reuse rule checks every move of G: the new
value must have retired before a sweep of all four banks that started after
its last held cycle and has ended. ``make unit-sys`` runs the tests.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Covers
   * - ``test_advance_shared``
     - Requests of three tiles share one move and one done cycle
   * - ``test_advance_late_request``
     - A request after the move waits for the next advance
   * - ``test_values_free_after_reset``
     - Fifteen advances need no sweep, the wrap to 0 waits for one, with the
       urgent flag up
   * - ``test_reuse_late_holder``
     - Design review R3: a holder of 3 reported after the move keeps 3 from
       coming back until it ends and a later sweep has ended
   * - ``test_advance_random``
     - Random acquires, holders and sweeps over about 40 wraps of G
   * - ``test_advance_slow_reporting``
     - Holders reported five cycles after the move, against the settle time
   * - ``test_host_reads``, ``test_host_writes``
     - Round robin, routing by ID, interleaved R, W in AW order, B routing,
       random gaps on both sides
   * - ``test_host_mixed_saturated``
     - All banks always busy on every channel, grant shares
   * - ``test_host_full_speed``
     - One W beat a cycle with every ready high
   * - ``test_hold_idle``
     - Held writes against banks with random window traffic, and the
       shortest held write
   * - ``test_error_merge``
     - Errors of every bank reach ``rl_csr`` in order with their address
   * - ``test_reset_mid_traffic``
     - Resets of one to four cycles during all of the above, readies and
       valids low in reset, normal operation afterwards
   * - ``test_reset_one_cycle``
     - Resets of one cycle with the window enabled and an advance in flight,
       then at random points of full traffic, and normal operation afterwards

The planted faults of ``make mutants`` are the rows of its fault table
(verification note, Planted faults). One of them is in this unit's own files,
in ``rl_sys_gen``: a batch is answered while its delay count is not zero, and
``test_advance_shared`` must catch it. Three more are in ``rl_mem_mux`` (the
W valid register set in reset, an OR in place of an AND in the W load
condition, the B valid register set in reset), and they run against the MSHR
file's tests.

Further faults were planted by hand and run once, and they are not part of
any target. Nine were in an earlier version of ``rl_sys_gen`` and ``rl_sys``
(settle time ignored, held bits ignored, unclean values covered, no answer
delay, done cycle taken as a request, sweep ended by one bank, short hold
count, busy ignored, wrong error source), and each was caught by the test
named for it. Three were in ``rl_mem_mux`` on the host port: W beats taken
from the bank the AW arbiter picks instead of the head of the AW order, R
routed by ID bits 5 and 4, and BREADY from any bank's ready.
``test_host_writes`` caught the first and the third (the latter through the
B stability assertion), and ``test_host_reads`` the second.

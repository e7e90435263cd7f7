Verification
============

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

Reset ends an epoch. Outstanding requests are forgotten, a response for one of
them fails, and memory starts again from ``read_memory``. Initial values are
read the first time a sector is touched, so a live view of the DRAM model can
be passed.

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

The model does not cover the DRAM and host ports, the registers or the
system-scope generation rules.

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
       acknowledged, a release fence answering early
   * - Other
     - CU contract, reset, allowed-value queries
   * - Random
     - Three legal runs of 1,500 cycles, one with a reset in mid-traffic, a
       relaxed run, and three faults that must be caught (stale L1 fill,
       reordered line, early release)

Run them from the repository root with
``python3 -m pytest -q dv/cocotb/test_model_unit.py``.

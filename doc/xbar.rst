Crossbar (rl_xbar)
==================

The crossbar connects the four L1 tiles to the four L2 banks with two
independent networks. Requests travel from tiles to banks through one virtual
output queue per source and bank, and responses travel back through one queue
per bank and destination tile. Neither network waits on the other, so
responses always drain, and a stalled bank or tile never blocks traffic that
does not need it.

The design is split into ``rl_xbar_req_bank`` (one per bank, holding the four
source queues for that bank) and ``rl_xbar_rsp_port`` (one per tile, holding
the four bank queues for that tile). ``rl_xbar`` only steers beats into the
right queues and carries the checks that span both.

Request network
---------------

A tile presents one beat with ``i_req_valid``, the target bank in
``i_req_bank`` and the beat in ``i_req``. The beat is accepted in a cycle where
``o_req_ready[src][bank]`` is high, and it goes into the queue of that source
and bank. The ready is the queue's not-full flag and never looks at valid. The
crossbar overwrites the ``src`` field with the source number, so whatever the
tile drives there is lost.

Each bank input has its own age-aware round robin (``rl_arb_rr_age``) over the
four sources. A source takes part when its queue has a beat and
``i_bank_rsp_room[bank][src]`` is high. Among those, a source whose head has
waited ``XBAR_AGE_LIMIT`` cycles in a row goes first, and otherwise the round
robin pointer decides. After a grant the pointer moves to the next source.

A store of two beats holds the bank input for its source from the first beat
to the last. While the lock is held, only that source's queue is read, even if
its second beat has not arrived yet. The second beat skips the room check,
because the bank reserved response room for the whole request when it took the
first beat. Beats of one request therefore reach the bank back to back, with
no other source in between.

The picked beat is placed in an output register in front of the bank, so
``o_bank_req_valid`` and ``o_bank_req`` come straight from flops. The register
is refilled in the cycle the bank takes its beat, so one beat a cycle can flow.
Note that the room bit is sampled when the beat is picked, one cycle before the
bank sees it. A beat whose room has dropped in between stays in the register
until the bank takes it.

For example, take bank 0 with the pointer at source 2. Source 0 has waited 20
cycles behind a stalled bank, and source 2 has just arrived. When the bank
frees up, source 0 goes first because it is aged, then source 2. Had source 0
waited only five cycles, source 2 would go first.

Response network
----------------

A bank sends at most one beat a cycle on ``i_bank_rsp_valid``, and ``dst``
selects the queue of the destination tile. The push is never refused. The bank
starts with ``XRSP_DEPTH`` credits per tile and spends one per beat, so the
queue cannot overflow.

Each tile port runs an age-aware round robin over its four bank queues and
moves one beat a cycle into its output register, from which ``o_rsp_valid`` and
``o_rsp`` are driven. The tile can stall the port with ``i_rsp_ready``, and the
beat then stays unchanged. Beats from one bank keep their order, while beats
from different banks can interleave. Each beat that leaves a queue returns one
pulse on ``o_bank_rsp_credit[bank][dst]``.

Timing rules
------------

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Beat accepted from a tile (valid and ready)
     - t
   * - Earliest cycle the beat is on ``o_bank_req``
     - t+2
   * - ``o_req_grant[src][bank]`` pulse after the bank takes a last beat in cycle t
     - t+1
   * - Earliest cycle a beat sent by a bank in cycle t is on ``o_rsp``
     - t+2
   * - ``o_bank_rsp_credit`` pulse for a response beat
     - the first cycle the beat is on ``o_rsp``

The grant is one cycle later than the bank's take because it is registered.
For the scope engine's load ordering this is safe, since a late grant can only
make a release wait one cycle longer.

Every output is a flop or a gated flop, so no output depends combinationally on
an input. ``o_req_ready`` is low while reset is asserted and in the first cycle
after it. Every queue is empty after reset, and every output is idle while
reset is asserted, from the first clock edge that sees it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_req_valid``
     - N_CU
     - Tile presents a request beat
   * - ``i_req_bank``
     - N_CU x BANK_W
     - Target bank of the beat
   * - ``i_req``
     - N_CU x xreq_t
     - Request beat, held until accepted
   * - ``o_req_ready``
     - N_CU x N_BANK
     - The queue of this source and bank has room
   * - ``o_req_grant``
     - N_CU x N_BANK
     - A bank took the last beat of one of this source's requests
   * - ``o_rsp_valid``, ``o_rsp``
     - N_CU, N_CU x xrsp_t
     - Response beat toward a tile
   * - ``i_rsp_ready``
     - N_CU
     - The tile takes the response beat
   * - ``o_bank_req_valid``, ``o_bank_req``
     - N_BANK, N_BANK x xreq_t
     - Request beat toward a bank, with ``src`` filled in
   * - ``i_bank_req_ready``
     - N_BANK
     - The bank takes the request beat
   * - ``i_bank_rsp_room``
     - N_BANK x N_CU
     - The bank can reserve a whole response toward this tile
   * - ``i_bank_rsp_valid``, ``i_bank_rsp``
     - N_BANK, N_BANK x xrsp_t
     - Response beat from a bank, never refused
   * - ``o_bank_rsp_credit``
     - N_BANK x N_CU
     - One beat left the queue of this bank and tile

Storage
-------

.. list-table::
   :header-rows: 1

   * - Queue
     - Count
     - Depth
     - Bits each
   * - Request, per source and bank
     - 16
     - ``XREQ_DEPTH`` (4)
     - 2,600
   * - Response, per bank and tile
     - 16
     - ``XRSP_DEPTH`` (6)
     - 3,246
   * - Request output register
     - 4
     - 1
     - 650
   * - Response output register
     - 4
     - 1
     - 541

Every queue is an ``rl_fifo`` of flops and stays under the 4,096-bit limit
for flop arrays. A source and bank can hold ``XREQ_DEPTH`` beats in its queue
plus one more in the bank's output register.

Assertions
----------

The modules check that no queue is pushed when full, that at most one queue is
read per bank and per port in a cycle, that a source is picked only with room,
that the lock holds until the last beat and no other source reaches a bank
inside a request, that grants follow a taken last beat, that credits match
pops one for one, and that both outputs and the tiles' requests stay stable
while stalled.

Verification
------------

The unit testbench in ``dv/unit/xbar`` is cocotb on Verilator, built with
assertions on and from random initial state. A reference model tracks every
queue from the ports and checks order per source and bank and per bank and
tile, nothing lost or duplicated, whole-request delivery, room at pick time,
grant and credit timing, queue capacity through ``o_req_ready``, that an idle
bank input or tile port had nothing it could pick, and that a waiting head is
passed over at most seven times while its room stays high.

.. list-table::
   :header-rows: 1

   * - Test
     - What it does
   * - ``random_traffic``
     - 10,500 cycles in seven phases of load, bank and tile backpressure, room
       drops, a hot bank, long gaps inside stores and room held low for two
       sources
   * - ``aged_source_served``
     - An aged head goes ahead of the round-robin pointer, and without aging
       the pointer order holds
   * - ``store_lock_across_gap``
     - A store whose second beat comes 20 cycles late keeps the bank locked
       while three other sources wait
   * - ``reset_under_traffic``
     - Three resets of three to five cycles under load, each followed by a
       request in the first cycle after reset
   * - ``reset_one_cycle_under_traffic``
     - Four resets of one cycle under load, each followed by a request in the
       first cycle after reset
   * - ``full_rate``
     - Every bank and port always ready, tiles issuing every cycle

``make unit-xbar`` runs them, and ``make test`` includes it. The seeds are
fixed, and ``XBAR_SEED`` overrides them. The request bank and the response
port also have SymbiYosys proofs in ``make formal`` (verification note, Formal
proofs).

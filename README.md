# Rillet-L2

Rillet-L2 is a scoped-coherence cache hierarchy for a four-compute-unit GPU
cluster, written in SystemVerilog for ASAP7 at 320 MHz. Each compute unit has a
32 KiB sectored write-through L1, a four-by-four crossbar connects the L1s to a
512 KiB four-bank 16-way write-back L2, and two AXI4 ports lead to DRAM. A
programmable host window is cached with generation tags and written through to
an AXI4 host port. An APB register block reports errors and counts traffic.

```
 CU0..CU3 request (valid/ready) / response (valid)
      |
 [rl_l1 + rl_scope]   32 KiB, 4-way, 32 B sectors, 32 MSHRs x 8 merges,
      |  x4           per-warp release and acquire tracking
      |   64 B beats    ^
 [rl_xbar]            16 request VOQs, 16 response queues, age-aware RR
      |                 ^
 [rl_l2_bank] x4      128 KiB, 16-way, P0..P5 pipeline, 32 MSHRs,
      |               48-entry replay queue, write-back buffer, atomic ALU
 [rl_mem_mux] x2   [rl_sys] -- AXI4 host port   [rl_csr] -- APB, o_irq
      |
 AXI4 DRAM port 0 (banks 0, 1)   AXI4 DRAM port 1 (banks 2, 3)
```

## Features in this release

- Compute-unit ports with 48 warps, 128 B coalesced accesses with sector and
  byte masks, 64 B response beats, and one error response for a malformed
  request.
- L1: workgroup-scope loads cached, device- and system-scope loads bypassed,
  write-through no-allocate stores that invalidate, 32 MSHRs with per-sector
  pending, stale and error flags, eight-warp merging, replays by way and a fill
  holding buffer.
- Scope engine in each tile: per-warp two-epoch store-acknowledgment
  counters, load ordering by crossbar grant, parked store-releases that let
  younger accesses pass and clear only the L1 sectors they write, fences that
  block their warp, round-robin service of ready fences and parked releases
  between warps, and workgroup, device and system acquires that clear the
  L1 and make pending fills stale (a system acquire advances the window
  generation in every bank first).
- Crossbar: per source and bank virtual output queues with age-aware
  round-robin and whole-request grants, grant reports to the tiles, and
  per-port response queues with credit-based room.
- L2 bank: sectored tags with per-byte valid masks, so partial writes allocate
  without a fetch (also when the victim is dirty), hazard detection with a
  48-entry replay queue, fetch and merge of missing bytes on a full read of a
  partial sector, 4-beat write-backs with strobes, and AXI read-error
  propagation.
- Atomics at the L2: 32- and 64-bit add, signed and unsigned min and max,
  and, or, xor, exchange and CAS, FP32 and packed FP16x2 add (round to nearest
  even, subnormals kept), one word forwarded from atomic to atomic so one
  address takes one atomic a cycle.
- Host window and system scope (`rl_sys`): window lines fetched from the host
  port and written through in order per bank, with each store acknowledged
  after its write response; a 4-bit generation per line advanced by every
  system-scope acquire, so old window lines are refetched whole; a scrubber
  per bank that clears stale lines in idle slots and takes priority while an
  advance waits; generation values reused only after a sweep that began once
  no fetch held them; eviction of lines whose window decode changed; a
  window-enable write held until the window traffic in flight has finished;
  host read and write errors reported.
- Registers: ID, host window base, limit and enable, sticky error status with
  the first error's cause and address, interrupt enable, and 64-bit counters
  (cycles, response beats per port, R and W beats per DRAM port, atomics per
  bank), with a C header in `sw/rl_regs.h`.

## Documents

- `doc/interface.rst`: ports, transfers, memory ordering, errors, reset and
  registers.
- `doc/architecture.rst` and the unit notes `doc/l1.rst`, `doc/scope.rst`, `doc/xbar.rst`,
  `doc/l2_pipe.rst`, `doc/l2_mshr.rst`, `doc/l2_atom.rst`, `doc/sys.rst`.
- `doc/protocol_models.rst`: the Rumur models and their counterexamples.
- `doc/design_review.rst`: review findings, fixes and covering tests.
- `doc/verification.rst`: testbench, reference model and tests.
- `doc/synthesis.rst`: flow, constraints and results.

## Running

The test command, which CI runs after installing the Python packages of
`dv/requirements.txt`:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the simulation and
synthesis builds), `make elab` (Yosys `read_slang`, no latch, loop, undriven or
multiply driven net), the reference-model self-tests, the SymbiYosys proofs
of `dv/formal` (`make formal`), the planted faults of `dv/mutants`, and
`make coverage`, which runs every unit testbench and the top-level cocotb suite
on Verilator coverage builds and fails below 90% of the RTL's lines or
branches, on a cover point that no test hit or on any failing test (`make
test` runs the same suites without coverage). Every step runs even when an
earlier one failed, and `make ci` ends with the wall-clock time, CPU time and
result of each step. Verilator 5.052,
slang, Yosys with `read_slang`, SymbiYosys with Yices and ABC, `verilator_coverage` and Python 3.11
are expected on the machine, and the Verilator builds go through ccache when it
is installed (`.ci/run` installs it with `apt-get`). On two cores, with other
jobs on the machine's other cores, `bash .ci/run` took 31.2 minutes on a clean
clone, against 120 minutes allowed in CI (see Verification, CI time). `make model` runs the Rumur models (Debian package `rumur`),
`make synth` the OpenROAD flow (`FLOW_HOME`) up to synthesis, and `make pnr` the
same flow through routing for one L2 bank and one L1 tile, all three outside CI.
`make pnr` lays out both units unit by unit, as thirteen blocks (the kept
modules of the bank and the tile, for example `rl_l2_mshr` or `rl_scope`), at
the reduced layout sizes of `rl_pkg` (`RL_LAYOUT`: 8 warps, 8 L1 MSHRs of 4
merges, 16 L2 sets, 16 L2 MSHRs, a 12-entry replay queue and shallower queues,
with every structure and width of the product). Even at those sizes a tile is
about 86,000 cells and a bank about 148,000, far past what one layout can route
on a 24 GiB machine (see Synthesis and timing, Layout). `make test` runs the
tile and bank suites at those sizes too.
`make netlist`, also outside CI, brings the synthesized tile and bank out of
reset from unknown state in Icarus and runs top-level tests with both netlists
in Verilator.

## Measured results

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| L2 hit bandwidth, four-sector bypass loads to resident lines, 20,000 cycles | at least 80% of 256 B/cycle | 90.8% | `make test` (`test_target_hit_bandwidth`) |
| Miss streaming, 1 MiB read, 200-cycle memory, worse DRAM port data-busy | at least 85% | 100% | `make test` (`test_dr11_streaming_misses`) |
| Fence latency, last older store acknowledgment to release-fence response, ports 86% busy | at most 4 cycles | 4 cycles | `make test` (`test_target_fence_latency`) |
| Hot-address FP32 atomic adds from four ports to one address | at least 0.9 atomics/cycle | 1.000 | `make test` (`test_target_hot_atomics`) |
| Atomic ALU alone, worst setup slack at the slow corner (loop) | 3.125 ns clock | +514 ps (+1,454 ps) | `make synth SYN_DESIGN=rl_l2_atom` |
| Whole top with the system-scope unit and the MSHR fixes, before the L1 clear pass, the L2 MSHR split and the shared AXI multiplexer: cells, macros, worst setup slack | 3.125 ns clock | 2,004,946, 268, +635 ps (tile scope engine, no failing endpoint) | `make synth` |
| `rl_l2_bank` with the L2 MSHR split, synthesized alone | 3.125 ns clock | 219,015, 39, +609 ps (no failing endpoint) | `make synth SYN_DESIGN=rl_l2_bank` |
| RTL line and branch coverage from the unit and top-level suites, 3 exclusions with reasons, and the 15 cover points of the test plan | at least 90% each, every cover point hit | 99.9% of lines (3,257 of 3,261), 99.8% of branches (997 of 999), 15 of 15 cover points hit | `make coverage` |
| `rl_l1` with round-robin fence and parked-release picks and turns at the CU port, synthesized alone: cells, macros, worst setup slack | 3.125 ns clock | 147,371, 28, +611 ps (scope engine, no failing endpoint) | `make synth SYN_DESIGN=rl_l1` |
| `rl_l1` at the layout sizes, synthesized alone (before the round-robin picks): cells, macros, worst setup slack | 3.125 ns clock | 86,068, 16, +798 ps | `make synth SYN_DESIGN=rl_l1 SYN_SIZE=RL_LAYOUT` |
| `rl_l2_bank` at the layout sizes, synthesized alone: cells, macros, worst setup slack | 3.125 ns clock | 147,980, 24, +746 ps | `make pnr PNR_DESIGN=rl_l2_bank`, synthesis step |
| Layout of `rl_l2_wt` at the layout sizes, block of the bank: signal nets routed, router DRC violations, worst setup and hold slack at WC / BC | every net routed, no violation, no negative slack at 3.125 ns | 19,458 of 19,458, 0, +940 / +1,104 ps, +40 / +51 ps (inputs at 156.25 ps, before the input latency) | `make pnr PNR_DESIGN=rl_l2_wt` |
| Layout of `rl_l2_mshr` at the layout sizes, block of the bank: the same figures | the same | 39,952 of 39,952, 0, +473 / +900 ps, +60 / +20 ps; fails the input latency check by 3.3 ps | `make pnr PNR_DESIGN=rl_l2_mshr` |
| Layout of `rl_l1_check` at the layout sizes, block of the tile: the same figures | the same | 12,313 of 12,313, 0, +977 / +1,161 ps, +29 / +51 ps (inputs at 156.25 ps, before the input latency) | `make pnr PNR_DESIGN=rl_l1_check` |
| `rl_xbar` synthesized alone | 3.125 ns clock | 520,146, 0, +1,507 ps | `make synth SYN_DESIGN=rl_xbar` |
| `rl_mem_mux` synthesized alone | 3.125 ns clock | 3,260, 0, +1,032 ps | `make synth SYN_DESIGN=rl_mem_mux` |

Synthesis figures are before placement, with no wire delay. Layout figures are
after detailed routing, with parasitics extracted from the routed blocks.

## Known issues

- The whole top was last synthesized before the L1 clear pass of parked
  releases, the L2 MSHR split, the shared AXI multiplexer of the DRAM and
  host ports, and the round-robin picks and CU port turns of the scope
  engine. That run had no failing endpoint. The tile and the bank were
  synthesized alone after those changes, also with no failing endpoint, but
  the whole top was not synthesized again (the run took 2 h 47 min on a
  loaded machine and at most 6.2 GB).
- A tile is still about 147,000 cells before placement, about 2.4 times what
  one layout can route on a 24 GiB machine (see Synthesis and timing, Where
  the tile's cells go).
- The layout sizes do not bring either unit near 50,000 cells after
  synthesis. At `RL_LAYOUT` the tile is 86,068 cells and the bank 147,980,
  because 65,138 and 58,091 of them sit in beat- and line-wide structures
  that no count reaches, and the bank keeps the four payload lines that one
  atomic a cycle needs (see Synthesis and timing, Layout sizes). `make pnr`
  therefore lays the units out as thirteen blocks.
- `make pnr` has laid out three of its thirteen blocks (`rl_l2_wt`,
  `rl_l2_mshr`, `rl_l1_check`), each with every net routed, no router DRC
  violation and no negative setup or hold slack at either corner, with the
  reset timed (see Synthesis and timing, Layout runs). `rl_l2_mshr` still
  fails `make pnr`: after its clock tree its inputs were given 149.0 ps of
  clock latency, and its routed tree has 145.7 ps at the least, 3.3 ps less.
  Its worst hold slack is +20.1 ps, but no run has shown the inputs' hold with
  the routed latency. `rl_scope` failed global routing with congestion (53
  overflowed edges, core 9,792 µm² at 40 % utilization with 10 register-file
  macros), after its clock tree and hold repair had passed. The other blocks (the pipeline blocks of the bank, and the lookup,
  MSHR file, fill stage and response buffer of the tile) have not been laid
  out, because only one layout runs at a time and
  about 30,000 cells route in an hour. So neither the tile nor the bank has
  a complete layout. The first attempt, the whole bank at the layout sizes,
  was stopped in global placement.
- `rl_l2_wt` and `rl_l1_check` were laid out before `make pnr` gave the
  inputs the clock tree latency, with an earliest input change of 156.25 ps,
  which asks more of the hold repair. Their work folders have no input
  latency report, so `syn/pnr_report.py` as it stands fails on them, and
  their figures were read by the script before that check was added.
- Some logic of each unit sits in no block: the stage registers of
  `rl_l2_pipe` with the bank's tag array, the bank's error event registers,
  the tile's crossbar request queue (an `rl_fifo` with the tile's width and
  depth) and data array macros, and the glue of `rl_l1`.
- Paths between blocks are timed in each block against the port budgets of
  the SDC, not end to end with wires. The end-to-end paths of the tile and the
  bank are timed only before placement (`make synth SYN_DESIGN=rl_l1`,
  `SYN_DESIGN=rl_l2_bank`).
- At the layout sizes 16 MSHRs per bank are fewer than a 200-cycle memory
  needs, so the bank suite's `test_stream` is marked as an expected failure
  in that build only (9.4 lines in flight and the DRAM port's R data 33 %
  busy, against at least 85 %).
- The crossbar alone is about 520,000 cells before placement, almost all in
  its 32 flop queues of full 64 B beats.
- A bank presents one write-through acknowledgment pass at a time, so window
  stores of one bank complete at about one every five cycles with a ready
  host.
- System-scope IRIW with a host observer forbids the non-sequential outcome
  only when both locations are in one bank, because write-throughs of
  different banks are not ordered with each other.
- Planted faults 19 and 20 are waived (reasons in `dv/mutants/waivers.tsv`).
  Faults 33 and 35 are proved equivalent (`dv/mutants/equivalent.tsv`,
  `dv/mutants/prove.py`); 35 with eqy, 33 with the Yosys `equiv_make` and
  `equiv_simple` passes, because eqy did not finish on the scope engine's
  20,943 partitions.
- The L2 MSHR file's burst and read ID properties (no fill before its
  bursts return, read IDs of live entries only, at most two bursts per ID)
  are proved only to 13 cycles after reset (`make formal`,
  `l2_mshr_bursts`). Neither MSHR proof shows progress, so a fill or replay
  that never comes is not caught by them.
- The scope engine's completion bound (a release completes within 11 cycles
  of its conditions holding, however many younger stores arrive) is proved
  only to depth 32 (`make formal`, `scope_bound`), at two warps, and leaves
  out system-scope acq_rel fences. It has no concurrent assertion in
  `rl_scope`, because it depends on the harness's environment.
- A fence answer is refused for one cycle at the CU port after two slot
  beats in a row while response beats wait, so that fences cannot starve
  them. A release fence now answers three or four cycles after its last
  older acknowledgment (`test_target_fence_latency`: 4 in 26 of 3,833
  trials, the rest 3, where it was 3 in every trial before), and one whose
  pick follows another warp's can take five (Scope engine, Fences).
- That a warp has at most 108 stores and atomics counted and unacknowledged
  (255 fit a counter) is a count of the queues and entries that can hold them
  (Scope engine, Store acknowledgments and epochs), not a proof. The closest
  test, `test_system_one_warp_stores_held`, reaches 77.
- The crossbar response port is proved at a queue depth of 3 and an age limit
  of 3 (`xbar_rsp_port_small`), not at the built age limit of 16, for which
  PDR gave no result in 7 minutes.

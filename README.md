# Rillet-L2

Rillet-L2 is a scoped-coherence cache hierarchy for a four-compute-unit GPU
cluster, written in SystemVerilog for ASAP7 at 320 MHz. Each compute unit has a
32 KiB sectored write-through L1, a four-by-four crossbar connects the L1s to a
512 KiB four-bank 16-way write-back L2, and two AXI4 ports lead to DRAM. A
programmable host window is cached with generation tags and written through to
an AXI4 host port. An APB register block reports errors and counts traffic.

These are the sources of release 1.0 with the repairs made since, and the ID
register reads version 1.0. Every feature of the requirements is built, and
no test of the suites shows data corruption or a hang. The repairs keep a
failed L1 fill from overwriting a valid sector, stop the replay queue from
passing an entry over for ever under a window hold, keep assertions from
comparing across a reset, report release waits of any length, and give the
layout blocks seam budgets that add up to one cycle. The sign-off is not
complete: `make pnr` passes on fourteen of the sixteen blocks of the tile and
the bank, and the fence latency of several warps of one CU misses its target
(see Known issues).

```
 CU0..CU3 request (valid/ready) / response (valid, no ready)
      |
 [rl_l1 + rl_scope]   48 warps, 32 KiB, 4-way, 64 sets, 32 B sectors,
      |  x4           32 MSHRs x 8 merges, per-warp release and acquire
      |               tracking
      |   64 B beats    ^
 [rl_xbar]            16 request VOQs of 4 beats, 16 response queues
      |                 ^   of 6 beats, age-aware RR
 [rl_l2_bank] x4      128 KiB, 16-way, 64 sets, P0..P5 pipeline, 32 MSHRs,
      |               48-entry replay queue, 4 payload entries,
      |               4 write-back entries, 8-entry write-through unit,
      |               atomic ALU
      |        \
 [rl_mem_mux] x2   [rl_sys] -- AXI4 host port
      |               |
      |            [rl_csr] -- APB, o_irq
      |
 AXI4 DRAM port 0 (banks 0, 1)   AXI4 DRAM port 1 (banks 2, 3)
```

## Features in this release

- Compute-unit ports for 48 warps each, with 128 B coalesced accesses under a
  sector mask and a byte mask, an 8-bit request tag, 64 B response beats, and
  one error response for a malformed request.
- One clock and one synchronous active-low reset. Every ready output is low in
  reset, and the compute-unit ports stay not ready until the L2 banks have
  cleared their tags (64 cycles).
- L1 in each tile: 32 KiB, 4-way, 64 sets of 128 B lines with four 32 B
  sectors, and sector valid bits in flops so that an acquire clears them in
  one cycle. Workgroup-scope loads are cached, device- and system-scope loads
  bypass the L1, and stores are written through without allocation. Every
  store, atomic and bypass load removes the L1 copy of its sectors. The 32
  MSHRs each keep per-sector pending, stale and error flags and merge up to
  eight warp loads, which replay by way. A fill whose sectors went stale
  answers the loads already merged but is never installed valid, a failed
  sector is neither installed nor written, and a younger fill of the same
  line waits in a one-line holding buffer.
- Scope engine in each tile: per-warp two-epoch counters of unacknowledged
  stores and atomics, so a release waits only for older ones, and load
  ordering by crossbar grant. A release of any scope waits for its warp's
  older stores and atomics to be acknowledged and its older loads to be
  granted by their banks. Store-releases and release atomics are parked in a
  per-warp slot while younger accesses pass, and they clear only the L1
  sectors they write. A fence is answered once its condition holds, and the
  compute unit keeps its warp silent until then, as the CU contract requires
  (the engine asserts this). Ready fences and parked releases of different
  warps are served round robin, with an express pick for the fence whose last
  older acknowledgment just left and a direct answer for a fence that arrives
  with nothing to wait for. Five fence registers in the request checker let a
  fence pass queued requests of other warps. Release waits of any length are
  reported, from 65,535 cycles on as 65,535.
- Device- and system-scope acquires clear the L1 of their tile and make its
  pending fills stale. A system-scope acquire advances the window generation
  in every bank before that. Workgroup-scope acquires leave the L1 in place.
- Crossbar: lines spread over the four banks by an XOR fold of their line
  address, 16 request queues (one per source and bank, 4 beats each) with
  age-aware round-robin and whole-request grants, grant reports to the tiles,
  and 16 response queues (one per bank and tile, 6 beats each) that banks fill
  only against credits, so responses always drain.
- L2 bank, four of 128 KiB, 16-way and 64 sets: sectored tags with per-byte
  valid masks, so partial writes allocate without a fetch (also when the
  victim is dirty), a six-stage pipeline that replays hazards and same-line
  conflicts through a 48-entry replay queue whose tiles take turns, so a
  ready entry is passed over at most 97 times by entries of its own tile, and
  window requests held back by a `WIN_CTRL` write wait in the queue until it
  completes, a 4-entry store and atomic
  payload buffer, and pseudo-LRU victims that skip ways still in use. Each
  bank has 32 MSHRs that merge later sectors of a pending line, 4 write-back
  entries, one of which is reserved before a dirty victim's miss is allocated,
  fetch and merge of the missing bytes on a full read of a partial sector or
  an atomic, 4-beat write-backs with strobes, and AXI read-error propagation.
  Two AXI4 DRAM ports of 256 bits with 6-bit IDs are each shared by two banks.
  The data and tag arrays are the ASAP7 platform's RAM macros
  (`fakeram7_256x256`, `fakeram_256x128`, `fakeregfile_64x64`) behind
  wrappers.
- Atomics at the L2, one ALU per bank: 32- and 64-bit add, signed and unsigned
  min and max, and, or, xor, exchange and CAS, and FP32 and packed FP16x2 add
  on 32-bit words (round to nearest even, subnormals kept, SoftFloat's default
  NaN). One word is forwarded from atomic to atomic, so one address takes one
  atomic a cycle.
- Host window and system scope (`rl_sys`): an AXI4 host port of 256 bits with
  7-bit IDs. Window lines are fetched from the host port, never dirty, and
  their stores and atomics are written through in order per bank by an 8-entry
  write-through unit, each acknowledged after its write response. Window
  atomics are atomic among the compute units, not against the host. Every L2
  line carries a 4-bit generation, and a system-scope acquire advances it
  (acquires that wait together can share one advance), so old window lines are
  refetched whole. A scrubber per bank clears stale lines in idle slots and
  takes priority while an advance waits, and a generation value is reused only
  after a sweep of every bank that began once the value had retired and no
  host fetch still held it. Lines whose window decode changed are evicted, and
  host read and write errors are reported.
- Registers: ID (version 1.0), host window base, limit and enable (base and
  limit refused while enabled, an enable write held until the window traffic
  in flight has finished), `GENERATION`, `SCRUB_STATUS`, sticky error status
  over five causes (malformed request, DRAM read, DRAM write-back, host read,
  host write) with the first error's cause and address, interrupt enable and a
  level `o_irq`, counter clear and freeze, thirteen 64-bit counters (cycles,
  response beats per port, R and W beats per DRAM port, atomics per bank) with
  a coherent high word, and the longest release wait (`RELEASE_WAIT_MAX`).
  Unmapped addresses and refused writes end with PSLVERR. A C header is in
  `sw/rl_regs.h`.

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

The test command, which CI runs after installing ccache, GNU time and the
Python packages of `dv/requirements.txt`:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the simulation and
synthesis builds, at the product's sizes and the two reduced size sets),
`make elab` (Yosys `read_slang`, no latch, loop, undriven or multiply driven
net), the reference-model self-tests, the SymbiYosys proofs of `dv/formal`
(`make formal`), the top-level tests that run at the `RL_FORMAL` sizes
(`make test-top-formal`), the planted faults of `dv/mutants`, and `make coverage`,
which runs every unit testbench and the top-level cocotb suite on Verilator
coverage builds and fails below 90% of the RTL's lines or branches, on a
cover point that no test hit or on any failing test that is not listed in
`dv/cocotb/known_failures.txt` (`make test` runs the same suites without
coverage). A listed test passes the run only when its one failure is the
listed assertion with its figure within the listed bound, so a time-out or
any other check failing still fails it. Every step runs even when an earlier one failed, and `make ci`
ends with the wall-clock time, CPU time and result of each step. Verilator
5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices and ABC,
`verilator_coverage` and Python 3.11 are expected on the machine, and the
Verilator builds go through ccache when it is installed.

Outside CI, `make model` runs the Rumur models (Debian package `rumur`),
`make synth` the OpenROAD flow (`FLOW_HOME`) up to synthesis, `make pnr` the
same flow through routing, and `make netlist` brings the synthesized tile and
bank out of reset from unknown state in Icarus and runs top-level tests with
both netlists in Verilator. `make pnr` lays out one L1 tile and one L2 bank
unit by unit at the reduced layout sizes of `rl_pkg` (`RL_LAYOUT`: 8 warps, 8
L1 MSHRs of 4 merges, 16 L2 sets, 16 L2 MSHRs, a 12-entry replay queue and
shallower queues, with every structure and width of the product), as sixteen
blocks from one `syn/config.mk` and one SDC. The smaller counts make the logic
that looks up, picks from or counts entries shallower, most of all in the
scope engine (8 warps against 48), which holds the worst path of the tile and
of the whole top, so its full-size paths are timed only before placement
(`make synth`). Every seam between two blocks has one boundary time in
`syn/budgets`, so its two sides share exactly one cycle and assume the same
earliest change. `make budgets` makes these tables from the tile and bank
synthesized at the layout sizes. The blocks are the modules of
the bank (`rl_l2_wt`, `rl_l2_mshr`, `rl_l2_pipe_front`, `rl_l2_pipe_decide`,
`rl_l2_pipe_replay`, `rl_l2_pipe_input`, `rl_l2_pipe_data`,
`rl_l2_pipe_stage`) and of the tile (`rl_l1_check`, `rl_scope`,
`rl_l1_lookup`, `rl_l1_mshr`, `rl_l1_fill`, `rl_l1_rsp`, `rl_l1_xreq`,
`rl_l1_data`), and the modules above them hold only instances, so every cell
of both units is in a block. Even at the layout sizes a tile is about 86,000
cells and a bank about 148,000, past what one layout can route on a 24 GiB
machine (see Synthesis and timing, Layout). `make test` runs the tile and
bank suites at those sizes too.

## Measured results

Every figure of the first table was measured on the present sources, except
the rows marked 1.0 sources, which were not repeated after the repairs of
the fill stage, the replay queue, the request checker and the scope engine,
and the synthesis rows of the crossbar, the port multiplexer and the atomic
ALU, whose synthesized RTL has not changed since (the ALU's loop slack was
read by hand, Synthesis and timing, Units alone). Targets, coverage, proofs
and planted faults are from one run of `bash .ci/run` on a clean clone, in
which every step passed. The target tests ran in its `make
coverage` step, and `make test` runs them too. The fence latency of several warps is
from the same suite, where its test is a listed known failure.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| L2 hit bandwidth, four-sector bypass loads to resident lines, 20,000 cycles | at least 80% of 256 B/cycle | 90.8% | `make test` (`test_target_hit_bandwidth`) |
| Miss streaming, 1 MiB read, 200-cycle memory, worse DRAM port R data-busy from its first R beat to its last | at least 85% | 100% | `make test` (`test_dr11_streaming_misses`) |
| Hot-address relaxed FP32 adds from four ports to one word of a DRAM line | at least 0.9 atomics/cycle | 1.000 | `make test` (`test_target_hot_atomics`) |
| Release fence latency, warps 0 to 11 of each CU each releasing after its own one-word stores, response ports at least 75% busy | at most 4 cycles | 4 cycles | `make test` (`test_target_fence_latency`) |
| Fence latency, several warps of one CU releasing together, counted from the later of acceptance and the last older acknowledgment | at most 4 cycles | 5 cycles worst of 16,891 fences, 1 above 4 (known failure, held by the test to its bound of 21 cycles) | `make test` (`test_target_fence_latency_warps`) |
| RTL line and branch coverage, unit and top-level suites, with the cover points of the verification note | at least 90% each, every cover point hit | 3,528 of 3,532 lines (99.9%), 1,077 of 1,079 branches (99.8%), 15 of 15 cover points (4 exclusions with reasons in `dv/coverage/exclusions.tsv`) | `make coverage` |
| SymbiYosys proofs and covers | every one passes | 28 of 28 pass: 14 unbounded proofs, 4 bounded (depths 13, 24, 32 and 64), 10 covers (longest `l2_pipe_replay_progress`, 206 s) | `make formal` |
| Planted faults | each caught, at most two waived | 38 rows: 35 caught, 1 waived, 2 proved equivalent | `make mutants` |
| `bash .ci/run` on a clean clone, `JOBS=3` on eight cores beside one layout | half an hour aimed at | 25.1 minutes, every step passing | `.ci/run` (`make ci`) |
| `rl_l1` synthesized alone: cells, macros, worst setup slack | 3.125 ns clock | 158,269, 28, +559 ps (scope engine, no failing endpoint) | `make synth SYN_DESIGN=rl_l1` |
| `rl_l2_bank` synthesized alone | 3.125 ns clock | 223,410, 39, +555 ps (MSHR table, no failing endpoint) | `make synth SYN_DESIGN=rl_l2_bank` |
| `rl_xbar` synthesized alone | 3.125 ns clock | 520,146, 0, +1,507 ps | `make synth SYN_DESIGN=rl_xbar` |
| `rl_mem_mux` synthesized alone | 3.125 ns clock | 3,260, 0, +1,032 ps | `make synth SYN_DESIGN=rl_mem_mux` |
| Atomic ALU alone, worst setup slack (forwarding loop) | 3.125 ns clock | 9,112 cells, +514 ps (+1,454 ps) | `make synth SYN_DESIGN=rl_l2_atom` |
| Whole top: cells, macros, worst setup slack, 1.0 sources | 3.125 ns clock | 2,048,588, 268, +625 ps (tile scope engine, no failing endpoint) | `make synth` |
| Netlist checks: tile and bank netlists out of reset from unknown state in Icarus, and two top-level tests with both netlists, 1.0 sources | every check passes | 4 of 4 pass | `make netlist` |

Synthesis figures are before placement, with no wire delay.

The tile and the bank are laid out unit by unit at the `RL_LAYOUT` sizes, as
sixteen blocks from one `syn/config.mk` and one SDC, with the seam budgets of
`syn/budgets`. Each row below is `make pnr PNR_DESIGN=<block>` on the present
sources after detailed routing, with parasitics extracted from the routed
block. `rl_l2_mshr`, `rl_l1_lookup` and `rl_l1_data` passed in their second
run, whose repairs aimed past zero (Synthesis and timing, Layout runs). The
sign-off is every signal net routed, no router DRC violation and no negative
setup or hold slack at WC and BC at 3.125 ns, hold also with the inputs' clock
latency taken from the routed tree. Run times and peak memory are in Synthesis
and timing, Layout runs.

| Block | Cells (synthesis / layout) | Macros | Signal nets routed | Router DRC violations | Worst setup WC / BC (ps) | Worst hold WC / BC (ps) | Result |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `rl_l2_wt` | 16,306 / 17,227 | 0 | 18,202 of 18,202 | 0 | +60.0 / +235.3 | +55.1 / +36.3 | pass |
| `rl_l2_mshr` | 34,713 / 37,130 | 8 | 38,753 of 38,753 | 0 | +12.9 / +179.8 | +32.0 / +9.4 | pass |
| `rl_l2_pipe_front` | 2,574 / 3,453 | 0 | 4,659 of 4,659 | 0 | -1.1 / +110.0 | +0.0 / +0.0 | miss: setup at WC in two runs with the seam budgets, -1.1 ps in the first (these figures) and -4.0 ps in the second, whose repairs aimed 30 ps past zero, on the path from `i_replay_desc` through the block to `o_issue` |
| `rl_l2_pipe_decide` | 11,760 / 12,052 | 0 | 13,393 of 13,393 | 0 | +30.2 / +139.9 | +0.0 / +0.0 | pass |
| `rl_l2_pipe_replay` | 8,884 / 8,690 | 0 | 8,719 of 8,719 | 0 | +12.4 / +259.4 | +48.1 / +34.7 | pass |
| `rl_l2_pipe_input` | 38,017 / 38,952 | 0 | 38,951 of 38,951 | 0 | +18.0 / +210.8 | +77.2 / +49.0 | pass |
| `rl_l2_pipe_data` | 33,890 / 43,832 | 5 | 47,594 of 47,594 | 0 | -145.4 / +25.5 | +0.0 / +0.0 | miss: setup at WC in three runs with the seam budgets, -186.4 ps in the first (hold also missed), -145.4 ps in the second (these figures, with the clock tree options of `syn/config.mk`) and -133.2 ps in the third (hold -13.9 ps at BC); worst on the path from `i_p5` through the block to `o_wt_push` |
| `rl_l2_pipe_stage` | 5,824 / 11,010 | 11 | 12,601 of 12,601 | 0 | +27.8 / +109.5 | +12.3 / +2.2 | pass |
| `rl_l1_check` | 15,826 / 15,998 | 0 | 16,349 of 16,349 | 0 | +126.5 / +330.3 | +93.0 / +27.5 | pass |
| `rl_scope` | 13,486 / 16,703 | 10 | 18,366 of 18,366 | 0 | +22.9 / +118.7 | +20.6 / +2.6 | pass |
| `rl_l1_lookup` | 16,680 / 16,406 | 2 | 17,036 of 17,036 | 0 | +25.4 / +156.4 | +37.9 / +9.0 | pass |
| `rl_l1_mshr` | 7,785 / 7,435 | 0 | 7,381 of 7,381 | 0 | +50.6 / +292.5 | +72.7 / +34.6 | pass |
| `rl_l1_fill` | 7,819 / 9,176 | 0 | 9,679 of 9,679 | 0 | +24.1 / +288.8 | +101.8 / +34.0 | pass |
| `rl_l1_rsp` | 24,239 / 25,842 | 0 | 27,427 of 27,427 | 0 | +147.8 / +297.8 | +37.1 / +27.1 | pass |
| `rl_l1_xreq` | 5,804 / 7,458 | 0 | 7,989 of 7,989 | 0 | +108.2 / +161.9 | +0.0 / +0.0 | pass |
| `rl_l1_data` | 84 / 5,273 | 4 | 7,344 of 7,344 | 0 | +240.7 / +266.6 | +46.0 / +12.0 | pass |

## Known issues

Release sign-off:

- `make pnr` passes with the seam budgets on fourteen of the sixteen blocks.
  The other two have no passing layout with them:
  - `rl_l2_pipe_front` routed clean and met hold in two runs but missed setup
    at WC, by 1.1 ps in the first (+110.0 ps at BC) and by 4.0 ps in the
    second, whose timing repairs aimed 30 ps past zero. Its worst path runs
    from `i_replay_desc` through the block to `o_issue`, which its seam
    budgets give about 440 ps.
  - `rl_l2_pipe_data` routed clean in three runs but missed setup at WC. The
    first missed it by 186.4 ps (+43.8 ps at BC), worst from `i_op_data` to
    the atomic compare register, and hold by 15.3 ps at WC and 84.6 ps at
    BC. With the flow's clock tree options the registers between the left
    edge and the data columns hang on branch buffers across the columns. A
    run with those settings, stopped in global routing, reports a clock skew
    of 235.7 ps at WC after its clock tree step, from a macro to such a
    register; the seams count from the earliest clock pin, a data macro. The
    second run builds the tree with other options (`syn/config.mk`), with a
    skew of 97.4 ps after the clock tree step and 229.9 ps in its finish
    report, and met hold at both corners. It missed setup by 145.4 ps at WC
    (+25.5 ps at BC) on the path from `i_p5` through the P5 merge of the
    atomic result to `o_wt_push`, which the seam budgets give 544 ps; the
    block's worst such path had +102.5 ps before placement. The decode of
    the P5 descriptor there fans out to the 1,024 write data bits, which go
    to the macros and to ports on all four edges of the 205 µm die.
    Registering the merge selects at P4 would take the decode off that
    path; it was not made.
  - The clock tree of the second `rl_l2_pipe_data` run, whose options are
    those of `syn/config.mk`, drives the five macros from BUFx2 buffers: the
    finish report gives a slew of 839 ps against the 320 ps limit and two
    capacitance violations on that branch, and 25 slew violations in all. A
    third run added a BUFx24 root buffer to those options (`-root_buf`, not
    in `syn/config.mk`). Its finish report has no slew violation on the
    clock tree, no capacitance violation and 16 slew violations on signal
    pins, and it missed setup at WC by 133.2 ps (+31.1 ps at BC) on the same
    path and hold at BC by 13.9 ps, from a write data register to a data
    macro. `make pnr`'s sign-off does not check slew or capacitance limits,
    and the reports of the passing blocks were not read for them.
- Paths through a block from one seam to another get the time that the
  unit's synthesis gives them plus the crossing allowances, and the layout
  adds port buffers and wire inside the block. The through paths of
  `rl_l2_pipe_front` and the first run of `rl_l2_mshr` missed by a few
  picoseconds after layout although they had +47.9 ps and +160.9 ps before
  placement, and that of the second `rl_l2_pipe_data` run by 145.4 ps with
  +102.5 ps before placement (Synthesis and timing, Seam budgets).
- The seam budgets count from the clock at each block's earliest register, so
  they hold for a tile or bank whose clock tree balances the blocks there. No
  assembled tile or bank was laid out, so that balance is not checked, and
  end-to-end paths of the tile and the bank are timed only before placement
  (`make synth SYN_DESIGN=rl_l1`, `SYN_DESIGN=rl_l2_bank`).
- The whole top and the netlist checks (`make synth`, `make netlist`) were
  not repeated after the repairs, because the layouts needed the machine's
  memory. The tile and the bank were synthesized alone on the present
  sources, with no failing endpoint.
- `bash .ci/run` took 25.1 minutes with `JOBS=3` on eight cores beside one
  layout. A run on two cores was not made on these sources, and on the 1.0
  sources two such runs took over an hour.

Targets:

- Fence latency with several warps of one CU releasing together misses the
  four-cycle target (`test_target_fence_latency_warps`, listed in
  `dv/cocotb/known_failures.txt`): 1 of 16,891 fences took 5 cycles. When
  fences of several warps are ready together, the response port sends at most
  two fence answers in three cycles while other beats wait, so they cannot
  all make four cycles. With twelve releasing warps a fence is answered
  within 21 cycles of the later of its acceptance and its last older
  acknowledgment (Scope engine, Fences), and the test fails above that bound
  and on any other check.
- The design review found further fence cases that miss four cycles, which
  no test measures apart: a two-beat store split between P1 and the
  checker's queue head, a ready rival fence just below the express warp, an
  error beat's turn on the port, and a fence accepted in the cycle the first
  beat of another warp's two-beat store leaves the checker, which takes 5
  cycles with no other fence ready (Design review, rows C1, C4, C6 and C8).
- A release fence offered from a fence register of the checker while its warp
  still has a store-release parked (the engine then stalls it) keeps loads
  of other warps queued behind it until that warp's store is acknowledged
  (Design review, row C2). This costs time, not data, and no test measures it.
- The fence figure of `test_target_fence_latency` counts device-scope
  release fences and leaves out trials whose older loads may still be queued
  at their bank, which the load-buffering rule makes them wait for
  (Interface, Memory ordering).
- Hit bandwidth reaches 80 % of 256 B a cycle only with loads of four
  sectors or of two sectors in one half-line. Loads of one sector, of two
  sectors in different halves and of three sectors peak at 50 %, 50 % and
  75 %, and loads of random sector masks at about 67 %, because a bank looks
  up one request and sends one 64 B beat a cycle and a load takes a beat for
  every half-line it touches. The hit-bandwidth figure uses four-sector loads.
- The miss-streaming figure uses device-scope whole-line loads of consecutive
  lines, which bypass the L1. A streaming read of workgroup-scope loads, which
  also holds an L1 MSHR per line, or of partial lines is not measured.
- Atomics on one word of a host-window line are held to the write-through
  rate of their bank (at best one every 4.5 cycles), far below 0.9 a cycle,
  because each is written through and answered after its write response. The
  hot-atomic figure is on a DRAM line, with relaxed FP32 adds. Hot-address
  adds with release or acquire semantics, which park in the tile or block
  their warp until answered, are not measured.
- The fence latency figures cover release fences only. A device-scope
  store-release or release atomic is written to its bank only after its last
  older acknowledgment, so its own answer comes a bank round trip later and
  cannot meet four cycles, and no test measures when it issues. Device acq_rel
  fences are not measured either.
- In both fence figures the older accesses are one-word relaxed stores.
  Fences behind older atomics, two-beat stores or a store-release of their own
  warp are not measured.
- Atomics that mix words or sizes in one sector, or share a line with loads
  or stores, drain at about one every four cycles. The hot-atomic figure is
  same-word FP32 adds.
- At the layout sizes a bank keeps 9.4 lines in flight against a 200-cycle
  memory, and R data is busy 33 % of the time against 85 % at the product
  sizes. The bank suite's `test_stream` holds that build to at least 9 lines
  and 33 %. What limits it first (the 16 MSHRs or the 12-entry replay queue)
  was not traced.
- Window requests that wait for a write-through of their line, or for room
  in the write-through unit, replay at once until it comes. The tile turns of
  the replay queue bound how often they pass over other entries.
- Window stores of one bank complete at about one every five cycles with a
  ready host, because one write-through acknowledgment pass is in the
  pipeline at a time.
- `RELEASE_WAIT_MAX` is checked only to within eight cycles of the wait seen
  at the ports, because the wait is stamped inside the tile, which the ports
  cannot see.
- The capture order of errors reported by tiles, banks and the system-scope
  unit in one cycle is checked only in the register block's unit suite,
  because the top-level tests cannot make two units report in one cycle.
- The reference model judges every byte alone and does not compare loads with
  each other, so a torn bypass load or two loads that disagree on the order of
  concurrent stores would not be caught (Verification, Limits).
- System-scope IRIW with a host observer forbids the non-sequential outcome
  only when both locations are in one bank, because write-throughs of
  different banks are not ordered with each other.

Proofs and planted faults:

- The L2 MSHR file's burst and read ID properties are proved only to depth 13
  (`l2_mshr_bursts`), because an unbounded proof would need invariants on the
  burst counts and the host beat queue that a harness on the unit's ports
  cannot state. They count a host beat as returned once the host queue has
  taken it.
- The L2 MSHR proof (`l2_mshr`) draws line addresses from eight lines (two
  sets of four tags), because the unit only compares line addresses and their
  set bits, and its port model answers at most two bursts a read ID, which
  only `l2_mshr_bursts` and the simulation assertions `a_ar_live` and
  `a_host_ar_live` check.
- No test reaches the replay queue's wake-up of an entry whose MSHR installs
  in the cycle of the entry's update or the cycle before (four lines and two
  branches of `rl_l2_pipe_replay`, the only uncovered code in `make
  coverage`), and the replay proof (`l2_pipe_replay`) checks order and that
  no entry is lost or duplicated, not that a waiting entry is woken.
- Neither MSHR proof shows progress, so a fill or replay that never comes is
  not caught by them.
- The scope engine's completion bound (11 cycles) is proved only to depth 32
  (`scope_bound`), at two warps and without system-scope acq_rel fences,
  because PDR did not finish it in 15 minutes, and it has no concurrent
  assertion in `rl_scope` because it depends on the harness.
- The scope engine's proofs (`scope_safety`, `scope_fair`, `scope_bound`) hold
  for a pipeline that takes a request at most one cycle late (`STALL` 1),
  because the harness has one stall setting and the completion bound needs it.
- The scope engine's fairness (`scope_fair`) is proved at three warps as a
  count of answers served ahead of a waiting fence, not as cycles.
- The arbiter proofs (`arb_age3`, `arb_age16`) assume requests held until
  their grant and an advance at most one cycle late, so their wait bounds do
  not cover a requester that drops its request, as a crossbar source does when
  its room falls.
- The write-through proof (`l2_wt`) checks the error of each acknowledgment
  only for B errors that alternate with the B's number, because the harness
  tells neighbouring writes apart by that pattern, and it does not look at W
  data, strobes, the lookup port or the error event.
- Generation-counter progress is proved only to depth 64 at the small setting
  (`sys_gen_progress_small`), for sweeps of at most 4 cycles and held bits that
  drop within 40, because the task runs without the invariants an induction
  would need.
- The crossbar response port is proved at a queue depth of 3 and an age limit
  of 3 (`xbar_rsp_port_small`), not at the built depth of 6 and age limit of
  16, because PDR gave no result in 7 minutes at the built age limit.
- The replay queue is proved at 4 entries (`l2_pipe_replay`), two fewer than
  at the `RL_FORMAL` sizes, and the scope engine and both MSHR files at the
  `RL_FORMAL` sizes only, the smallest in which requests still collide.
- The ten cover tasks of `make formal` (`fifo_cover`, `arb_cover`,
  `sys_gen_cover_small`, `xbar_req_bank_cover`, `xbar_rsp_port_cover`,
  `l2_wt_cover`, `scope_cover`, `l2_pipe_replay_cover`, `l1_mshr_cover`,
  `l2_mshr_cover`) show only that their events are reached within their depth
  (12 to 50 cycles). They prove no property.
- The split of the bank's pipeline into `rl_l2_pipe_stage` is proved
  equivalent at the `RL_LAYOUT` sizes only (`dv/formal/equiv.py`). At the
  product sizes the proof did not finish.
- That a warp has at most 108 stores and atomics counted and unacknowledged
  (255 fit a counter) is a count of the queues that can hold them, not a
  proof. The closest test reaches 77.
- Planted fault 20 is waived (`dv/mutants/waivers.tsv`): its eqy run found no
  difference in 6,888 partitions but did not finish. Faults 33 and 35 are
  proved equivalent (`dv/mutants/equivalent.tsv`).
- The replay queue's bound on how often a ready entry is passed over by
  entries of its own tile (twice `L2_REPLAY` plus one) is proved only to
  depth 24 (`l2_pipe_replay_progress`), with `a_pass_bound` checking it in
  every simulation.

# Rillet-L2

Rillet-L2 is a scoped-coherence cache hierarchy for a four-compute-unit GPU
cluster, written in SystemVerilog for ASAP7 at 320 MHz. Each compute unit has a
32 KiB sectored write-through L1, a four-by-four crossbar connects the L1s to a
512 KiB four-bank 16-way write-back L2, and two AXI4 ports lead to DRAM.

```
 CU0..CU3 request (valid/ready) / response (valid)
      |
 [rl_l1] x4           32 KiB, 4-way, 32 B sectors, 32 MSHRs x 8 merges
      |   64 B beats    ^
 [rl_xbar]            16 request VOQs, 16 response queues, age-aware RR
      |                 ^
 [rl_l2_bank] x4      128 KiB, 16-way, P0..P5 pipeline, 32 MSHRs,
      |               48-entry replay queue, write-back buffer
 [rl_mem_mux] x2
      |
 AXI4 DRAM port 0 (banks 0, 1)   AXI4 DRAM port 1 (banks 2, 3)
```

## Features in this release

- Compute-unit ports with 48 warps, 128 B coalesced accesses, sector and byte
  masks, 64 B response beats, and error responses for malformed requests.
- L1: workgroup-scope loads cached, device- and system-scope loads bypassed,
  write-through no-allocate stores that invalidate, MSHRs with per-sector
  pending, stale and error flags, eight-warp merging, replays by way and a fill
  holding buffer.
- Crossbar: per source and bank virtual output queues, whole-request grants
  with grant reports, per-port response queues with credit-based room.
- L2 bank: sectored tags with per-byte valid masks, so partial writes allocate
  without a fetch, hazard detection with a replay queue, fetch of missing
  bytes on a full read of a partial sector, 4-beat write-backs with strobes,
  and AXI read-error propagation.

The scope engine (`rl_scope`), the atomic unit (`rl_l2_atom`), the host window
and system scope (`rl_sys`) and the registers (`rl_csr`) are not in this
release. Until they are, fences, non-relaxed accesses and atomics get an error
response, the host port stays idle, and every APB access ends with PSLVERR.

## Documents

- `doc/interface.rst`: ports, transfers, memory ordering, errors, reset.
- `doc/architecture.rst` and the unit notes `doc/l1.rst`, `doc/xbar.rst`,
  `doc/l2_pipe.rst`, `doc/l2_mshr.rst`.
- `doc/design_review.rst`: review findings, fixes and covering tests.
- `doc/verification.rst`: testbench, reference model and test list.

## Running

The test command, which CI runs after installing the Python packages of
`dv/requirements.txt`:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the simulation and
synthesis builds), `make elab` (Yosys `read_slang`: no latch, loop, undriven or
multiply driven net) and `make test` (unit and top-level cocotb tests on
Verilator). Verilator 5.052, slang, Yosys with `read_slang` and Python 3.11
are expected on the machine.

## Measured results

None yet.

## Known issues

- The scope engine, the atomic unit, the system-scope unit and the registers
  are not built (see Features).

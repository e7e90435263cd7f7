# Planted faults

The rows of `mutants.tsv` are deliberate test bugs: one-line faults that the
testbench must catch. They are never part of the product. `draw.py` drew the
lines with `shuf` from a fixed random source and gave each the first operator
of its fixed list that applies. `run.py` writes each row's file with its fault
to the row's own folder and runs the row's test on a build that takes that copy
in place of the file (`--replace` of the unit runner); a row counts as killed
only when that test runs and fails (a check or the testbench's cycle watchdog).
A build error or a wall-clock time-out is no kill. Every other source keeps its
path, so the rows of one testbench compile through ccache to the same C++
outside the planted line, and `run.py` starts one row of each testbench before
the others to fill the cache. The table was committed before any run,
rows leave it only when their line is gone or the fault does not build, and
later draws only add rows.

## Draws

Every draw used the seed `rillet`. The first drew rows 1 to 30 over the common
blocks, the crossbar, the L1 tile, the L2 bank and the L2 MSHR files, half of
them on control lines. The units built after it were drawn one group at a
time, each with its own share of control lines (`--control`):

```
python3 dv/mutants/draw.py --seed rillet --count 3 --control 2 \
    rtl/l1/rl_scope.sv rtl/l1/rl_scope_order.sv rtl/l1/rl_scope_park.sv
python3 dv/mutants/draw.py --seed rillet --count 3 --control 1 \
    rtl/l2/rl_l2_atom.sv rtl/l2/rl_l2_atom_int.sv rtl/l2/rl_l2_atom_fadd.sv
python3 dv/mutants/draw.py --seed rillet --count 2 --control 1 \
    rtl/csr/rl_csr.sv rtl/csr/rl_csr_counter.sv
```

These gave rows 31 to 33 (scope engine), 34 to 36 (atomic ALU) and 37 and 38
(registers), four of them on control lines.

The system-scope unit was drawn once its own tests passed:

```
python3 dv/mutants/draw.py --seed rillet --count 2 --control 1 \
    rtl/sys/rl_sys.sv rtl/sys/rl_sys_gen.sv rtl/sys/rl_sys_host.sv
```

This gave rows 39 (control) and 40. Row 30 has left the table, because its
line (the MSHR fill storage's per-sector write mask) is gone: the fill storage
became one RAM per sector column, each with its own write enable. Row 39 (the
host port's W valid register) has left the table as well, because its file is
gone: the host port now goes through `rl_mem_mux` with four sources, and
`rl_sys_host.sv` was removed. The multiplexer's own rows (4, 5 and 10) stay
with their lines.

## Results

The kills are those of `make mutants`, which runs `run.py`, and the equivalent
rows are those proved by `prove.py` (see below).

| Rows | Killed | Equivalent | Waived |
| --- | --- | --- | --- |
| 1 to 29 | 28 | 0 | 1 (20) |
| 31 to 38 | 6 | 2 (33, 35) | 0 |
| 40 | 1 | 0 | 0 |

Three of the new rows survived their first test. Row 38 (the interrupt
register set in reset) is killed by `test_irq_low_in_reset`, which was added
for it, and the row now names that test. Rows 33 and 35 cannot change what the
block does, and `prove.py` proves them equivalent (see below).

Two rows of the first draw survived their first test. Row 19 drops the
pseudo-LRU touch that a load or atomic miss gives the way it allocates. That
way is held by the MSHR until its fill, but the touch still steers the tree.
In a full set whose tree bits are all zero, a miss takes way 0, and a second
miss while the first waits takes way 8 with the touch and way 1 without it.
`test_victim_miss_outstanding` was added for it and the row names that test.
Row 20 is waived with its reason in `waivers.tsv`, and the table allows no
more than two waivers.

## Equivalent rows

`equivalent.tsv` lists the rows that are proved equivalent to the design,
each with its reason. `run.py` does not run them, and

```
python3 dv/mutants/prove.py --build <folder>
```

plants each of them in a copy of the sources (`rtl` and `syn`) and compares
the copy with the repository, with eqy where its partitioning finishes and
otherwise with the Yosys equivalence passes in one process. A row passes only
when every partition or every `$equiv` cell is proved.

- Row 33 sets the release wait report to all ones in reset instead of zero.
  The report is read only together with its valid, which is low in reset and
  in the first cycle after it, and from then on the register holds the same
  value in both designs. The register block is its only reader and takes the
  wait only with the valid, so the proof runs on `rl_scope` inside
  `eqy/rl_scope_report_view.sv`, which masks the wait with its valid the same
  way. eqy split the flattened scope engine into 20,943 partitions and did not
  finish them, and merging them crashed its partitioner, so `eqy/m33.ys`
  matches every signal of the same name in both designs except the wait
  register (`equiv_make`) and proves all 14,510 `$equiv` cells with two
  cycles of sequential depth (`equiv_simple -seq 2`). As a check of the
  setup, the same script on a copy whose wait register loads the fence wait
  where it should load the parked wait leaves 16 cells unproven.
- Row 35 clears the stop bit below the leading-one vector of the a-b order in
  the FP adder's near path. That vector is zero only when both operands are
  equal, and the sum is then the exact zero whatever the count. `eqy/m35.eqy`
  runs eqy on `rl_l2_atom` with the inner nets of its three adders unmatched,
  so each adder is compared whole by SAT. The same configuration finds row 34
  not equivalent, as it must.

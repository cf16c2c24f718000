# Salween-HN

Salween-HN is one home-node slice of a coherent fabric. It is the point of
coherence for 16 caching agents and 4 I/O agents, with a 2,048-set, 16-way
hybrid pointer and full-map snoop filter, 128 transaction trackers, direct
cache-to-cache transfer, far atomics, ordered I/O writes and per-partition
sharing of trackers, snoop bandwidth and filter ways. It is written in
SystemVerilog for one 360 MHz clock on ASAP7.

```
            REQ  RSP in  DAT in                        APB
             |     |       |                            |
             v     v       v                            v
          +-----------------------+               +-----------+
          |        shn_rx         |               |  shn_csr  |--> cfg to all units, irq
          +-----------------------+               +-----------+
             | requests  | responses, data beats
             v           v
  +------------+   lookups   +-----------------+   vectors  +----------+
  |  shn_trk   |------------>| shn_sf HP1..HP4 |<---------->| shn_fmp  |
  |  + shn_rty |<------------| filter banks    |            +----------+
  +------------+   actions   +-----------------+
    |   |   |                   | snoop jobs, victims
    |   |   |                   v
    |   |   |              +-----------+
    |   |   |              |  shn_snp  |--> SNP
    |   |   |              +-----------+
    |   |   +--> shn_io, shn_amo    | victim writes
    |   v                           v
    | +------------+  fills, W  +-----------+
    | |  shn_dbuf  |<---------->|  shn_mem  |--> AXI4 master to memory
    | +------------+            +-----------+
    v
  RSP out, DAT out
```

The specification is `doc/interface.rst`. It defines the fabric port, every
transaction, ordering, errors, reset, the AXI4 and APB4 use and the register
map, and says which parts are not built in this release. The C register header
is `include/shn_regs.h`.

## Features

| Feature | State |
|---|---|
| Fabric port with seven credited channels, request buffers, QoS arbitration with aging (`shn_rx`) | built |
| 128 trackers, physical-count admission with agent reserves and partition minimums, hazard CAM, same-line chains (`shn_trk`) | built |
| Retry FIFOs per class and credit grants (`shn_rty`) | built |
| Filter pipeline HP1 to HP4, four one-port banks with write queues and same-set bypass, SECDED with tag and state XOR rebuild, PLRU under way masks, busy-way mask, replay (`shn_sf`) | built |
| Full-map pool with free list and broadcast fallback (`shn_fmp`) | built |
| Forwarding lane, multicast snoop queues per partition, response collection, 16-entry victim buffer (`shn_snp`) | built |
| 128-line data buffer with SECDED and byte-enable merge (`shn_dbuf`) | built |
| AXI4 master with speculative read and cancellation, write-back buffer (`shn_mem`) | built |
| I/O write unique with 32 ordered streams, atomics (`shn_io`, `shn_amo`) | built; stream order and partial writes pass at the top level, atomic chains miss the completion bound |
| APB4 registers, error log and counts, interrupt (`shn_csr`) | built |
| Status and occupancy registers | not yet built (read zero) |
| Flush, scrub, poisoned-way clear | not yet built (registers stored, no effect) |
| Set reservation for lookups starved by busy ways, one held at a time (`shn_sf`, `shn_trk`) | built |
| Early wake of same-line successors of atomics and partial writes | not yet built |

## Using it

The design file list is `rtl/shn_top.f`, and the bound assertion checkers are
in `rtl/shn_checkers.f`. The top level is `shn_top`, whose parameters set the
sizes (sets, pool vectors, trackers, victims, AXI IDs, streams).

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test mutants
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, with and without checkers; waivers in `rtl/shn_lint.vlt` and in the sources, each with its reason |
| `make elab` | Yosys (`read_slang`) elaborates `shn_top` and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | the unit tests (common cells, registers, filter, tracker, I/O and atomics) and the top-level tests, ending with `N passed, N failed` |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` for the units in `dv/mutants/ci_units.txt`, each applied to a copy of the tree |
| `make scale` | `rand_sharing` at 200,000 transactions on two fixed seeds (outside CI) |
| `make model` | the Murphi models in `model/` with rumur (outside CI) |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI, see `doc/implementation.rst`) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and for the
models the Debian package `rumur`.

### Adding a top-level test

The top-level tests are tasks in the files of `dv/tests/`, which
`dv/tb/shn_tb.sv` includes inside the testbench module. To add a test:

1. Write the task `test_NAME` in a file of `dv/tests/`. A new file also needs
   an `` `include `` line next to the others in `dv/tb/shn_tb.sv`.
2. Add an entry for it to `run_test` in `dv/tests/shn_tests.svh` that sets the
   cycle watchdog and calls the task inside a `fork` ... `join` of its own, as
   the other entries do. A file that keeps its own dispatch task wraps each
   of its entries in the same way.
3. Add `NAME SEED` (and any plusargs) to the list in `dv/run_tests.sh`.

The `fork` keeps the build fast. Verilator turns each forked test into a C++
function of its own, whereas tests called inline all end up in one coroutine
that takes many minutes to compile.

## Measured results

All figures below were printed by `make test` on fixed seeds, against the
requirements' targets, except the two rows of `make scale`. The full-size
clock target has not been checked: `make synth` and `make pnr` have not yet
run to completion (see `doc/implementation.rst`).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Filter-hit reads without snoop accepted per cycle | 1 | 1.00 | perf_hit_rate |
| Full-map filter hits accepted per cycle | 1 | 1.00 | perf_fullmap_hits |
| Filter-hit lookups spread over the banks, per cycle | 1 | 1.00 | unit sf |
| Forwarding snoop after acceptance, idle | at most 8 cycles | 5 cycles | perf_fwd_latency |
| Forwarding snoop after acceptance, under snoop load | at most 8 cycles | 8 cycles | perf_fwd_latency |
| Random memory reads returned per cycle | at least 0.45 lines | 0.396 lines (missed) | perf_mem_rate |
| Worst same-line atomic chain latency | at most 2,000 cycles | 3,270 cycles (missed) | dir_amo_chain_latency |
| Data mismatches in random sharing, 2 seeds of 30,000 transactions | 0 over 200,000 transactions | 0 in 48,047 checked loads | rand_sharing |
| Worst request latency in random sharing | at most 2,000 cycles | 1,226 cycles | rand_sharing |
| Data mismatches in random sharing, seeds 101 and 102 of 200,000 transactions each | 0 over 200,000 transactions | 0 in 320,846 checked loads | rand_sharing (`make scale`) |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,268 cycles | rand_sharing (`make scale`) |
| Victim p99 wait from retry to grant, 15 agents saturating one class | at most 256 cycles | 56 cycles | perf_retry_fairness |
| Largest deviation of a streaming agent's share from one sixteenth, 100,000 cycles | at most 10% | 2.5% | perf_stream_share |
| Back-invalidations of partition A's lines while B streams four times its ways | 0 | 0 | uc_isolation |
| Partition A's fewest trackers while A waits | at least its minimum | not measured, `OCC_TRK` reads zero | uc_isolation |

The fairness figures were measured with 60 trackers owed to partition 3, which
has no agents. At the reset configuration, streaming agents are never retried:
their request buffers stay full while fewer than 95 trackers are in use,
estimated from the ports, so the retry path is reached only with trackers
withheld. `retry_storm` reaches it at the reset configuration with a burst of
256 requests while the home initializes.

The random sharing runs pass with no data mismatch, no single-writer
violation, no filter-superset violation and no reference-model report, and
so do the two runs of 200,000 transactions of `make scale`, which took about
ten CPU-minutes each. These runs make no back-invalidation, because the
random pool fits the filter. At the last full run, made before the
testbench build was restructured, 23 of the 36 top-level runs (35 tests,
`rand_sharing` on two seeds) passed and 13 were listed known issues. All five
unit tests pass.

The protocol models (`make model`) finish with their expected verdicts in six
of seven runs; the run with filter errors does not finish within five minutes
(see `doc/models.rst`).

## Known issues

Tests listed in `dv/known_issues.txt` run in every `make test` and do not
fail CI; each line there gives the reason. In short:

- The early wake of same-line successors of atomics and partial writes is not
  built, so atomic chains exceed the 2,000-cycle completion bound
  (`io_atomic_cas`, `uc_cas_counter`, `dir_amo_chain_latency`).
- Random memory reads return 0.396 lines per cycle against the target of 0.45
  (`perf_mem_rate`). The memory model leaves its read data channel idle on
  20% of the cycles it could send a beat (its default `axi_pace_pct`), so it
  returns at most 0.8 beats, or 0.40 lines, per cycle, and the run reaches
  99% of that, so no home can meet the target against this setting. The
  requirements give the model 120-cycle latency and random backpressure and
  state no pacing of read data. Without the pacing, the home's lookup input
  becomes the limit, because it stalls whenever any filter bank's write queue
  is full.
- The status and occupancy registers read zero, and flush, scrub, the
  poisoned-way clear and the set reservation are not built, so the tests that
  need them fail (`reset_mid_traffic`, `uc_isolation`, `dir_admit_first_tracker`,
  `dir_flush_full_set`, `dir_busy_way_starve`).
- The filter error tests lack their injection helper, and `dir_busy_way_fill`
  is not yet analysed.
- At the reset configuration, 16 agents streaming memory reads fill fewer than
  95 of the 128 trackers and are never retried, because the home accepts about
  0.75 requests per cycle and drains them as fast.
- Once an agent of a class waits for a credit grant, every fresh request of
  that class in its partition is retried, so each request crosses the ingress
  twice. With 16 streaming agents this lasted the whole 100,000-cycle window,
  with about 28 trackers in use, 0.38 requests accepted per cycle against 0.75
  without retries, and a worst request of 1,773 cycles (`perf_stream_share`).
- With tracker minimums of 48 for partition A and 60 for an agentless
  partition, the home sent about 140 credit grants in 20,000 cycles while fewer
  than 15 trackers were in use, so A waited below its minimum and requests
  stayed outstanding for up to 20,782 cycles (`uc_isolation`).
- A `make model` run (`msg_errors`) does not finish within five minutes, and
  the message model covers one line instead of two.
- `make synth` and `make pnr` have not produced results, so 360 MHz on ASAP7
  is not shown.
- The error log carries only the error code, and two events of one unit in the
  same cycle are counted once.
- CI has not been timed on two cores. The top-level testbench build of
  `make test` now takes about 530 CPU-seconds and took 488 to 511 s with
  `JOBS=2` on a shared 8-core machine under a load of about 20, and a
  mutant's rebuild from the shared compiler cache took 45 to 97 s there. One
  run of `make test` with `JOBS=2` under a load of up to 31 was stopped
  after 30 minutes, with the unit tests passed and the top-level build half
  done. Earlier, with the old build, CI took 17 to 21 minutes on an 8-core
  machine.
- Mutants: 30 rows in `dv/mutants/mutants.tsv` (two more were removed because
  they do not build). The rows of the tracker, registers, common cells, filter
  and data buffer run in CI. Two tracker survivors are waived as reset-value
  faults that cannot be observed, and one register survivor (m18) is proved
  equivalent by eqy. The filter unit test checks the pseudo-LRU order, which
  kills m32. The data buffer's two rows are caught by `cc_partial_dirty`,
  because `rand_sharing` makes no partial writes. The ingress, snoop and
  memory units stay out of CI. Of their six rows m25 (by `cc_backinv_race`)
  and m27 (by `rand_sharing`) are killed, and `dv/mutants/ci_units.txt` says
  what each survivor (m23, m24, m26, m28) escaped.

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
| 128 trackers, physical-count admission with agent reserves and partition minimums, trackers held for a partition below its minimum, hazard CAM, same-line chains (`shn_trk`) | built |
| Retry FIFOs per class and credit grants, with a request dropped and logged at a full pending retry count (`shn_rty`) | built |
| Filter pipeline with an input register and HP1 to HP4, four one-port banks with write queues and same-set bypass, SECDED with tag and state XOR rebuild, PLRU under way masks, busy-way mask, replay (`shn_sf`) | built |
| Set reservation for lookups starved by busy ways, one held at a time (`shn_sf`, `shn_trk`) | built |
| Full-map pool with free list and broadcast fallback (`shn_fmp`) | built |
| Forwarding lane, multicast snoop queues per partition, response collection, 16-entry victim buffer (`shn_snp`) | built |
| Data buffer of one line per tracker with SECDED, byte masks kept in the RAM rows beside the data, and byte-enable merge (`shn_dbuf`) | built |
| AXI4 master with speculative read and cancellation, write-back buffer (`shn_mem`) | built |
| I/O write unique with 32 ordered streams, atomics, early wake of same-line successors of atomics and partial writes (`shn_io`, `shn_amo`, `shn_trk`, `shn_dbuf`) | built |
| APB4 registers with registered read data and one wait state, error log with source, agent, line, set and way, error counts, interrupt (`shn_csr`) | built |
| Status and per-partition occupancy registers | built |
| Flush by range, scrub and poisoned-way clear through a maintenance walker (`shn_sf`) | built |

## Using it

The design file list is `rtl/shn_top.f`, and the bound assertion checkers are
in `rtl/shn_checkers.f`. The top level is `shn_top`, whose parameters set the
sizes (sets, pool vectors, trackers, victims, AXI IDs, streams).

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test coverage mutants formal
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the design, with and without checkers; waivers in `rtl/shn_lint.vlt` and in the sources, each with its reason |
| `make elab` | Yosys (`read_slang`) elaborates `shn_top` and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | the unit tests (common cells, registers, filter, tracker, I/O and atomics) and the top-level tests, ending with `N passed, N failed` |
| `make coverage` | merges the coverage that `make test` wrote in its top-level testbench, prints the RTL's line and branch coverage against 90% and checks the cover points of `doc/verification.rst` (see that document) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` for the units in `dv/mutants/ci_units.txt`, each applied to a copy of the tree |
| `make scale` | `rand_sharing` at 200,000 transactions on two fixed seeds, and `perf_stream_share` over 100,000 cycles (outside CI) |
| `make model` | the Murphi models in `model/` with rumur (outside CI) |
| `make formal` | SymbiYosys k-induction proofs of the FIFO, the round-robin and weighted arbiters, the retry engine, the pool free list, the hazard CAM's line chains at reduced sizes, and the filter's transition table (see `doc/formal.rst`) |
| `make synth` | the OpenROAD flow on ASAP7, synthesis of the full-size design and its cells by unit (outside CI, see `doc/implementation.rst`) |
| `make pnr` | the OpenROAD flow on ASAP7 to a routed layout of each unit at reduced sizes, then the gate-level reset and line tests of the reduced block's netlist in Icarus (outside CI, see `doc/implementation.rst`); `make pnr PNR_UNIT=shn_sf` lays out one unit |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, for the
models the Debian package `rumur`, and for the proofs SymbiYosys with the
Yices and Bitwuzla solvers.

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

The figures below were printed in the last CI rehearsal of `.ci/run` on the
current design, by `make test` (fixed seeds) and `make coverage` (see
`doc/verification.rst`, Results), except the rows marked `make scale`,
`make synth` and `make pnr`. The `make scale` rows ran on earlier designs
(before the registers, maintenance, early wake and set reservation, and the
share row before the last admission and grant changes) and have not been
run again. The `make synth` rows come from the full-size design of this
release, timed before placement (`doc/implementation.rst`). At the layout
sizes the block keeps most of its cells, far more than routes on these
machines, so `make pnr` lays it out unit by unit from one configuration and
one constraint file. Three units have been laid out (the `make pnr` rows),
each on the RTL named in `doc/implementation.rst`, Unit layout results.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Filter-hit reads without snoop accepted per cycle | 1 | 1.00 | perf_hit_rate |
| Full-map filter hits accepted per cycle | 1 | 1.00 | perf_fullmap_hits |
| Filter-hit lookups spread over the banks, per cycle | 1 | 1.00 | unit sf |
| Forwarding snoop after acceptance, idle | at most 8 cycles | 6 cycles | perf_fwd_latency |
| Forwarding snoop after acceptance, under snoop load | at most 8 cycles | 8 cycles | perf_fwd_latency |
| Random memory reads returned per cycle | at least 0.45 lines | 0.458 lines | perf_mem_rate |
| Worst same-line atomic chain latency | at most 2,000 cycles | 405 cycles | dir_amo_chain_latency |
| Worst miss in a set whose four masked ways are held by hot lines | at most 2,000 cycles | 294 cycles | dir_busy_way_starve |
| Data mismatches in random sharing, seeds 11 and 12 of 30,000 transactions each | 0 over 200,000 transactions | 0 in 48,159 checked loads | rand_sharing |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,275 cycles | rand_sharing |
| Data mismatches in random sharing, seeds 101 and 102 of 200,000 transactions each | 0 over 200,000 transactions | 0 in 320,846 checked loads | rand_sharing (`make scale`) |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,268 cycles | rand_sharing (`make scale`) |
| Data mismatches with the 1,024 pool vectors running empty three times, all 20 agents | 0 | 0 | cc_pool_empty |
| Victim p99 wait from retry to grant, 15 agents saturating one class | at most 256 cycles | 17 cycles | perf_retry_fairness |
| Largest deviation of a streaming agent's share from one sixteenth, 100,000 cycles | at most 10% | 0.8% | perf_stream_share (`make scale`) |
| Largest deviation of a streaming agent's share from one sixteenth, 40,000 cycles | at most 10% | 1.3% | perf_stream_share |
| Back-invalidations of partition A's lines while B streams four times its ways | 0 | 0 | uc_isolation |
| Partition A's fewest trackers (held, reserved or held for A) while A waits | at least its minimum (48) | 55 | uc_isolation |
| RTL line points covered by the top-level tests | at least 90% | 95.6% | `make coverage` |
| RTL branch points covered by the top-level tests | at least 90% | 95.9% | `make coverage` |
| Cover points of the test plan reached | all 53 | 50 | `make coverage` |
| Cells at full size, macros included | none | 779,403 | `make synth` |
| Area at full size, macros included | none | 216,815 um2 | `make synth` |
| Worst setup slack at WC, 360 MHz, before placement | 0 ps or more | 87.0 ps | `make synth` |
| Worst hold slack at BC, before placement | 0 ps or more | -2.0 ps (missed) | `make synth` |
| Units laid out with every net routed and no router violation | every unit | `shn_csr`, `shn_io`, `shn_rty` (3 of 12) | `make pnr` |
| Worst setup slack at WC and BC of the laid-out units | 0 ps or more | 318.2 / 995.5 ps (`shn_csr`), 510.4 / 1,257.9 ps (`shn_io`), 558.0 / 1,340.4 ps (`shn_rty`) | `make pnr` |
| Worst hold slack at WC and BC of the laid-out units | 0 ps or more | 49.2 / 46.2 ps (`shn_csr`), 40.0 / 61.0 ps (`shn_io`), 68.3 / 51.5 ps (`shn_rty`) | `make pnr` |
| Control outputs known after reset, and the line test, on the netlist | all, pass | not run | `make pnr` |

The fairness figures are measured at the reset configuration. Each
saturating CA writes and reads 16 hot lines from 20 threads, so that requests
wait in same-line chains on their trackers. In the victim run of the
30,000-cycle window the victim was retried and granted 217 times and the
streaming CAs were retried 3,391 times.

Streams of misses to memory do not fill the trackers at the reset
configuration. With eight miss threads and four hot-line writers per CA on 12
lines (`perf_retry_fairness` with `+memory_threads=8 +writer_threads=4
+reader_threads=0 +hot_lines=12`), an earlier design admitted 0.735 requests
per cycle with at most 81 trackers in use and retried none, so admission, not
the trackers, limits such streams. `retry_storm` reaches the retry path at
the reset configuration, with a burst of 256 requests while the home
initializes.

The memory read rate is measured against a memory model that returns R beats
without gaps, as `doc/interface.rst` (Measured figures) states. With the
model's default of withholding R on 20% of cycles an earlier design measured
0.393 lines per cycle, which is that model's own limit of 0.40.

The random sharing runs pass with no data mismatch, no single-writer
violation, no filter-superset violation and no reference-model report. They
make no back-invalidation, because the random pool fits the filter. All five
unit tests pass. In the last rehearsal `make test` ended with 86 passed, 0
failed, and 7 listed known issues failed as listed.

`make model` was run on this release's specification, and its fifteen runs
gave their expected verdicts, each within five minutes. `msg_retry` had to be
run again alone, because under a load average near 30 it did not finish
within its limit (`doc/models.rst`).

## Known issues

Tests listed in `dv/known_issues.txt` run in every `make test` and do not
fail CI, and each line there gives the reason. Cover points listed there are
counted by `make coverage` and likewise do not fail it. The release has these
open points:

- The fixes of design review rows 19 to 22 (admission with trackers held
  beyond a lowered minimum, first trackers beside held ones, the order of an
  agent's fresh request behind its own retried one, and a moved agent's first
  tracker) were decided and built, and three of the four row tests passed.
  The admission logic they added made the full-size netlist miss the clock
  by 2,738 ps (`make synth`), so they were taken out again. The specification
  and the RTL keep the earlier rule, the decided fixes are described in
  `doc/design_review.rst`, and the four `review_` tests fail and are listed.
  The admission flags need another pipelined form before the fixes return.
- `qos_weights` finds the ingress shares at 0.750 and 0.200 for weights of 3
  to 1 and 1 to 4, as specified, but its own aging bound (24 picks, which
  the specification does not state) is exceeded (56 picks), and its grant
  windows never have both classes pending. `maint_wait_full` does not load
  the pipeline enough to make the scrub wait out its count. Both need test
  work, not RTL.
- With `QOS_CTRL.AGING_LIMIT` at zero the retry engine serves aged FIFO heads
  in a fixed order, so the class 1 round-robin FIFO can wait without bound
  under a class 0 retry storm. This was found by reasoning and has no test.
  Under a retry storm the aging limit bounds little in any case: a refused
  head moves to the tail, and in `retry_aged_head` (aging limit 8 cycles) an
  earlier design's worst wait from retry to grant was 1,201 cycles.
- In `uc_isolation` the admission rule guarantees partition B only its
  agents' first trackers and what A and partition 3 leave, so B's requests
  wait longer than the 2,000-cycle bound that the testbench applies to every
  other request (worst 2,393 cycles). The specification gives that bound only
  for coherent sharing. A is admitted mostly through credit grants, and how
  much that lowers A's throughput has not been measured.
- Under the fair-sharing saturation the worst request latency was 1,695
  cycles in `perf_retry_fairness` and 1,853 cycles in `perf_stream_share`,
  close to the 2,000-cycle bound. The requests wait in same-line chains of up
  to 16 requests.
- Random memory reads return 0.458 lines per cycle, close to the 0.45
  target, and the forwarding snoop leaves 8 cycles after acceptance under
  load, at the bound. The worst loaded case is a read that arrives as the
  owner's acknowledgment does and chains behind the owner's ending tracker,
  whose end is registered for timing. No further cycle fits on that path.
- An owner that answers a request's `SNP_INV_HOME` with `RSPI_SNP_ACK`
  breaks the snoop rules, and the home logs code 13 and ends the request with
  `err` set. Bytes of the line that no agent, fill or snoop wrote then read as
  zero (`err_owner_ack_slot`). No test sends the acknowledgment to an upgrade
  under a broadcast entry.
- The reference model settles full map against broadcast near a partition's
  pool limit, and near an empty pool, from the first later snoop or answer,
  because the order of lookups of different lines is not visible at the
  port. Near an empty pool it caught a planted fault in which a full-map
  entry invalidated by a write kept its vector, through `cc_pool_empty`'s
  occupancy checks, which first write every line whose mode is still open.
  Near a partition's limit it has not been run against a planted fault.
- The reference model cannot tell which atomic of a chain wrote memory, so an
  extra memory write to a line with an open atomic chain is not reported. The
  IO agent model checks atomics' old values in the order they reach the
  agents, so two atomics of one line answered to different IO agents a few
  cycles apart can be flagged in the wrong order (tests keep each line's
  chain on one IO agent). The scoreboard orders an I/O write when
  `RSPO_ORDER_ACK` reaches its agent, so two IO agents' partial writes to one
  line at about the same time can be recorded in the wrong order
  (`dir_dat_in_stall` gives each IO agent lines of its own).
- Only one set reservation is held in the home at a time, and a lookup already
  in HP3 when it is taken can still take the reserved way. With two lost
  state words in one row, a full-map entry's pool vector stays allocated
  until reset. Under saturated traffic a flush takes one pipeline slot in 64,
  and a set with a busy in-range way holds the walker until that way is idle.
- Two cover points are unreached. `cov_dbuf_read_behind_merge` has a
  directed test that passes its own checks but does not reach it.
  `cov_fmp_read_bypass` cannot be reached from the pipeline, because the
  lookups in HP3 and HP4 never share a full-map entry, and the pool's
  same-index bypass is checked only by the `sf` unit test
  (`doc/verification.rst`, Cover points).
- Setup is met at full size before placement with 87.0 ps of slack
  (`make synth`), and hold misses by 2.0 ps at the snoop queue's target RAM
  write data, which the layout flow's hold repair pads. The margin for wires
  is small and has been checked only unit by unit. `make pnr` has laid out
  `shn_csr`, `shn_io` and `shn_rty`, each meeting every check. The other
  units were not laid out: `shn_fmp` was started last, `shn_mem`, `shn_rx`
  and `shn_amo` would take several hours each here, and `shn_snp`, `shn_trk`,
  `shn_sf` and `shn_dbuf` exceed the memory these machines have free. The
  gate-level reset check and line test have not run on the netlist, because
  Icarus took more than 8 GB while elaborating the block at the layout sizes.
- `make formal` proves the FIFO, the round-robin arbiter, the weighted
  arbiter's bound in grants, the retry engine's queues with 3 agents, the
  pool free list, the hazard CAM's line chains at reduced sizes, and the
  filter's transition table. The retry engine's wait has no proved bound, and
  the CAM proof runs with the set reservation off and assumes the tracker's
  rules for entering and ending entries (`doc/formal.rst`).
- The message model leaves out some combinations (retry with victims or
  errors, races between requests with pool exhaustion), and checks no
  liveness.
- CI has not been timed on two cores here. The last rehearsal of `.ci/run`
  on a clean clone of this release with an empty HOME passed in 2,004 s on
  an 8-core machine, over the half-hour aim. The rehearsal before it, on a
  machine also running a synthesis and a layout, took 2,613 s and failed
  only in `make formal`, because the weighted arbiter's proof did not list
  the lowest-set-bit module that the arbiter had come to use. The top-level
  testbench build needs about 1,300 CPU-seconds, so on two cores it would
  take more than ten minutes.
- Mutants: 30 rows in `dv/mutants/mutants.tsv`, the rows of every unit run
  in CI, and the table's header names the rows that left it and why (m8 and
  m31 do not build, the lines of m13, m25, m29 and m30 are gone). m35 and
  m36 were drawn for the data buffer in place of m29 and m30, and
  `cc_partial_dirty` kills both. One tracker survivor (m11) is waived as a
  reset-value fault that cannot be observed, and one register survivor (m18)
  is proved equivalent by eqy. For m23, m24 and m28 a bound assertion stops
  the simulation before the test's own checks are reached. In a one-off
  build without the bound checkers the three tests still failed.

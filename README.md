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
| Set reservation for lookups starved by busy ways, one held at a time (`shn_sf`, `shn_trk`) | built |
| Full-map pool with free list and broadcast fallback (`shn_fmp`) | built |
| Forwarding lane, multicast snoop queues per partition, response collection, 16-entry victim buffer (`shn_snp`) | built |
| 128-line data buffer with SECDED and byte-enable merge (`shn_dbuf`) | built |
| AXI4 master with speculative read and cancellation, write-back buffer (`shn_mem`) | built |
| I/O write unique with 32 ordered streams, atomics, early wake of same-line successors of atomics and partial writes (`shn_io`, `shn_amo`, `shn_trk`, `shn_dbuf`) | built |
| APB4 registers, error log with source, agent, line, set and way, error counts, interrupt (`shn_csr`) | built |
| Status and per-partition occupancy registers | built |
| Flush by range, scrub and poisoned-way clear through a maintenance walker (`shn_sf`) | built |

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

The figures below were printed by the last full run of the top-level tests
(`make test`, fixed seeds) on the integrated design, except the rows marked
`make scale`, which ran on the design before the registers, maintenance,
early wake and set reservation were merged. The clock target has not been
checked, because `make synth` at full size did not finish (see
`doc/implementation.rst`), and `make pnr` has not been run.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Filter-hit reads without snoop accepted per cycle | 1 | 1.00 | perf_hit_rate |
| Full-map filter hits accepted per cycle | 1 | 1.00 | perf_fullmap_hits |
| Filter-hit lookups spread over the banks, per cycle | 1 | 1.00 | unit sf |
| Forwarding snoop after acceptance, idle | at most 8 cycles | 5 cycles | perf_fwd_latency |
| Forwarding snoop after acceptance, under snoop load | at most 8 cycles | 7 cycles | perf_fwd_latency |
| Random memory reads returned per cycle | at least 0.45 lines | 0.440 lines (missed) | perf_mem_rate |
| Worst same-line atomic chain latency | at most 2,000 cycles | 383 cycles | dir_amo_chain_latency |
| Worst miss in a set whose four masked ways are held by hot lines | at most 2,000 cycles | 251 cycles | dir_busy_way_starve |
| Data mismatches in random sharing, seeds 11 and 12 of 30,000 transactions each | 0 over 200,000 transactions | 0 in 47,936 checked loads | rand_sharing |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,221 cycles | rand_sharing |
| Data mismatches in random sharing, seeds 101 and 102 of 200,000 transactions each | 0 over 200,000 transactions | 0 in 320,846 checked loads | rand_sharing (`make scale`) |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,268 cycles | rand_sharing (`make scale`) |
| Victim p99 wait from retry to grant, 15 agents saturating one class | at most 256 cycles | 19 cycles | perf_retry_fairness |
| Largest deviation of a streaming agent's share from one sixteenth, 100,000 cycles | at most 10% | 1.6% | perf_stream_share |
| Back-invalidations of partition A's lines while B streams four times its ways | 0 | 0 | uc_isolation |
| Partition A's fewest trackers while A waits | at least its minimum (48) | 1 (missed) | uc_isolation |

The fairness figures were measured with 60 trackers owed to partition 3, which
has no agents (`+keep_reserve`). At the reset configuration, streaming agents
are never retried, because their request buffers stay full while fewer than
95 trackers are in use (estimated from the ports), so the retry path is
reached only with trackers withheld. `retry_storm` reaches it at the reset
configuration with a burst of 256 requests while the home initializes. The
memory read rate is measured against a memory model that returns R beats
without gaps, as `doc/interface.rst` (Measured figures) states. With the
model's default of withholding R on 20% of cycles it measured 0.393 lines per
cycle, which is that model's own limit of 0.40.

The random sharing runs pass with no data mismatch, no single-writer
violation, no filter-superset violation and no reference-model report. They
make no back-invalidation, because the random pool fits the filter. All five
unit tests pass. The top-level run counts are in the last line of
`make test`.

The protocol models (`make model`) finish all twelve runs with their expected
verdicts, each within five minutes. The message model checks two lines in
separate runs per feature group, and `doc/models.rst` says what each run
leaves out.

## Known issues

Tests listed in `dv/known_issues.txt` run in every `make test` and do not
fail CI, and each line there gives the reason. The release has these open
points:

- Partition A waited with one tracker while its minimum was 48 and 60 more
  trackers were owed to an agentless partition (`uc_isolation`). The admission
  and grant path has not been analysed. In the same configuration a request of
  the victim agent in `perf_retry_fairness` took 1,774 cycles, close to the
  2,000-cycle bound.
- Random memory reads return less than 0.45 lines per cycle
  (`perf_mem_rate`). A full write queue in any one of the four filter banks
  holds every lookup, and each read costs two lookups and two filter writes.
  In this test the filter input is held in about one cycle in ten, and a full
  queue is the only cause. Holding the input only while HP4 has a lookup of
  the full queue's bank keeps the queues from overflowing (pipeline model run
  `pipe_hp4_bank_hold`) and measured 0.463 lines per cycle, but it makes
  `cc_pool_exhaust` fail, so it is not in the design. In that test a lookup
  is decided under a pool limit of 0 two cycles before a new limit takes
  effect, and the reference model applies the new limit to it. The
  specification does not say which limit a lookup in flight during a
  `POOL_LIMIT` write uses.
- The error log gives no line for an AXI error, no line for protocol errors
  that name only an agent, and no set or way for pool errors
  (`err_log_protocol` fails on the AXI read error's line).
- The strict reset checker sees a home output active in the first cycle of a
  reset asserted in mid-traffic (`reset_mid_traffic`). Not yet analysed.
- `doc/interface.rst` (Testbench access) gives no access path to the pool and
  data-buffer RAMs, so the pool and data-buffer error tests cannot inject
  (`dir_fmp_sbe`, `dir_fmp_dbe`, `dir_dbuf_dbe`).
- The message model found that an agent answering a sweep's `SNP_INV_HOME`
  from its eviction buffer with the dirty flag set, as the snoop-answer table
  gives for O, can make memory end with stale data (run
  `msg_evict_buffer_dirty`, `doc/models.rst`). The specification's table and
  the agent model still follow the old rule, the directed test for it is not
  written, and the home's sweep has not been checked against it.
- The reference model settles full map against broadcast near a partition's
  pool limit from the first later snoop or answer, because the order of
  lookups of different lines is not visible at the port. This looser check has
  not been run against a design with a planted pool fault.
- The reference model cannot tell which atomic of a chain wrote memory, so an
  extra memory write to a line with an open atomic chain is not reported. Only
  atomics combine their memory writes, so a long chain of partial writes on
  one line still makes one serialized write each, and no test covers that.
- Only one set reservation is held in the home at a time, and a lookup already
  in HP3 when it is taken can still take the reserved way.
- With two lost state words in one row, a full-map entry's pool vector stays
  allocated until reset.
- Under saturated traffic a flush takes one pipeline slot in 64, and a set
  with a busy in-range way holds the walker until that way is idle. A flush,
  scrub or clear also evicts any idle way of its set with a lost word.
- `make synth` at full size did not finish (more than two hours in ABC
  mapping on a loaded machine), so 360 MHz on ASAP7 is not shown, and the
  paths named for pipelining (HP1 admission with the hazard CAM, the HP3
  compare with the busy-way mask and PLRU, the lowest-free-tracker pick, the
  retry engine's admission check) are not timed. `make pnr` has not been run.
- The message model leaves out some combinations (retry with victims or
  errors, races between requests with pool exhaustion), and checks no
  liveness.
- CI has not been timed on two cores. A rehearsal of `.ci/run` on a clean
  clone with an empty HOME took 23.5 minutes on an 8-core machine that was
  also building and running another copy of the testbench, well over its
  ten-minute aim. The top-level testbench build took 559 s of that with 8
  jobs, and the top-level simulations take about 1,300 CPU-seconds in all.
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

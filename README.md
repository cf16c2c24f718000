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
| Retry FIFOs per class and credit grants (`shn_rty`) | built |
| Filter pipeline with an input register and HP1 to HP4, four one-port banks with write queues and same-set bypass, SECDED with tag and state XOR rebuild, PLRU under way masks, busy-way mask, replay (`shn_sf`) | built |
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

The figures below were printed in the last CI rehearsal of `.ci/run` on
the current design, by `make test` (fixed seeds) and by `make coverage`
(see `doc/verification.rst`, Results), except the rows marked `make scale`
and `make synth`. The random sharing rows of `make scale` ran on the design
before the registers, maintenance, early wake and set reservation were
merged, and the 100,000-cycle share row ran before the last admission and
grant changes. The synthesis rows were printed by `make synth` at full size
on the current design, timed before placement (see
`doc/implementation.rst`). At the layout sizes the block still has 798,032
cells, far more than routes here, so `make pnr` lays it out unit by unit from
one configuration and constraint file. So far `shn_csr` and `shn_io` have
been laid out (the `make pnr` rows).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Filter-hit reads without snoop accepted per cycle | 1 | 1.00 | perf_hit_rate |
| Full-map filter hits accepted per cycle | 1 | 1.00 | perf_fullmap_hits |
| Filter-hit lookups spread over the banks, per cycle | 1 | 1.00 | unit sf |
| Forwarding snoop after acceptance, idle | at most 8 cycles | 6 cycles | perf_fwd_latency |
| Forwarding snoop after acceptance, under snoop load | at most 8 cycles | 8 cycles | perf_fwd_latency |
| Random memory reads returned per cycle | at least 0.45 lines | 0.459 lines | perf_mem_rate |
| Worst same-line atomic chain latency | at most 2,000 cycles | 393 cycles | dir_amo_chain_latency |
| Worst miss in a set whose four masked ways are held by hot lines | at most 2,000 cycles | 240 cycles | dir_busy_way_starve |
| Data mismatches in random sharing, seeds 11 and 12 of 30,000 transactions each | 0 over 200,000 transactions | 0 in 48,131 checked loads | rand_sharing |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,276 cycles | rand_sharing |
| Data mismatches in random sharing, seeds 101 and 102 of 200,000 transactions each | 0 over 200,000 transactions | 0 in 320,846 checked loads | rand_sharing (`make scale`) |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,268 cycles | rand_sharing (`make scale`) |
| Victim p99 wait from retry to grant, 15 agents saturating one class | at most 256 cycles | 25 cycles | perf_retry_fairness (`make test`) |
| Largest deviation of a streaming agent's share from one sixteenth, 100,000 cycles | at most 10% | 0.8% | perf_stream_share (`make scale`) |
| Largest deviation of a streaming agent's share from one sixteenth, 40,000 cycles | at most 10% | 1.4% | perf_stream_share (`make test`) |
| Back-invalidations of partition A's lines while B streams four times its ways | 0 | 0 | uc_isolation |
| RTL line points covered by the top-level tests | at least 90% | 95.9% | `make coverage` |
| RTL branch points covered by the top-level tests | at least 90% | 95.6% | `make coverage` |
| Cover points of the test plan reached | all 53 | 47 | `make coverage` |
| Partition A's fewest trackers (held, reserved or held for A) while A waits | at least its minimum (48) | 55 | uc_isolation |
| Cells at full size, macros included | none | 823,570 | `make synth` |
| Area at full size, macros included | none | 220,965 um2 | `make synth` |
| Worst setup slack at WC, 360 MHz, before placement | 0 ps or more | -147 ps (missed) | `make synth` |
| Worst hold slack at BC, before placement | 0 ps or more | -2.0 ps (missed) | `make synth` |
| Unrouted nets and router violations, `shn_csr` laid out alone | 0 | 0 and 0 | `make pnr` |
| Worst setup slack of `shn_csr` at WC and BC, routed | 0 ps or more | -274.6 ps (missed) and 463.5 ps | `make pnr` |
| Worst hold slack of `shn_csr` at WC and BC, routed | 0 ps or more | 52.4 ps and 54.0 ps | `make pnr` |
| Unrouted nets and router violations, `shn_io` laid out alone | 0 | 0 and 0 | `make pnr` |
| Worst setup slack of `shn_io` at WC and BC, routed | 0 ps or more | 510.4 ps and 1,257.9 ps | `make pnr` |
| Worst hold slack of `shn_io` at WC and BC, routed | 0 ps or more | 40.0 ps and 61.0 ps | `make pnr` |
| Control outputs known after reset, netlist at the layout sizes | all | not run | `make pnr` |

The fairness figures are measured at the reset configuration. Each
saturating CA writes and reads 16 hot lines from 20 threads, so that requests
wait in same-line chains on their trackers. In the victim run the trackers in
use, read from `STATUS.TRK_FREE` every 64 cycles, averaged 117 and peaked at
124, and in the 30,000-cycle window the streaming CAs were retried 3,069
times and the victim 200 times.

Streams of misses to memory do not fill the trackers at the reset
configuration. With eight miss threads and four hot-line writers per CA on 12
lines (`perf_retry_fairness` with `+memory_threads=8 +writer_threads=4
+reader_threads=0 +hot_lines=12`), the CAs held 191 requests on average and
the request buffers reached 64 entries, four for each CA. Admission ran at
0.735 requests per cycle, the trackers in use averaged 64 and peaked at 81,
and no request was retried. Admission, not the trackers, limits such streams.
By Little's law a tracker was held for 87 cycles on average, so 128 trackers
would need 1.5 admissions per cycle. `retry_storm` also reaches the retry
path at the reset configuration, with a burst of 256 requests while the home
initializes.

The memory read rate is measured against a memory model that returns R beats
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
fail CI, and each line there gives the reason. Cover points listed there are
counted by `make coverage` and likewise do not fail it. The release has these
open points:

- In `uc_isolation` the admission rule guarantees partition B only its
  agents' first trackers and what A and partition 3 leave, because A's
  minimum of 48 and the 60 trackers owed to partition 3 are kept. B's
  requests then wait longer than the 2,000-cycle bound that the testbench
  checker applies to every request (worst 2,416 cycles). The specification
  gives that bound only for coherent sharing, so this test leaves B's
  latency unbounded and prints it. A's requests keep the bound.
- Because a fresh request is retried while another agent of its partition
  waits in its class, partition A in `uc_isolation` is admitted mostly
  through credit grants (4,223 retries and 4,224 grants in 20,667 cycles).
  While A waited, its trackers that hold a transaction (the port estimate)
  fell to 7, and the rest of its count of at least 55 were reservations and
  trackers held for A. How much this lowers A's throughput has not been
  measured.
- A refused grant moves its agent to the round-robin tail, so a victim agent
  that holds a tracker and is refused waits behind the streaming agents. The
  victim's p99 wait from retry to grant was 44 cycles with that change alone
  and 25 cycles once fresh requests wait behind waiting agents
  (`perf_retry_fairness`, target 256).
- Under the fair-sharing saturation at the reset configuration the worst
  request latency was 1,715 cycles in `perf_retry_fairness` and 1,735 cycles
  in `perf_stream_share` (1,631 and 1,652 before fresh requests waited behind
  waiting agents), close to the 2,000-cycle bound that the testbench
  checks for every request. The requests wait in same-line chains of up to 16
  requests, and the latency has not been broken down further.
- Random memory reads return 0.459 lines per cycle (`perf_mem_rate` in
  `make test`), close to the 0.45 target. Each read costs two lookups and two
  filter writes (its own and its eviction's), and the filter input is held
  while the write queue of HP3's bank may be full in the next cycle.
- An owner that answers a request's `SNP_INV_HOME` with `RSPI_SNP_ACK`
  breaks the snoop rules, and the home logs code 13 and ends the request with
  `err` set (`err_owner_ack` covers a partial write and an atomic). The
  bytes of the line that the requester did not send then read as zero
  (`err_owner_ack_slot` checks a partial write's memory line and an
  atomic's flagged beat behind a slot that held another line). No test sends
  the acknowledgment to an upgrade under a broadcast entry.
- The filter's input register added one cycle to every lookup, and the
  registered tracker end makes a request that reaches HP1 as its line's
  last tracker is picked to end chain behind it. Under snoop load the
  reader's request often reaches the home a cycle after the owner's
  `RSPI_COMP_ACK` and chains behind the owner's tracker, which now completes
  in the cycle that the acknowledgment reaches it. `perf_fwd_latency`
  measured 6 cycles idle and 8 under snoop load, against the 8-cycle bound,
  so no further cycle fits on that path.
- `QOS_CTRL.AGING_LIMIT` bounds little under a retry storm. A refused FIFO
  head moves to the tail, so in `retry_aged_head` (aging limit 8 cycles) the
  worst wait from retry to grant was 1,201 cycles with equal class weights,
  and an aged head was seen only with weights of 15 and 1. The
  specification's rule allows this, and no target is set for it.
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
- The scoreboard orders an I/O write when `RSPO_ORDER_ACK` reaches its agent.
  The fabric model may deliver two agents' acknowledgments for one line in
  the other order, so two IO agents writing one line at about the same time
  can be recorded in the wrong order and a correct memory line reported as
  stale. `dir_dat_in_stall` therefore gives each IO agent lines of its own
  for partial writes.
- Under saturated traffic a flush takes one pipeline slot in 64, and a set
  with a busy in-range way holds the walker until that way is idle. A flush,
  scrub or clear also evicts any idle way of its set with a lost word.
- The design misses 360 MHz on ASAP7 after synthesis by 147 ps (`make synth`,
  WC, before placement), down from 2,416 ps. The remaining failing paths are
  the data buffer's RAM write data from DAT_IN through the snoop collection
  (-202 ps), `apb_pslverr` and `apb_prdata` against their output budget (-147
  ps), the filter bank write queues (-123 ps), the tracker's error events
  (-111 ps) and five smaller families (`doc/implementation.rst`, Setup paths).
  Of the units only `shn_csr` and `shn_io` have been laid out (`make pnr`).
  Both route with no violation, and `shn_io` meets timing, but `shn_csr`
  misses setup at WC by 274.6 ps on `apb_paddr` to `apb_pslverr`. The other
  nine units and the gate-level tests of the netlist have not been run,
  because the block and its larger units are too large for this machine at
  the layout sizes, and the smaller ones did not fit in the time.
- `make formal` proves the FIFO, the round-robin arbiter, the weighted
  arbiter's bound in grants, the retry engine's queues with 3 agents, the
  pool free list and the hazard CAM's line chains at reduced sizes, and the
  filter's transition table. The retry engine's wait has no proved bound, and
  with an aging limit of zero its class 1 round-robin FIFO can be held back
  without bound (`dv/known_issues.txt`). The CAM proof runs with the set
  reservation off and assumes the tracker's rules for entering and ending
  entries (`doc/formal.rst`).
- The message model leaves out some combinations (retry with victims or
  errors, races between requests with pool exhaustion), and checks no
  liveness.
- CI has not been timed on two cores here. The last rehearsal of `.ci/run`
  on a clean clone with an empty HOME (lint, elab, test, coverage, mutants
  and formal) took 24 minutes on an otherwise idle 8-core machine, within
  the half-hour aim the requirements set once every unit runs at the top
  level. The top-level testbench build took 497 s of that with 8 jobs. Verilator now generates the caching-agent model and the
  testbench's command and register code once instead of at every instance
  and call site, which cut the generated C++ from 77 MB to 59 MB, but the
  build still needs about 1,300 CPU-seconds, so on two cores it takes more
  than ten minutes, not the few minutes aimed at. That figure is derived
  from CPU time on a loaded machine, not measured on two cores.
- Coverage (`make coverage`): 95.9% of the RTL's line points and 95.6% of its
  branch points, against 90%. 47 of the 53 cover points of
  `doc/verification.rst` are reached, and the 6 that no top-level test
  reaches are listed in `dv/known_issues.txt` with what they need. A pool
  with all 1,024 vectors in use cannot be reached with this testbench,
  because each CA model holds 16 lines. The unit tests are not
  instrumented.
- Mutants: 28 rows in `dv/mutants/mutants.tsv` (two were removed because
  they do not build, m13 because the admission sums it changed were
  rewritten, m25 because the victim buffer no longer reports write
  responses, and m29 and m30 because the data buffer's byte masks that they
  changed moved into its RAM rows, and m33 and m34 were drawn later for the
  I/O and atomic units), and the rows of every unit run in CI. No row has
  been drawn for the data buffer since. At most two rows that
  rebuild the top-level testbench run at once, because each build takes
  about 3 GB in Verilator. The I/O and atomic unit test catches m33 and
  m34. One tracker survivor
  (m11) is waived as a reset-value fault that cannot be observed, and one
  register survivor (m18) is proved equivalent by eqy. Since the admission
  flags were pipelined, m9 (`primed` set in reset) is caught by the tracker
  checker's free-flag assertion in the tracker unit test. The filter unit test
  checks the pseudo-LRU order, which kills m32.
  In the ingress, snoop and memory units m27 is caught by `rand_sharing`.
  The other four rows escaped the random tests and
  each has a directed test: `err_req_no_credit` (m23, a request sent without
  a credit), `dir_dat_in_stall` (m24, DAT_IN beats back to back under memory
  and DAT_OUT load), `dir_victim_kept_entry` (m26, one partition fills the
  victim buffer while another waits) and `dir_write_beat_stall` (m28,
  write-backs queue while WREADY is held low). For m23, m24 and m28 a bound
  assertion stops the simulation before the test's own checks are reached.
  In a one-off build without the bound checkers the three tests still failed
  (m23 on the missing error log entry, m24 on the 2,000-cycle completion
  check, m28 on the memory model's W burst check).

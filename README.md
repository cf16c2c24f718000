# Salween-HN

Salween-HN is one home-node slice of a coherent fabric. It is the point of
coherence for 16 caching agents and 4 I/O agents, with a 2,048-set, 16-way
hybrid pointer and full-map snoop filter, 128 transaction trackers, direct
cache-to-cache transfer, far atomics, ordered I/O writes and per-partition
sharing of trackers, snoop bandwidth and filter ways. It is written in
SystemVerilog for one 360 MHz clock on ASAP7.

This is release 1.0 with cache stashing of I/O writes added. Every feature
of release 1.0 is built and tested at the top level. Stashing is built in
every unit that the specification names and runs in the top-level tests,
but it is not yet complete as a release, because some of its tests and
runs are still open (see Known issues). The full-size netlist, stashing
included, meets setup at 360 MHz before placement, and misses hold by 2 ps
at one RAM input, which the layout flow's hold repair is left to pad. Not
every unit has been laid out,
which Measured results and Known issues below explain. Not built, and not
specified: a second-socket port, broadcast TLB-maintenance messages, a
home-side victim data array, and a persistent-memory flush.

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
map, and says what this release leaves out. The C register header
is `include/shn_regs.h`.

## Features

| Feature | State |
|---|---|
| Fabric port with seven credited channels, request buffers that pass resent requests ahead of fresh ones, QoS arbitration with aging (`shn_rx`) | built |
| 128 trackers, physical-count admission with agent reserves and partition minimums, trackers held for a partition below its minimum, hazard CAM, same-line chains (`shn_trk`) | built |
| Retry FIFOs per class and credit grants, with a request dropped and logged at a full pending retry count (`shn_rty`) | built |
| Filter pipeline with an input register and HP1 to HP4, four banks of one read and one write port with same-set bypass, SECDED with tag and state XOR rebuild, PLRU under way masks, busy-way mask, replay (`shn_sf`) | built |
| Set reservation for lookups starved by busy ways, one held at a time (`shn_sf`, `shn_trk`) | built |
| Full-map pool with free list and broadcast fallback (`shn_fmp`) | built |
| Forwarding lane, multicast snoop queues per partition, response collection, 16-entry victim buffer (`shn_snp`) | built |
| Data buffer of one line per tracker with SECDED, byte masks kept in the RAM rows beside the data, and byte-enable merge (`shn_dbuf`) | built |
| AXI4 master with speculative read and cancellation, write-back buffer (`shn_mem`) | built |
| I/O write unique with 32 ordered streams, atomics, early wake of same-line successors of atomics and partial writes (`shn_io`, `shn_amo`, `shn_trk`, `shn_dbuf`) | built |
| APB4 registers with registered read data and one wait state, error log with source, agent, line, set and way, error counts, interrupt (`shn_csr`) | built |
| Status and per-partition occupancy registers | built |
| Flush by range, scrub and poisoned-way clear through a maintenance walker (`shn_sf`) | built |
| Cache stashing of I/O writes into a named CA: stash field on REQ, offer snoop and take or decline answer, install lookup with cancel, stash beats, outcome counts, refused stash fields logged (`shn_trk`, `shn_sf`, `shn_snp`, `shn_rx`, `shn_csr`) | built, open points in Known issues |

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
| `make test` | the unit tests (common cells, registers, filter, tracker, I/O and atomics, memory master, snoop unit, ingress) and the top-level tests, ending with `N passed, N failed` |
| `make coverage` | merges the coverage that `make test` wrote in its top-level testbench, prints the RTL's line and branch coverage against 90% and checks the cover points of `doc/verification.rst` (see that document) |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` that a unit test catches, for the units in `dv/mutants/ci_units.txt`, each applied to a copy of the tree |
| `make mutants_top` | the deliberate test bugs that a top-level test catches, each a rebuild of the testbench in a copy of the tree (outside CI, every release) |
| `make scale` | `rand_sharing` and `rand_sharing_stash` at 200,000 transactions on two fixed seeds each, `perf_stream_share` over 100,000 cycles, and the `sf` unit test on ten seeds (outside CI) |
| `make model` | the Murphi models in `model/` with rumur (outside CI) |
| `make formal` | SymbiYosys k-induction proofs of the FIFO, the ingress request buffer, the round-robin and weighted arbiters, the retry engine, the pool free list, the hazard CAM's line chains at reduced sizes, and the filter's transition table (see `doc/formal.rst`) |
| `make synth` | the OpenROAD flow on ASAP7, synthesis of the full-size design and its cells by unit (outside CI, see `doc/implementation.rst`) |
| `make pnr` | the OpenROAD flow on ASAP7 to a routed layout of each unit at reduced sizes, then the gate-level reset and line tests of the reduced block's netlist in Icarus (outside CI, see `doc/implementation.rst`); `make pnr_unit PNR_UNIT=shn_rty` lays out one unit |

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

The rows without a make target were printed by `make test` (fixed seeds) in
a run of `.ci/run` on commit 6f728fe, and the `make coverage` rows by that
target on the same run's data. The rows marked `make scale` come from a run
of that target's top-level list on commit ce61a55, whose RTL differs from
that of 6f728fe only in names and comments, and its filter unit test last
ran on commit c1be902 (`doc/verification.rst`, Top-level tests). Commits
after 6f728fe change documents, known-issue lines and the default
wall-clock limit of `dv/run_tests.sh`, and add the run of
`perf_mem_rate_steps` on seed 4 to 24 reads per agent, which is listed as
a known issue and does not change the figures above.
The `make synth` and `make pnr` rows sum up the figures of
`doc/implementation.rst` (Results and Unit layout results), which gives each
figure with the commit that it ran on.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Filter-hit reads without snoop accepted per cycle | 1 | 1.00 | perf_hit_rate |
| Full-map filter hits accepted per cycle | 1 | 1.00 | perf_fullmap_hits |
| Filter-hit lookups spread over the banks, per cycle | 1 | 1.00 | unit sf |
| Filter-hit lookups in one bank, per cycle | 1 | 1.00 | unit sf |
| Filter-hit reads without snoop of 100 lines in one filter bank, accepted per cycle | 1 | 1.00 | perf_hit_rate_one_bank |
| Forwarding snoop after acceptance, idle | at most 8 cycles | 6 cycles | perf_fwd_latency |
| Forwarding snoop after acceptance, under snoop load | at most 8 cycles | 7 cycles | perf_fwd_latency |
| Random memory reads returned per cycle | at least 0.45 lines | 0.491 lines | perf_mem_rate |
| Random memory reads returned per cycle with 140 and 320 reads offered, more than the 128 trackers | at least 0.45 lines | 0.500 and 0.486 lines | perf_mem_rate_oversub |
| Random memory reads returned per cycle with 140, then 160, then 240 reads outstanding in one run, a fabric that passes each flit in the cycle it is sent and returns each credit one cycle after its flit, each resent read sent ahead of its agent's new ones, 6,000 cycles at each | at least 0.45 lines | 0.500, 0.500 and 0.498 lines | perf_mem_rate_steps |
| Worst same-line atomic chain latency | at most 2,000 cycles | 410 cycles | dir_amo_chain_latency |
| Worst miss in a set whose four masked ways are held by hot lines | at most 2,000 cycles | 243 cycles | dir_busy_way_starve |
| Data mismatches in random sharing, seeds 11 and 12 of 30,000 transactions each | 0 over 200,000 transactions | 0 in 48,209 checked loads | rand_sharing |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,230 cycles | rand_sharing |
| Data mismatches in random sharing, seeds 101 and 102 of 200,000 transactions each | 0 over 200,000 transactions | 0 in 320,796 checked loads | rand_sharing (`make scale`) |
| Worst request latency in random sharing, same runs | at most 2,000 cycles | 1,236 cycles | rand_sharing (`make scale`) |
| Data mismatches with the 1,024 pool vectors running empty three times, all 20 agents | 0 | 0 | cc_pool_empty |
| Victim p99 wait from retry to grant, 15 agents saturating one class | at most 256 cycles | 19 cycles | perf_retry_fairness |
| Largest deviation of a streaming agent's share from one sixteenth, 100,000 cycles | at most 10% | 0.6% | perf_stream_share (`make scale`) |
| Largest deviation of a streaming agent's share from one sixteenth, 40,000 cycles | at most 10% | 0.7% | perf_stream_share |
| Class 0 share of ingress picks, weights 3 to 1 and 1 to 4 | 75% and 20%, within 5 points | 75.0% and 20.0% | qos_weights |
| Class 0 share of credit grants, weights 3 to 1 and 1 to 4 | 75% and 20%, within 5 points | 78.2% and 19.3% | qos_weights |
| Other picks while an agent has a head in its request buffer, aging limit 64 | at most 83 | 55 | qos_weights |
| Other picks while a request that found its agent's buffer empty heads it, aging limit 4 | at most 23 | 17 | qos_head_start |
| Longest grant wait of ten class 1 agents behind 138 class 0 retries, aging limit 1 | at most 132 cycles | 20 cycles | qos_grant_wait |
| Back-invalidations of partition A's lines while B streams four times its ways | 0 | 0 | uc_isolation |
| Partition A's fewest trackers (held, reserved or held for A) while A waits | at least its minimum (48) | 54 | uc_isolation |
| Data mismatches in random sharing with IO agents mixed in and half their writes stashing, seed 13, 10,035 transactions | 0 | 0 in 7,775 checked loads | rand_sharing_stash |
| Worst request latency in the same run | at most 2,000 cycles | 1,290 cycles | rand_sharing_stash |
| Stashes taken, declined, dropped and cancelled in the same run (245 stashing writes) | none given | 50.2%, 49.8%, 0%, 0% | rand_sharing_stash |
| Stashes taken, declined, dropped and cancelled on four masked ways with lost tag words, seed 207, 4,000 transactions (271 stashing writes) | none given | 28.8%, 48.0%, 0.4%, 22.9% | rand_stash_cancel |
| Cancels of the same run allowed by busy ways, and by a filter error alone | none given | 57 and 5 | rand_stash_cancel |
| Data mismatches in random sharing with half the IO writes stashing, seeds 103 and 104 of 200,000 transactions each | 0 over 200,000 transactions | 0 in 311,867 checked loads | rand_sharing_stash (`make scale`) |
| Worst request latency in the same runs | at most 2,000 cycles | 1,222 cycles | rand_sharing_stash (`make scale`) |
| Stashes taken, declined, dropped and cancelled in the same runs (10,807 stashing writes) | none given | 46.0%, 54.0%, 0%, 0% | rand_sharing_stash (`make scale`) |
| Back-invalidations of partition A's lines while B streams four times its ways and B's IO agents stash into B's CAs | 0 | 0 | uc_isolation_stash |
| Partition A's fewest trackers while A waits, same run | at least its minimum (48) | 55 | uc_isolation_stash |
| Stashes taken, declined, dropped and cancelled in the same run (319 stashing writes) | none given | 50.5%, 49.5%, 0%, 0% | uc_isolation_stash |
| Cycles from a stashing write's admission to the first stash beat, idle | none given | 29 (14 to the offer, 10 from the take to the first beat) | perf_stash_latency |
| RTL line points covered by the top-level tests | at least 90% | 95.5% | `make coverage` |
| RTL branch points covered by the top-level tests | at least 90% | 96.3% | `make coverage` |
| Cover points of the test plan reached | all 84 | 82 (two cannot be reached, see Known issues) | `make coverage` |
| Setup slack at WC and hold slack at BC at full size, 360 MHz, before placement | 0 ps or more | setup met, hold missed at one RAM input | `make synth` |
| Units and modules laid out with every net routed, no router violation and slack of 0 ps or more at WC and BC | every unit | met by every layout that counts; the units and modules without one are in Known issues | `make pnr_unit` |
| Control outputs known after reset, netlist at the gate-test sizes | all | all, in each of 64 cycles | `make pnr_netlist` |
| Line test on the netlist at the gate-test sizes | pass | pass | `make pnr_netlist` |

The fairness figures are measured at the reset configuration. Each
saturating CA writes and reads 16 hot lines from 20 threads, so that requests
wait in same-line chains on their trackers. In the victim run of the
30,000-cycle window the victim was retried and granted 665 times and the
streaming CAs were retried 9,370 times.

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
make no back-invalidation, because the random pool fits the filter. All eight
unit tests pass. In the run of `.ci/run` on commit 6f728fe, `make test`
ended with 145 passed and 0 failed: 137 top-level tests and the 8 unit tests
passed, and `rand_stash_cancel` seed 205 failed as listed in
`dv/known_issues.txt`.

`make model` has 22 runs. On commit d478298 the 23 runs of that tree gave
their expected verdicts with rumur in about 33 minutes (the longest check,
`stash_target`, took 75 s over 827,711 states, `doc/models.rst`). The five
runs of the present pipeline model, which has the one-read one-write filter
bank, gave theirs in one run of `model/run.sh`, and the whole target has not
run on the present models.

## Known issues

Tests listed in `dv/known_issues.txt` run in every `make test` and do not
fail CI, and each line there gives the reason. Cover points listed there are
counted by `make coverage` and likewise do not fail it. No data corruption
is known in the design. The release has these open points:

- The set reservation is given in the order in which lookups were first
  refused on busy ways (`doc/interface.rst`, Set reservation), so a lookup
  waits for at most one reservation for each lookup ahead of it. Each
  reservation lasts until the chain on its line ends, so on a mask of a few
  ways that order is the only bound and a request can take longer than the
  2,000 cycles of the coherent-sharing figure, which is measured with the
  reset way masks (`resv_wait_no_cycle_bound`). `rand_stash_cancel_narrow`,
  a random stash run on two masked ways, is held to that order and had a
  worst latency of 1,970 cycles, and a traced copy of the tree had one of
  2,401 cycles (`doc/verification.rst`, Traced stalls and faults). It skips
  its check for a cancel that only a filter error explains, which two ways
  cannot show.
- A miss whose masked ways in its set are all poisoned has no way to take
  until software runs the poisoned-way clear. The home serves it in state I
  without a filter entry after its sweep victim (`doc/interface.rst`,
  Poisoned way mask), so a CA that wanted to write gets no ownership and
  must ask again after the clear (`err_poison_mask`). That test passes on
  the design with the change and hit its 100,000-cycle watchdog on the RTL
  of commit e740158, and its unit case failed on the filter without it.
- `cfg_part_move_load` moves agents between partitions under load. The
  reference model judges a new filter entry whose request may have been
  admitted under either side of a `PART_MAP` write as belonging to either
  partition, and only the occupancy reads decide it
  (`occ_sf_undecided_partition`).
- Layout. `make pnr` lays out the block unit by unit at reduced sizes, and
  `shn_trk` and `shn_sf` module by module, because the detailed router
  cannot fit the reduced block, or either of those two units, in the
  machine's memory. Every unit but those two has a layout on its present
  files (`shn_rx` on commit 3c12661, with its request buffers that pass
  resent requests ahead of fresh ones), as does every module of the two but
  `shn_trk_admit` (`shn_trk_out` on commit 6f728fe, with the present limits
  of its retry and grant queue). That module misses setup at WC by 51.0 ps after its global
  route (`make pnr_unit` on commit 93a8559), on paths from its inputs through
  about 55 cells, which need an RTL change. The own logic of `shn_trk` and
  `shn_sf` is not laid out (`pnr_units_not_run`, `pnr_router_memory`, and
  `doc/implementation.rst`, Unit layout results).
- Memory reads at more than 12 outstanding per agent. With the fabric of
  `perf_mem_rate_steps` and the depth raised on to 16, 20 and 24 reads per
  agent (`+rate_steps_deep`), seeds 4 and 5 give 0.444, 0.445 and 0.445
  lines per cycle, below the 0.45 of the specification, while seeds 1, 2, 3
  and 6 give 0.490 or more. In that run the home stays in a state in which about a quarter of
  the ingress picks are fresh reads that are retried, and the picks, shared
  with the CA evictions, leave too few for reads. The RTL before the
  present retry and grant queue rule reached the same state (0.4498 lines
  per cycle on seed 4 from 16 reads and on seed 1 at 24), so that rule does
  not end it, and no mend has been made (`perf_mem_rate_steps@4`).
- Hold misses at full size before placement, at the input of the snoop
  queue's target RAM, whose write data comes straight from a flop. The
  layout flow's hold repair pads such paths in the units laid out, but the
  full-size netlist is not laid out (`doc/implementation.rst`, Results).
- Stashing is built and its directed tests pass, and `make scale` (the
  200,000-transaction runs with stashing) passed on commit c1be902, but it
  is not yet release 1.1, because these points of the request are still
  open:
  - `stash_order_ack` compares the order ack of a write with and without
    its stash only with one write in flight (`stash_order_ack_idle_only`).
  - The rows m80 to m84 each remove the fix of one of the design review
    rows S1 to S5, and each review test failed on its copy, also on copies
    built without the bound checkers (on commit 93a8559), where m80 failed
    only by the 2,000-cycle completion check and the watchdog. m82 cannot
    show the check that the offer follows every invalidation answer
    failing, and the rule that an install takes no set reservation has no
    copy of its own (`stash_review_fix_copies`).
  - `stash_review_s7` passes because the home offers the later write only
    after the first one has ended, so the target's decline in its transient
    state is checked only by `make model`.
  - Beats that a target sends long after its write has ended, once the
    tracker number is reused by a new snoop of that CA, cannot be told from
    real data.
  - `rand_stash_cancel` judges a cancel over the window from the take
    answer to the first stash beat (`doc/verification.rst`, Traced stalls
    and faults). Its check for a cancel that only a filter error explains
    fails on seeds 1016, 1017 and 1031, because busy ways explain every
    cancel there (`rand_stash_cancel_error_only`). A copy whose install
    lookup cancels whenever any masked way is busy fails seeds 205, 1000
    and 1001.
- The ingress returns the credit of a request dropped for a broken rule
  only in a cycle in which it picks no request. The specification gives no
  bound for that return, and in a copy of the `rx` unit test with every
  buffer full and the input always ready the credit came back 3,079 cycles
  later, once traffic stopped (`rx_drop_credit_wait`).
- The testbench models share Verilator's one random stream, whose order
  between the fabric and the memory model differs between the coverage
  build of `make test` and a `COVERAGE=0` build, so random tests run other
  stimulus in the two, and a `make test` failure is reproduced only in a
  coverage build. `rand_stash_cancel` seed 205 fails its filter-error check
  only in the coverage build for that reason. Giving each model a stream of
  its own makes the builds agree, but on that copy `dir_resv_oldest` seed
  162 and `maint_wait_full` seed 132 failed, which are not yet judged
  (`tb_shared_random_stream`).
- A double-bit error in a row's state XOR word alone is neither counted nor
  logged, because no error code is free for it. The scrub writes the row
  back, as it does for a lost tag XOR word, which is logged once as code 3
  with way 0 and line zero (`sf_state_xor_word_unlogged`).
- The gate-level reset check and line test run only on the netlist at the
  gate-test sizes, because Icarus needs about 10 kB per cell
  (`pnr_gate_tests_not_run`).
- In `uc_isolation` the admission rule guarantees partition B only its
  agents' first trackers and what A and partition 3 leave, so B's requests
  wait longer than the 2,000-cycle bound that the testbench applies to every
  other request (worst 2,140 cycles in `uc_isolation` and 2,315 in
  `uc_isolation_stash`). The specification gives that bound
  only for coherent sharing. A is admitted mostly through credit grants, and
  how much that lowers A's throughput has not been measured.
- The forwarding snoop under load comes within a cycle of its target (see
  Measured results). The worst loaded case is a read that arrives as the
  owner's acknowledgment does and chains behind the owner's ending tracker,
  whose end is registered for timing.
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
  IO agent model places each atomic's old value in its line's write order,
  but no run has yet answered two atomics of one line out of order, so that
  placement is unexercised (`io_atomic_wait_not_run`). A planted stale old
  value is caught. The reference model places an I/O write in the
  scoreboard once its line is final as seen at the ports. A write or atomic
  that the request buffers picked ahead of another request on its line is
  begun before it, a rule that no run has needed yet
  (`ref_picked_ahead_not_run`).
- `qos_weights` checks the grant wait bound only in bursts too short to
  exceed it, so a copy whose retry engine never ages a FIFO head passes it.
  `qos_grant_wait` catches that copy (mutant m46). The ingress aging check of
  `qos_weights` and `qos_head_start` judges a request only when it is picked,
  so a head that is never picked is caught only by the 2,000-cycle
  completion check and the watchdog (`qos_head_start_at_pick`). No
  top-level test checks the aging bound while a resent request passes a
  fresh one, which the `rx` unit test, the request buffer's checker and its
  proof cover (`qos_resend_pass_not_run`). The reference model gives no
  pick order to the picks of an agent that is owed the credit of a request
  dropped at the ingress, because the port does not show which CRD pulse
  returns it (`ref_pick_order_drop_owed`).
- Only one set reservation is held in the home at a time, and a lookup already
  in HP3 when it is taken can still take the reserved way. With two lost
  state words in one row, a full-map entry's pool vector stays allocated
  until reset. Under saturated traffic each maintenance operation waits its
  full 63 cycles, takes one slot, and refuses requests for one cycle
  (`maint_wait_full`), and a set with a busy in-range way holds the walker
  until that way is idle.
- Two cover points cannot be reached. `cov_fmp_read_bypass` needs the
  lookups in HP3 and HP4 to share a full-map entry, which they never do, so
  the pool's same-index bypass is checked only by the `sf` unit test.
  `cov_dbuf_read_behind_merge` needs a read of a line while a byte-enable
  merge into it is in flight, but DAT_OUT reads only lines into which nothing
  is merged, and memory reads a write's line at least two cycles after its
  last merge (`doc/verification.rst`, Cover points).
- `make formal` proves the FIFO, the ingress request buffer, the round-robin arbiter, the weighted
  arbiter's bound in grants, the retry engine's queues, its FIFO stay bound
  and its grant wait bound with 3 agents and aging limits up to 31, the pool
  free list, the hazard CAM's line chains at reduced sizes, and the filter's
  transition table. The retry engine's grant wait is proved only at its own
  ports, from a retry, a refused offer or a taken grant to the next offer, so
  the 32 cycles that the specification adds at the fabric port are checked
  only in simulation. The CAM proof runs with the set reservation off and assumes
  the tracker's rules for entering and ending entries (`doc/formal.rst`).
- The message model leaves out some combinations (retry with victims or
  errors, races between requests with pool exhaustion), checks no liveness,
  and does not hold the admission rules of design review rows 19 to 22.
- CI time. A run of `.ci/run` on a clean clone of commit 6f728fe with an
  empty HOME on four cores (pinned with `taskset`, beside other jobs)
  passed in 33 minutes. The testbench build took 466 s, `make test` ended
  with 145 passed and 0 failed in about 20 minutes, `make coverage` gave
  95.5% of lines, 96.3% of branches and 82 of 84 cover points, `make
  mutants` killed 80 of 82 unit rows (m11 and m18 waived or proved
  equivalent) in about 12 minutes and held 509 MB of disk at its end, and
  `make formal` passed. On two cores (pinned with `taskset`, empty HOME) the
  whole `.ci/run` on commit 666285b passed in 65 minutes with the same
  results: 38 minutes up to the end of `make coverage`, with a testbench
  build of 826 s, and 27 minutes for `make mutants`. That is under the
  120-minute limit but past the half-hour aim. A run on commit 9bc4f17,
  which adds the seed 4 run of `perf_mem_rate_steps` to 24 reads per agent,
  passed on six cores (pinned with `taskset`, empty HOME) in 34 minutes with
  the same figure lines, and that run failed as listed; it was not timed on
  two cores.
- Mutants: 92 rows in `dv/mutants/mutants.tsv`, all deliberate test bugs
  applied to copies of the tree. The table's header names the rows that
  left it and why (m8 and m31 do not build, the lines of m9, m13, m25, m29
  and m30 are gone) and how each group was written. CI runs the 82 rows of
  the units in `dv/mutants/ci_units.txt` that a unit test catches (`make
  mutants`). The ingress, the memory master and the snoop unit now have unit
  tests, so their rows m23, m24, m26, m27 and m28 moved from top-level tests
  to the `rx`, `mem` and `snp` unit tests, which kill them, and the
  hand-written rows m70 to m79, m90 to m95 and m97 to m101 over those units are killed by
  the same tests. m103 and m104 set the retry and grant queue's limit on
  grant offers back to that of new requests and drop the hold of new
  requests after an offer refused for room, and the tracker unit test kills
  both, also in copies built without the tracker checker. The rows m60 to m69 over the set reservation's refusal
  order, the miss served in I on all-poisoned ways and the scrub of a lost
  XOR word, and m96 over the sweep's write-back of a newly poisoned way, are
  killed by the `sf` unit test. `make mutants_top` runs the ten rows that
  only a top-level test catches: m35 and m36 (`shn_dbuf`), m46 (`shn_rty`),
  m53 (`shn_trk`), m80 to m84, each of which removes the fix of one of
  the design review rows S1 to S5 for its `stash_review` test, and m102
  (`shn_sf`, for the target checks of `stash_pool_empty_full`). In a run of
  `make mutants_top` on commit c1be902 (`COVERAGE=0`), eight of the nine
  rows it had then were killed and m36 survived, waived as below. m102 was
  killed by its test in a copy run as `make mutants_top` runs it, and in a
  copy without the bound checkers (on commit 93a8559); the whole target has
  not run since it was added.
  One tracker survivor (m11) is waived as a reset-value fault that cannot
  be observed, one register survivor (m18) is proved equivalent by eqy, and
  m36, a zero byte mask written with an atomic result, is waived because
  that mask is read only for a beat that was never filled, which an atomic
  meets only when its line's owner lost the line, where the specification
  leaves the line undefined. For m24, m28, m37, m38, m42, m49, m51, m60
  to m63, m67, m71, m77 and m78 a bound assertion stops the simulation
  before the test's own checks are reached. In one-off builds without the
  checkers, or run past the assertions, those tests still failed, except
  for m67, which was not run that way.

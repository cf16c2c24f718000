Verification plan
=================

Salween-HN is verified at the top level by one module-based SystemVerilog
testbench (``dv/tb/shn_tb.sv``). Sixteen CA models keep small MOESI caches,
four IO models issue reads, stream writes and atomics, and an AXI4 memory
model answers with random backpressure, its first R beat 121 cycles after
the AR unless a test sets it. A
transaction-level reference model of the home, written from the
specification, follows every request, and a scoreboard checks every load
against the line's global write order. The bound checker modules listed in
``rtl/shn_checkers.f`` assert the units' invariants in every run. A test is a
task in ``dv/tests/`` that runs on a fixed seed and passes only when it
prints ``PASS`` with no error from the scoreboard, the reference model, the
testbench checker or an assertion, within its cycle watchdog. The testbench
checker holds every request to 2,000 cycles from its first REQ flit at the
home to the end of the requester's transaction, retries included, unless a
test lifts the bound for its agents.

The filter and pool, the tracker, the I/O and atomic units, the memory
master, the snoop unit, the ingress, the registers and the common cells also
have unit testbenches in ``dv/unit/``.

Running the tests
-----------------

``make test`` runs the unit tests and the top-level tests and ends with
``N passed, N failed``. A test listed in ``dv/known_issues.txt`` still runs,
and its failure is reported as a known issue instead of failing the target.
A line that begins with the test's name lists every seed of it, and one that
begins with ``NAME@SEED`` lists that seed alone.
``make coverage`` then reads the coverage data that ``make test`` wrote and
checks it (see Coverage). To run a few top-level tests alone, you give their
names to ``dv/run_tests.sh``::

    JOBS=2 bash dv/run_tests.sh build/top dir_read cc_pool_exhaust

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Test
     - Seed
     - What it covers
   * - ``dir_read``
     - 1
     - shared and unique reads of fresh lines
   * - ``dir_upgrade``
     - 2
     - upgrades from S to M
   * - ``dir_writeback``
     - 3
     - write-backs of M and O lines
   * - ``dir_evict``
     - 4
     - clean evictions from E and S
   * - ``dir_fwd``
     - 5
     - owner forwarding, shared and unique
   * - ``dir_wb_race``
     - 6
     - write-backs crossing an invalidating or forwarding-unique snoop
   * - ``retry_storm``
     - 7
     - sixteen CAs overfill the 128 trackers, with retries and credit grants
   * - ``rand_sharing``
     - 11, 12
     - random traffic of all 20 agents on a small colliding line pool, 30,000
       transactions per seed
   * - ``rand_sharing_stash``
     - 13
     - ``rand_sharing`` with the four IO agents mixed in and half their
       writes stashing into a random CA, 10,000 transactions
   * - ``rand_stash_cancel``
     - 205, 207
     - ``rand_sharing_stash`` on four ways of partition 0, with every IO
       write stashing and tag words of unused ways lost at stash takes, so
       that installs are cancelled, 4,000 transactions
   * - ``rand_stash_cancel_narrow``
     - 204
     - ``rand_stash_cancel`` on two masked ways and two sets of five lines,
       with request latency held to the reservation order instead of 2,000
       cycles, 4,000 transactions
   * - ``rand_stash_take_mix``
     - 206
     - ``rand_sharing_stash`` with every IO write stashing and a take rate
       given per CA (``+stash_take``): CAs that always take, never take, or
       take at 20% to 80%, 8,000 transactions
   * - ``reset_mid_traffic``
     - 21
     - reset in mid-traffic, then a request, AXI responses and an APB access
       in the first cycle after it
   * - ``perf_hit_rate``
     - 31
     - filter-hit reads without a snoop, accepted per cycle
   * - ``perf_mem_rate``
     - 32
     - random memory reads returned per cycle, over 4,000 cycles that start
       1,000 cycles after ``STATUS.INIT_DONE`` is read as set
   * - ``perf_hit_rate_one_bank``
     - 34
     - one CA's filter-hit reads of 100 lines that all fall in one filter
       bank, accepted per cycle, with no retry or snoop and the data checked.
       ``+hit_line_stride=1`` spreads the lines over the banks.
   * - ``perf_mem_rate_oversub``
     - 35, 36, 22, 4, 16
     - memory reads returned per cycle while every agent keeps
       ``+reads_per_agent`` reads of new lines outstanding (7 on seed 35, 16
       on seed 36, 8 on seed 22, 9 on seed 4, 12 on seed 16), with the
       retries, credit grants and worst latency, over 3,000 cycles that
       start 600 cycles after ``STATUS.INIT_DONE`` is read as set
       (``+rate_warm_cycles`` and ``+rate_window_cycles`` change both, to
       3,000 and 6,000 on seeds 22, 4 and 16). On seeds 22, 4 and 16 the
       fabric adds no random latency (``+fab_lat=0``), and a flit reaches
       its receiver two cycles after it is sent. There the fabric also
       passes a resent request ahead of the fresh requests that its agent
       queued before it (``+resend_first``), and the request goes to the
       home on the agent's next request credit.
       ``+read_agents`` limits the readers to the first agents, and
       ``+sequential_lines`` reads consecutive lines instead of random ones.
   * - ``perf_mem_rate_steps``
     - 2, 4
     - memory reads returned per cycle in one run while every agent keeps
       7, then 8, then 12 reads of new lines outstanding (on seed 4 with
       ``+rate_steps_deep`` also 16, 20 and 24), each depth
       measured over 6,000 cycles after 3,000 cycles of warm-up and held to
       0.45 lines per cycle. The fabric passes every flit in the cycle it is
       sent (``+fab_same_cycle``), returns each home credit one cycle after
       the flit and passes a resent read ahead of its agent's new ones. The
       first R beat comes 120 cycles after the AR. Spare readers wait for a
       free slot, so an agent sends its next read as soon as one ends. The
       depth rises without a pause between steps, and the CAs fill their
       512-entry caches during the last step and then evict as they read.
       Request latency is not held to 2,000 cycles.
   * - ``dbuf_unwritten_words``
     - 170
     - three rounds of 128 IO writes to fresh lines right after power-up,
       two with random byte enables and one with every byte enabled, while
       the data buffer RAM holds random content. No data-buffer error may be
       counted or logged, and memory and the data read back are checked.
   * - ``err_credit_return_out``
     - 171
     - one credit return beyond the initial count on RSP_OUT, then on
       DAT_OUT, at idle, then every return held under traffic. Code 10 from
       the trackers must be logged and counted once for each, and no more
       flits than credits may be sent on either channel.
   * - ``cfg_part_move_load``
     - 11, 8
     - 200 ``PART_MAP`` writes, 20 to 80 cycles apart, each moving one
       agent, with ``TRK_MIN`` 2 in every partition, all checks and bound
       assertions on. ``TRK_FREE`` must read 0 at least once.
   * - ``io_reorder_answers``
     - 172
     - I/O full and partial write streams with reads on eight lines, then
       8,000 random transactions, while the fabric gives every home-to-agent
       flit up to 48 extra cycles, so that flits overtake each other as
       Channels and credits allows, with ``RSPO_RETRY`` flits to one agent
       kept in order. The run must see overtakes on SNP, RSP_OUT and
       DAT_OUT, a credit grant ahead of its retry and a write completion
       ahead of its order ack. Other tests can reorder with
       ``+fab_reorder``.
   * - ``stash_beat_err``
     - 172
     - stashing writes whose buffered line gets a double-bit error after the
       offer. The damaged beat must carry ``err``, the target take the line
       in M, ``RSPO_WRITE_COMP`` carry ``err``, and code 6 be logged and
       counted once.
   * - ``stash_fill_err``
     - 173
     - stashing partial writes whose memory read is answered with SLVERR or
       DECERR. The stash must be dropped and counted in ``STASH_DROPPED``,
       the line written, ``RSPO_WRITE_COMP`` carry ``err`` and code 7 be
       logged, and a clean round must be taken.
   * - ``perf_fwd_latency``
     - 33
     - forwarding snoop latency, idle and under snoop load
   * - ``io_read_write``
     - 41
     - I/O reads, full and partial writes and atomics
   * - ``io_atomic_cas``
     - 42
     - compare-and-swap workers spread over the IO agents
   * - ``dir_busy_way_fill``
     - 51
     - misses into sets whose masked ways are busy
   * - ``dir_replay_spec_read``
     - 52
     - a read racing the victim of its dirty line
   * - ``dir_pool_exhaust_upgrade``
     - 53
     - upgrades against broadcast entries made by a pool limit of zero
   * - ``rand_cfg_rewrite``
     - 54
     - random traffic while the partition map, minimums and way masks change
   * - ``perf_fullmap_hits``
     - 55
     - shared reads of full-map lines
   * - ``perf_retry_fairness``
     - 56
     - the victim's wait from retry to grant while fifteen agents saturate
       one class
   * - ``dir_admit_first_tracker``
     - 57
     - an agent of an idle partition is admitted while another partition
       holds most trackers
   * - ``dir_stream_slow_snoop``
     - 58
     - a stream write's ordering acknowledgment waits for a slow invalidation
   * - ``dir_stream_cross_slice``
     - 59
     - stream writes while sharers and a third CA's read are in flight
   * - ``dir_tag_dbe_dirty``
     - 60
     - a double-bit error in the tag word of a dirty line
   * - ``dir_tag_dbe_busy``
     - 61
     - a double-bit error in the tag word of a busy way
   * - ``dir_flush_full_set``
     - 62
     - a flush of a set with sixteen in-range ways
   * - ``dir_busy_way_starve``
     - 63
     - a miss in a set whose four masked ways hold hot lines (set
       reservation)
   * - ``dir_resv_oldest``
     - 162
     - misses of fresh lines queued on a set whose partition masks one busy
       way, served oldest first (set reservation)
   * - ``dir_amo_chain_latency``
     - 64
     - twenty chained atomics on one line
   * - ``uc_isolation``
     - 65
     - partition B streams four times its ways while A is measured
   * - ``uc_isolation_stash``
     - 140
     - ``uc_isolation`` with two IO agents of partition B stashing full
       writes of the sets that A shares into B's CAs
   * - ``uc_cas_counter``
     - 66
     - twenty workers increment one counter by compare-and-swap
   * - ``cc_wb_cross_inv``
     - 67
     - a write-back crossing an invalidating snoop
   * - ``cc_backinv_race``
     - 68
     - a back-invalidation racing the same CA's read
   * - ``cc_upgrade_lost``
     - 69
     - an upgrade from a sharer invalidated while the upgrade is in flight
   * - ``cc_pool_exhaust``
     - 70, 103
     - the pool runs out in mid-traffic and comes back
   * - ``cc_partial_dirty``
     - 71
     - a partial I/O write to a line held dirty by a CA
   * - ``perf_stream_share``
     - 72
     - each streaming agent's share of accepted requests over 40,000 cycles
   * - ``dir_sf_sbe``
     - 72
     - a single-bit filter error is corrected
   * - ``dir_sf_dbe_state``
     - 73
     - a double-bit error in a state word makes the entry broadcast
   * - ``dir_fmp_sbe``, ``dir_fmp_dbe``
     - 74, 75
     - single- and double-bit errors in a pool vector
   * - ``dir_dbuf_dbe``
     - 76
     - a double-bit error in a data-buffer line reaches the requester
   * - ``dir_flush_range_traffic``
     - 77
     - a flush of a range while traffic runs on the same sets
   * - ``dir_scrub_errors``
     - 78
     - scrub of rows with single- and double-bit errors
   * - ``dir_poison_clear``
     - 79
     - two lost tag words poison ways, which are swept and cleared
   * - ``reg_reset_access``
     - 80
     - register reset values and accesses before the init walkers finish,
       each access taking exactly one APB wait state
   * - ``err_log_protocol``
     - 81
     - protocol errors and their error log entries
   * - ``err_credit_return``
     - 82
     - a credit return beyond the initial count is dropped and logged
   * - ``maint_flush_range``
     - 91
     - a flush of part of a populated region under traffic
   * - ``maint_scrub_clear``
     - 92
     - scrub of a corrected and a poisoned row, then a poisoned-way clear
   * - ``evict_buffer_sweep``, ``evict_buffer_sweep_written_back``
     - 93, 94
     - a broadcast sweep meets an evict whose buffer still answers snoops
   * - ``err_poison_mask``
     - 162
     - partition 0 masks one way of a set, which is poisoned together with
       a second way. A read of a lost dirty line, a read and a store of fresh
       lines and a stashing partial write to the other lost line each sweep
       their line and end within 2,000 cycles: the reads and the store in I
       from memory with no entry and the store not performed, the stash
       dropped with the merged line in memory. No error is logged or counted
       for them. After the poisoned-way clear a read takes the way in E.
   * - ``err_req_no_credit``
     - 95
     - a request sent without a credit is dropped and logged
   * - ``dir_victim_kept_entry``
     - 96
     - partition B fills the victim buffer while A's miss needs a victim
   * - ``dir_write_beat_stall``
     - 97
     - write-backs queue their beats while memory holds WREADY low
   * - ``dir_dat_in_stall``
     - 98
     - DAT_IN beats back to back while memory and DAT_OUT share the data
       buffer
   * - ``dir_admit_wait_class``
     - 99
     - a fresh request is retried while another agent of its partition waits
       for a grant in its class
   * - ``err_snoop_beat_extra``
     - 110
     - snoop beats that no snoop owes are logged and change no line
   * - ``victim_answer_order``, ``victim_clean_data_first``
     - 111, 124
     - broadcast victims whose clean answers or data arrive before the dirty
       data, and beats followed by an acknowledgment
   * - ``err_victim_write``
     - 112
     - a write error on a victim's write-back counts once
   * - ``err_log_fields``
     - 113
     - the error log's source, agent and line for codes 5, 6, 13 and 14
   * - ``cfg_way_mask_window``, ``cfg_trk_min_window``,
       ``cfg_pool_limit_window``
     - 114 to 119
     - a WAY_MASK, TRK_MIN or POOL_LIMIT write while requests are in flight
   * - ``err_owner_ack``
     - 125
     - an owner answers SNP_INV_HOME without data, and the request ends with
       an error
   * - ``snp_credit_kept``
     - 125
     - SNP credits run out, and a multicast snoop waits for the credit kept
       for the forwarding lane
   * - ``victim_buffer_full``
     - 126
     - all 16 victim entries in use, with each partition's kept entry
   * - ``retry_aged_head``
     - 127
     - a retry storm with a short aging limit
   * - ``set_reserve_second``
     - 128
     - a second set finds every masked way busy while a reservation is held
   * - ``cc_pool_empty``
     - 129
     - all 1,024 pool vectors in use in mid-traffic, several times, with
       CAs of 320 lines
   * - ``qos_weights``
     - 130
     - class weights above one in the ingress arbitration and in the
       credit grants, the ingress aging bound and the grant wait bound
   * - ``err_retry_count_full``
     - 131
     - a fresh request meets its agent's full pending retry count
   * - ``maint_wait_full``
     - 132
     - scrub operations wait out their count under saturating traffic
   * - ``retry_aging_zero``
     - 139
     - a class 1 grant at ``AGING_LIMIT`` 0 while class 0 retries wait
   * - ``qos_grant_wait``
     - 140
     - ten class 1 agents wait for grants behind a class 0 backlog, at an
       aging limit of 1 with weights of 15 and 1, against the grant wait
       bound
   * - ``qos_head_start``
     - 141
     - class 1 requests that find their agent's request buffer empty, under
       a class 0 stream with weights of 15 and 1, against the ingress aging
       bound
   * - ``err_owner_ack_slot``
     - 129
     - as ``err_owner_ack``, with the tracker's data-buffer slot holding
       another line first, so the bytes not sent must read as zero
   * - ``review_trk_held_min_lowered``
     - 130
     - a partition's minimum is lowered while trackers are held for it, and
       another partition and an idle agent are owed more than is free
   * - ``review_trk_held_first_tracker``
     - 131
     - an agent's first tracker while a tracker is held for its partition,
       and a read's acknowledgment and an atomic's write response of one
       partition that reach the home in one cycle
   * - ``review_order_after_retry``
     - 132
     - a fresh request sent while an older retried request of its agent and
       class waits for its resend
   * - ``review_trk_moved_agent_first``
     - 133
     - a moved agent's trackers in its old and new partitions, with as many
       trackers free as owed, and the end of its tracker in the old one
   * - ``bank_queue_full``
     - 134
     - every CA writes and then reads lines of one filter bank at once, so
       that the bank is read and written in the same cycle
   * - ``park_release_invalid``
     - 135
     - an I/O write invalidates the reserved way's line before the reserving
       lookup takes the way
   * - ``early_wake_copy_port``
     - 136
     - chains of atomics on twelve lines whose handoffs meet
   * - ``dbuf_read_behind_merge``
     - 137
     - partial writes whose beats arrive late, each followed by an atomic and
       a read once of its line
   * - ``pool_vector_bypass``
     - 138
     - every CA shares full-map lines, then evicts and reads them again at
       once
   * - ``stash_review_s1``
     - 141
     - one stream's slow partial write and four full writes of one set,
       stashed to a CA whose partition has four ways
   * - ``stash_review_s2``
     - 142
     - a read and an atomic behind a partial stashing write that is taken,
       and behind one that is declined
   * - ``stash_review_s3``
     - 143
     - a stash whose target held the line, with another sharer slow to
       answer its invalidation
   * - ``stash_review_s4``
     - 144
     - stashes to a CA whose outstanding reads use the writers' ``txn``
       values
   * - ``stash_review_s5``
     - 145
     - stash fields on a read once, an atomic, a CA read and writes to
       non-CA targets
   * - ``stash_outcomes``
     - 146
     - take, decline, every cause of a drop and every cause of a cancel,
       with the four counts
   * - ``stash_dirty_partial``
     - 147
     - a partial stashing write over a line another CA holds dirty
   * - ``stash_target_wb``
     - 148
     - the target's own write-back of the line, admitted before and after
       the stashing write
   * - ``stash_victim``
     - 149
     - an install that evicts a way of the target's partition, and one that
       waits for a victim entry
   * - ``stash_pool_empty``
     - 150
     - a stash in flight while its partition reaches its pool limit
   * - ``stash_stream_mix``
     - 151
     - one stream mixing stashed and plain writes, read back to front by a
       CA and an IO agent
   * - ``stash_install_dbe``
     - 152
     - filter double-bit errors and poisoned ways found by the install
       lookup
   * - ``stash_many``
     - 153
     - 24 stashes from four writers to one CA, taken or declined at random
   * - ``stash_reset``
     - 154
     - reset in mid-stash, and a stashing write in the first cycle after
       reset
   * - ``perf_stash_latency``
     - 155
     - cycles from a stashing write's admission to its first stash beat,
       with the home idle
   * - ``stash_review_s6``
     - 156
     - a partial write, plain or with its stash dropped, whose sharer
       answers late while the owner's read unique waits behind it
   * - ``stash_review_s7``
     - 157
     - a second stashing write of a line offered to the target while it
       waits for the cancel beats of the first
   * - ``stash_review_s8``
     - 158
     - the target moved to another partition between a stashing write's
       lookup and its install
   * - ``stash_wrong_answer``
     - 159
     - a target that answers its stash offer with another response, takes
       it twice or takes it after declining, and a take from another CA
   * - ``stash_pool_empty_full``
     - 159
     - stashes taken with one pool vector left and with the pool empty,
       each installed as a pointer entry with the target as sole owner
   * - ``stash_snp_credit_wait``
     - 160
     - a stash offer held while only the SNP credit kept for forwarding
       snoops is left, then sent once the credits return
   * - ``stash_drop_early_wake``
     - 161
     - a partial write whose stash is dropped on a lost tag word wakes the
       read behind it before its memory write
   * - ``stash_order_ack``
     - 163
     - five writes from one state each, run plain, with the stash dropped,
       taken and declined, with fixed fabric and memory latency. The order
       ack must never come later with the stash.
   * - ``stash_target_evict``
     - 164
     - the target's evict of the line admitted before the stashing write,
       with its answer delivered or held, and sent after the write's
       admission, and the target's write-back of the installed line while the
       write waits for an older write of its stream
   * - ``stash_reset_phases``
     - 165
     - reset during the install lookup, between the two stash beats, and
       between the beats and ``RSPI_COMP_ACK``, each followed by a stashing
       write in the first cycle after reset

``make scale`` runs ``rand_sharing`` and ``rand_sharing_stash`` at 200,000
transactions, ``perf_stream_share`` over 100,000 cycles and the ``sf`` unit
test on ten seeds, outside CI. Its last whole run, on commit c1be902, passed
every part. The list of top-level runs (``dv/scale_tests.txt``) ran again on
commit ce61a55, with the retry and grant queue rule of the present RTL, and
passed with no superset error in any run. It reused a testbench build of the
same tree without coverage (``REUSE_BUILD=1``). The four random runs gave the
same loads, latencies and stash counts as the runs on commits c1be902 and
28dd46e, and ``perf_stream_share`` moved from 0.5% to 0.6%. The ``sf`` unit
test on ten seeds, whose RTL has not changed since, last ran on commit
c1be902.

.. list-table:: Rows of the top-level runs of ``make scale`` on commit ce61a55
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - Loads checked, mismatches
     - Worst request latency
     - Other figures
   * - ``rand_sharing`` 101
     - 160,228, 0
     - 1,205 cycles
     - 200,031 transactions
   * - ``rand_sharing`` 102
     - 160,568, 0
     - 1,236 cycles
     - 200,031 transactions
   * - ``rand_sharing_stash`` 103
     - 155,985, 0
     - 1,188 cycles
     - 5,417 stashing writes, 2,528 taken, 2,889 declined, none dropped or
       cancelled
   * - ``rand_sharing_stash`` 104
     - 155,882, 0
     - 1,222 cycles
     - 5,390 stashing writes, 2,438 taken, 2,952 declined, none dropped or
       cancelled
   * - ``perf_stream_share`` 72
     - 47,367, 0
     - 1,304 cycles
     - largest share deviation 0.6%

Admission review tests
~~~~~~~~~~~~~~~~~~~~~~

The four ``review_`` tests check the rules of design review rows 19 to 22 as
the specification states them (Admission rule and Trackers held for a
partition in the specification). They reach the home only through its ports
and registers. Each test works out from the rule which requests must be
admitted or retried and what ``STATUS.TRK_FREE`` and the four ``OCC_TRK``
counts must read at rest, and the reference model checks every
transaction's messages and its end.

``review_trk_held_min_lowered`` holds 56 trackers for partition 0 at its
minimum of 56, then lowers that minimum to 0 and raises partition 1's to 108.
The held trackers then count as free, so 64 trackers are free and 64 are
owed, and every request of partition 0 beyond its agents' first must be
retried. While those requests arrive, the test reads ``TRK_FREE`` about every
four cycles. The count must never rise by more than two a cycle, and it must
read 64 from the count of cycle T + 33 on, where T is the completing cycle of
the ``TRK_MIN1`` write (a pause of four cycles, then 28 cycles of two
returns). Partition 1 and its idle CA then ask for what they are owed, and
none of their 57 requests may be retried.

``review_trk_held_first_tracker`` has two cases. In the first, CA 1 takes its
first tracker while a tracker is held for its partition at its minimum, and
it must take a free one, so ``TRK_FREE`` falls by one and the held tracker
stays held. The second case concerns two transactions of one partition that
complete together. The specification lets the home end at most one tracker
per cycle, so no test can bring two ends into one cycle. Instead, the
acknowledgment of a CA's read and the AXI write response of an IO agent's
atomic, both of partition 1, reach the home in one cycle, and the test
checks at the ports that this happened in three rounds. Before they arrive
H'(1) is 5 at a minimum of 4, so one of the two trackers must be freed and
the other held.

The second case can observe the counts at rest before and after each round
(``OCC_TRK1`` 7 and ``TRK_FREE`` 121, then 6 and 122), and ``OCC_TRK1`` read
about every four cycles from the cycle in which H'(1) first reaches 4 to the
end of the last round. That count must never read below 6, which is H'(1) of
4 plus the first trackers of the two agents. The case cannot observe in which
cycle each tracker ended, which of the two was held, or whether the home
judged both in one cycle, and it misses a drop shorter than the gap between
two reads. No admission can tell either, because a tracker held at H'(1) =
min(1) and a freed one with partition 1 owed one leave every other partition
the same F less what is owed. A credit grant that would be an agent's first
tracker is not run at the top level. The tracker unit test covers it.

``review_order_after_retry`` has CA 3, alone in partition 1, send a fresh
read of class 0 just after the grant that answers the first of its two
retried reads. The fresh read must be retried and admitted after the older
retried read is resent, and a read sent once both are resent must be
admitted. ``review_trk_moved_agent_first`` moves CA 5 from partition 0 to
partition 1 while it holds a tracker in partition 0. With 122 trackers free
and 122 owed, a request of partition 2 beyond its agent's first must be
retried. After partition 1's minimum is raised to 1, CA 5's next request
there lowers what is owed and must be admitted, and when CA 5's tracker in
partition 0 ends, it must be held for partition 0.

Each test ran on a build of this tree and on a build of a copy of it whose
``rtl/trk`` directory is that of commit 80eb531, from before rows 19 to 22
were built, on the seeds of ``dv/run_tests.sh``. The runs gave:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - This tree
     - Copy without the fixes
   * - ``review_trk_held_min_lowered``
     - passed. Partition 0's 64 requests were all retried, ``TRK_FREE``
       read 64 from the count of cycle T + 28 on in 13 reads, and none of
       partition 1's 57 requests was retried
     - failed. Partition 0 was admitted 43 requests beyond its agents'
       first, ``TRK_FREE`` read 21 with ``OCC_TRK0`` at 51 instead of 64
       and 8, and 36 of partition 1's 57 requests were retried
   * - ``review_trk_held_first_tracker``
     - passed. CA 1 took a free tracker, three rounds had both messages at
       the port in one cycle, and ``OCC_TRK1`` never read below 6 in 361
       reads
     - failed in the first case, because CA 1 took the held tracker
       (``TRK_FREE`` 123 and ``OCC_TRK0`` 5, expected 122 and 6). The second
       case passed there as on this tree
   * - ``review_order_after_retry``
     - passed. The fresh read arrived 7 cycles after CA 3's first grant, was
       retried, and was admitted 13 cycles after the older read's resend
     - failed, because the fresh read was admitted on arrival, 16 cycles
       before the older read's resend
   * - ``review_trk_moved_agent_first``
     - passed
     - failed, because CA 5's request in partition 1 was retried and its
       tracker in partition 0 was not held for partition 0 when it ended
       (``OCC_TRK0`` 3, expected 4). The request of partition 2 was retried
       there as on this tree

Atomic old values
~~~~~~~~~~~~~~~~~

The IO model hands the old value of every atomic to the scoreboard, which
places the atomic at the end of its line's write order once the line's
latest value holds that doubleword, and records the new value there. The line's
serial order is the admission order, which is not visible at the port, and
DAT_OUT answers of different transactions may reach their agents in either
order. An atomic answered ahead of the one before it on the line therefore
waits until that one has been placed. It must be placed within 2,000 cycles,
the bound on every request, and an atomic still waiting when a test ends is
reported by the scoreboard. Among waiting atomics that returned the same
value, one that leaves the value unchanged (a failed compare-and-swap, for
example) is placed first, because it cannot take the place of another. The
placed atomics of a line thus always form one serial order, and an old value
that no point of that order holds fails the test.

On a build of the tree before commit 90bd49f, which changed the order in
which the agent models resend retried requests, ``io_atomic_cas``, ``uc_cas_counter``,
``dir_amo_chain_latency``, ``early_wake_copy_port``,
``dbuf_read_behind_merge``, ``err_log_protocol`` and the IO tests
(``io_read_write``, ``cc_partial_dirty``, ``dir_stream_slow_snoop``,
``dir_stream_cross_slice``, ``dir_write_beat_stall``, ``dir_dat_in_stall``,
``park_release_invalid``, ``dir_sf_dbe_state``, ``err_owner_ack`` and
``cc_pool_empty``) passed. On a build of the tree of commit 4f1752f, ``io_atomic_cas``,
``uc_cas_counter``, ``early_wake_copy_port`` and ``dbuf_read_behind_merge``
passed again. In every run all atomics of the first five tests (730) were
placed on arrival and none after a wait, so no answer reached its agent
ahead of the one before it on its line. A run of ``early_wake_copy_port``
with each line's four atomics sent from the four IO agents, on a copy of the
tree, also placed all 240 on arrival. That variant passed with the earlier
model as well, so it was not added.

A copy of the tree with the RTL of commit 4f1752f, taken before that testbench change, whose
atomic unit answers each atomic with the old value of the atomic before it
(a stale old value) under a plusarg, failed ``io_atomic_cas`` and
``uc_cas_counter``. The IO model reported an atomic whose old value no point
of its line's order held for 2,000 cycles, and at the end the scoreboard
reported 10 and 9 such atomics, besides the tests' own counter checks.

Pool, class weight, retry count and maintenance tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``cc_pool_empty`` gives every CA model 320 lines (the model holds up to 512,
and the other tests set 16 or fewer). The pool lines fall in four groups of
360, each shared by four CAs, and CAs 8 to 15 are moved to partition 1, so
the pool runs empty while neither partition is at its limit. All 20 agents
run. The CAs read, write and evict, and each IO agent reads once from any
group and writes the lines of its own group. The test reads ``OCC_POOL0`` and
``OCC_POOL1`` every 16 cycles. When their sum reaches 1,024 the pool is empty,
and the agents turn to writes until the sum is back at 768, which needs
released vectors. The test then turns back to reads. It passes when the pool
has run empty and come back three times, when an invalidation has reached a
CA outside its line's group (which only a broadcast entry sends), and when the
usual checks hold: no data mismatch, the single-owner checker over every
copy, the filter superset monitor, the 2,000-cycle bound on every request,
the reference model, and the occupancy registers against the reference model
at rest.

Near the empty pool the port does not show which entries got a vector, so the
reference model keeps the mode of such an entry open until the entry's next
unique request, write or victim shows it. At rest the test therefore first
writes every line whose mode is still open, from the IO agents, and checks
that the reference model has settled each one. It then compares
``OCC_SF``\ *p* and ``OCC_POOL``\ *p* with the reference model. Last, it
writes every pool line, after which no full-map entry is left, and both
``OCC_POOL`` registers must read zero. A vector that the filter dropped
without giving it back to the pool stays counted and fails that check.

``qos_weights`` keeps the request buffers full with short transactions. Each
CA owns two lines that the other CAs read (forwarded) and evict again, so no
request is retried and both classes wait (even CAs are class 0, odd CAs
class 1). A request leaves the request buffer when its CRD pulse is sent, so
the test counts the CRD pulses of each class while both classes have requests
in the buffers. With weights of 3 and 1, and of 1 and 4, class 0 must take
75% and 20% of those picks, within 5 points.

For the credit grants the test works in bursts. It lets every CA thread
finish its read and evict, sets a minimum of 108 for partition 3, which has
no agents, and then has all threads send their reads at once while their
evicts are held back. Each CA keeps only its first tracker, and the other
reads are retried. Once the request buffers are empty, no fresh read or
retry has come for 32 cycles and each class has at least 16 retries pending,
the minimum returns to zero. The trackers are then free, so no head fails its
reservation, and RSP_OUT carries nothing but the grants, so the backlog is
granted at up to one grant a cycle while both classes wait and the weights
alone decide each grant's class. The test counts the ``RSPO_CREDIT_GRANT``
flits of each class while both classes have retries pending, burst after
burst until there are 400, and their shares must follow the same two weight
settings within 5 points.

The test also checks the two bounds of the specification exactly as they are
stated, with no margin. In the request buffers (Channels and credits in the
specification), at most
``AGING_LIMIT`` + 19 requests of other agents may be picked from the cycle in
which an agent gets a head until its next pick, and at most 1,042 in any case.
A pick is seen as its CRD pulse one cycle later. An agent with a request
waiting gets a head in the cycle of its previous CRD pulse, and a request
that finds no other request of its agent waiting becomes the head in the
cycle after it arrives, as the specification states. The bound under the
limit is checked for
every head that starts after the last ``QOS_CTRL`` write, in the
ingress windows (limits of 1,023, and of 64 with weights of 15 and 1) and in
the grant bursts (limits of 1,023, and of 4 with weights of 15 and 1). The
bound of 1,042 is checked for every head after the warm-up. No resent
request passes a fresh one in this test, because the ingress windows retry
nothing and the grant bursts start with empty request buffers.

The grant wait bound (Grant wait in the specification) is checked in every
burst. The fabric model
returns RSP_OUT credits in the next cycle for the whole test. The bound's
start T is the fifth cycle after the completing cycle of the write that
returns the minimum to zero, after the four cycles of paused admission. From
then on, at most one read per CA thread is live or reserved (96 of 128
trackers) and at most 20 trackers are owed to agents, so a tracker can be
reserved for every agent under the admission rule, and no offer is refused for RSP_OUT, because nothing but the grants
uses it. An agent with a class c retry pending must then see its next grant
of class c by cycle T + 20 × (``AGING_LIMIT`` + 4) + 32, where T is the
latest of the bound's start, the cycle after its first retry and the cycle
after its previous grant. The test fails if an RSP_OUT flit other than a
grant or a fresh request appears while the bound is checked, because the
bound's conditions would then not be known to hold. The bursts with weights
of 15 and 1 and a limit of 4 cycles give the bound of 192 cycles, and the
others 20,572 cycles.

``err_retry_count_full`` keeps the trackers full with reads whose
acknowledgments the fabric holds back, while CA 15, driven flit by flit by the
test, holds one tracker and has 255 fresh requests refused, so its class 0
count is full. It then sends one more fresh request, reusing a ``txn``
against the agent rules, because an agent that keeps to them cannot have a
256th request outstanding. That request must be dropped with its credit
returned and no answer, logged as code 11 from source 2 with the agent and
line, counted as a protocol error, and must raise ``IRQ_STATUS.PROTOCOL``.
After the release exactly 255 grants must reach CA 15, and every request is
answered once.

``maint_wait_full`` keeps a lookup in every pipeline slot, so that the walker
finds no free slot. A request that is chained behind another on its line, or
retried, leaves its slot empty, so every thread of the test has lines of its
own. Each CA runs eight threads, and each thread reads its own line, which
another CA holds in O and forwards, and evicts it again 16 cycles after the
read has ended, by which time the read's tracker has ended too. Each IO agent
runs six threads that write lines of their own and two that read once lines
of their own, none of which a CA holds. Reads and evicts alone would need one
RSP_IN flit per lookup, and writes need three RSP_OUT flits, so the mix keeps
every channel below its rate, while the threads keep requests waiting in the
request buffers. The test puts a single-bit error into an empty row of each
of sets 0 to 47 and enables scrub with an interval of zero. The 48
corrections (counted in ``ERR_COUNT0``) must come within 48 times 80 cycles
and no sooner than 48 times 64, and every row must be clean afterwards. The
test reads the walker's wait counter in the cycle in which each operation
takes its slot. Every operation on sets 0 to 47 must visit them in order,
take its slot with the counter at its full count of 63, and come at least 64
cycles after the previous one. The walker alone may refuse waiting requests
in at most one cycle for each operation. The rate at which requests leave
the buffers during the scrub must be at least 63/64 of the rate before it,
less 0.02. The first-error log must hold code 1 from source 3 in set 0,
``IRQ_STATUS.SF_SBE`` must be set, and the occupancy registers must match
the reference model at the end.

``retry_aging_zero`` sets ``QOS_CTRL.AGING_LIMIT`` to 0. CA 15, driven flit
by flit by the test in class 1, takes one tracker and keeps it by holding back
its acknowledgment. CAs 0 to 13 then fill the trackers in class 0 with reads
whose acknowledgments the fabric holds back, so their further requests are
retried and wait for grants that cannot be reserved. A second class 1 request
of CA 15 is retried, and no grant may reach CA 15 in the next 500 cycles,
while it holds its tracker. CA 15 then acknowledges its first read. From then
it holds no tracker, so one can always be reserved for it, and its
``RSPO_CREDIT_GRANT`` must follow the acknowledgment within 20 × (0 + 4) +
32 = 112 cycles (Grant wait in the specification), while at least two class
0 retries still wait. The test then releases the holders, and every request
must be answered once and every retry granted once. On a build of this tree
the grant came 7 cycles after the acknowledgment, with 214 class 0 retries
waiting. On a copy of the tree whose retry engine picks aged heads in the
fixed order of its FIFOs, the test failed, because no grant came within 1,111
cycles of the acknowledgment.

``qos_grant_wait`` checks the grant wait bound where it holds only because
FIFO heads age. ``QOS_CTRL`` holds weights of 15 and 1 and an aging limit of
1, so the bound is 20 × (1 + 4) + 32 = 132 cycles, and the fabric returns
RSP_OUT credits in the next cycle. Each CA first takes in M the lines that
the others will read, so every read is forwarded. CAs 0 to 9 are class 1 and
read two lines each, and CAs 10 to 15 are class 0 and read 24 each, while
partition 3 is owed every tracker beyond the agents' first and the fabric
holds back the CAs' RSP_IN flits for 400 cycles. Each CA keeps its first
tracker, and every other read is retried, so ten class 1 agents wait with one
retry each behind 138 class 0 retries. The test then returns the minimum to
zero and checks every grant against the bound as ``qos_weights`` does, from
the fifth cycle after that write completes. An engine that served class 1 by
weight alone would give it one offer in 16, so the last waiter would wait for
about 148 grants, and the test requires that figure to exceed the bound by
at least 8 before it releases the trackers. The bound's conditions are
checked at the ports. No RSP_OUT flit other than a grant and no fresh request
may appear, and in every cycle the trackers held or reserved, counted per
agent from the ports and raised by 4 for the counts' lag, must leave F - 1 at
least what is owed under the admission rule, where every agent seen holding
nothing counts as owed.

``qos_head_start`` checks the ingress aging bound for requests that find
their agent's request buffer empty, which become the head in the cycle after
they arrive (Channels and credits in the specification). CAs 0 to 11 run the
forwarded reads and evicts of ``qos_weights`` in class 0, twelve threads each,
which keeps their buffers full. Under weights of 15 and 1 and an aging limit
of 4, CAs 12 to 15 are class 1 and each send one read of a line of its own,
all four together, in 40 rounds. Without aging, the last of the four would
wait for about 16 picks for each probe ahead of it. Every head is held to
at most 4 + 19 = 23 other picks from the cycle in which it starts, as in
``qos_weights``. At least 100 probe requests must have found their
buffer empty, and at least 20 of them must have seen more than 4 other picks,
so that the stream is known to have contended.

Both tests ran on a build of the tree of commit 2f36adc, and each once on a
build of a copy of that tree with one fault. Both passed again in ``make
test`` after the request buffer began to pass resent requests ahead of fresh
ones (commit 2c1e434). Each copy was built without the bound checker that
asserts the same bound in simulation (``shn_rty_queue_checker`` and
``shn_wrr_arb_checker``), so that the test's own checks decide. The copy for
``qos_grant_wait`` is mutant m38, run by ``dv/mutants/run.sh`` with
``CHECKERS_FILELIST`` naming the checkers without the queue checker.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - This tree
     - Copy with a fault
   * - ``qos_grant_wait``
     - passed. Ten class 1 agents waited behind 138 class 0 retries. The 148
       grants came in 154 cycles, and the longest waits were 21 cycles in
       class 1 and 12 in class 0, against 132. At most 105 trackers were
       held or reserved, which left at least 4 beyond what a grant needs.
     - the retry engine never ages a FIFO head (m38). The test failed on
       its grant wait check: the first waiter past the bound was granted 137
       cycles after the bound's start, against 132, and the run stopped at
       that first error (``+stop_on_error``, as the mutant runner runs it).
       The mutant runner reported m38 killed by ``qos_grant_wait``. Run
       again by the runner with every bound checker, the copy was stopped
       first, in cycle 2,165, by ``a_wait_placed`` in
       ``shn_rty_queue_checker``.
   * - ``qos_head_start``
     - passed. 160 probe requests found their buffer empty, and 139 of them
       saw more than 4 other picks. At most 17 other requests were picked
       while a probe was the head, and at most 17 while any request was,
       against 23.
     - the ingress arbiter never ages a request that found its agent's
       buffer empty. The test failed, but not on its aging check. The four
       probe reads of the first round did not complete, the testbench
       reported them outstanding for more than 2,000 cycles, and the
       watchdog ended the test at 60,000 cycles. No aging check fired,
       because the check judges a request only when it is picked
       (``qos_head_start_at_pick`` in ``dv/known_issues.txt``).

``qos_weights`` ran again on the same build and passed with the
figures of Measured results in the README at that time.

``err_retry_count_full`` passes since the home drops such a request without
an answer and logs its line. ``cc_pool_empty``, ``qos_weights`` and
``err_retry_count_full`` ran once on a build of a copy of the tree that
adds, in the RTL of the copy only, one fault for each test, selected by a
plusarg. Without a plusarg that build is the design of this tree.
``cc_pool_empty`` ran again on such a build of a copy with a pool leak as its
fault. ``qos_weights`` with its bound checks and
``err_retry_count_full`` ran again on a build of this tree, and
``qos_weights`` on a build of a copy of the tree with the RTL of that time,
taken before commit 90bd49f changed the order in which the agent models
resend retried requests, whose ingress
arbiter and retry engine take both class weights as one under one plusarg,
whose ingress arbiter takes the aging limit as 1,023 under another, and
whose retry engine never ages a head under a third. The runs gave:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - No fault selected
     - Fault selected
   * - ``cc_pool_empty``
     - passed. The pool ran empty three times and came back three times
       within 42,333 cycles (81,970 commands, 76,393 loads checked, no data
       mismatch, no single-owner report, no superset or reference model
       report, worst request 958 cycles), and 12 invalidations showed
       broadcast entries. At rest 489 lines still had an open mode. After
       their writes the occupancy registers matched the reference model's
       934 entries, and with every pool line written both ``OCC_POOL``
       registers read zero. Before the writes were added, the test failed
       at rest with ``OCC_POOL0`` and ``OCC_POOL1`` at 379 and 381 against
       the model's 377 and 380. A dump of the filter RAM at that point
       found exactly 379 and 381 full-map entries holding 760 different
       vectors, with 262 vectors in the free list and 2 prefetched, and the
       nine entries whose mode differed from the model's were all entries
       the model held open.
     - a full-map entry invalidated by a write keeps its vector (one
       episode, 40,000-cycle limit). The occupancy check after the settling
       writes found ``OCC_POOL0`` and ``OCC_POOL1`` at 378 and 383 against
       the model's 187 and 207, and with every line written they still
       read 378 and 383. An earlier fault, releases ignored by the pool,
       was stopped by the bound free-list checker before the test's own
       checks.
   * - ``qos_weights``
     - passed. Class 0 took 0.750 and 0.200 of the ingress picks (4,219 and
       4,224 picks with both classes waiting) and 0.773 and 0.197 of the
       grants (418 and 416 grants with both classes pending, in 14 bursts
       each). In the request buffers at most 31, 39 and 55 other requests
       were picked while a request was the head, under limits of 1,023,
       1,023 and 64 (bounds 1,042, 1,042 and 83), and at most 18 in the
       bursts under a limit of 4 (bound 23). The longest grant wait was 159
       cycles against the bound of 192 under a limit of 4, and 165 cycles
       under a limit of 1,023.
     - both class weights taken as one in the ingress arbiter and the retry
       engine. Class 0 took 0.500 of the ingress picks and 0.499 and 0.501
       of the grants, and the test failed on all four shares. The aging and
       grant wait bounds held (at most 17 other picks against 23, waits up
       to 144 cycles against 192). With the ingress aging limit taken as
       1,023 instead, the shares held and the aging bound failed: up to 127
       other picks against the bound of 83 under a limit of 64, and up to
       86 against 23 under a limit of 4. With the retry engine
       never ageing a FIFO head, the test passed. Its worst grant wait was
       158 cycles against 192, with up to 18 class 0 grants in a row
       against 5 on the design, so the bursts are too short for the grant
       wait check to catch that fault. ``qos_grant_wait`` catches it.
   * - ``err_retry_count_full``
     - passed on a build of this tree. CA 15 had 255 retries by cycle 2,014
       and no grant while the trackers were full, the next fresh request
       was dropped and logged with its line, and 255 grants reached CA 15
       after the release. The first run, on an earlier design, found code 11
       from source 2 for agent 15 with ``ERR_COUNT6`` and ``PROTOCOL`` as
       specified, but the dropped request was also answered ``RSPO_RETRY``
       (256 retries against 255 grants at the end), and ``ERR_LOG_LINE``
       read zero, both against Errors and Registers.
     - no error reported at a full count. The test failed on the count, the
       log, the source and the interrupt.

The table gives ``maint_wait_full`` on seed 132 on commit 2493b6b, whose
filter banks have a write port, and on a tree whose banks were one-port RAMs
with a write queue, with two copies of that tree. Each copy changes only the
assignment of the walker's urgent signal in ``shn_sf_walk.sv``. The first
also refuses requests in the cycle in which the operation takes its slot, so
requests are refused in two cycles for each operation, and the second never
takes a slot ahead of requests. The copies were built with an earlier IO
agent model, under which the one-port tree gave the same counts. On the
one-port tree and its copies the traffic left the request buffers at 0.911
requests a cycle before the scrub, with no request chained or retried, and
the walker's refusals were counted only in cycles in which a full write queue
did not hold the pipeline input. On commit 2493b6b the traffic left them at
1.000 requests a cycle. The two copies have not been built on the present
tree, so it is not shown that the check fails on them at that rate.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Build
     - Result
   * - one-port banks
     - passed. The 48 corrections took 3,328 cycles (69.3 a set), each
       operation took its slot at the full count of 63, in set order, and
       requests left the buffers at 0.916 a cycle during the scrub. The
       walker alone refused waiting requests in 48 cycles.
   * - commit 2493b6b
     - passed. The 48 corrections took 3,328 cycles (69.3 a set), and
       requests left the buffers at 0.987 a cycle during the scrub. The
       walker alone refused waiting requests in 48 cycles.
   * - refused in the take cycle
     - failed on the refusal count. The 48 corrections took 3,328 cycles,
       every operation took its slot at the full count, and requests left
       the buffers at 0.908 a cycle, within the rate bound, but the walker
       alone refused waiting requests in 96 cycles for 48 operations.
   * - no urgent path
     - failed. No scrub operation took a slot in 7,684 cycles, so no row
       was corrected and all 48 rows still held their errors.

The CA model's larger capacity widens the copies that the single-owner
checker reads in every test. A ``rand_sharing`` run of 3,000 transactions
(seed 11) took the same 8,442 cycles with the same worst latency on the
build of the current tree (with coverage) as on the build of the tree before
the change (without coverage), and 16.7 against 13.1 CPU seconds.

Set reservation order
~~~~~~~~~~~~~~~~~~~~~

``dir_resv_oldest`` gives partition 1 a single way, keeps it busy with a hot
line written by four CAs, and then sends 32 misses of fresh lines in the set,
each 48 to 88 cycles after the one before and at most five outstanding. With
one way every miss must pass through the set reservation, so the test checks
at the ports that the misses get their first data beat in the order they were
sent, each within 200 cycles of the last acknowledgment of the older requests
on the set, and that their lines are evicted in the same order. It was
written from the specification alone. On commit 138e237, whose filter gave a
freed reservation to the first all-busy lookup to reach HP4, it failed on
seeds 162 to 167 (seed 162: 39 pairs of misses out of order, seven more than
200 cycles behind, worst 1,231 cycles). With the refusal order of commit
a2efee3 it passed in ``make test`` (32 of 32 misses refused, none out of
order or over the bound).

Stash tests
~~~~~~~~~~~

The ``stash_`` tests check cache stashing of I/O writes as the
specification states it (Stashing writes, and Errors and Registers for the
refused stash field and the counts). They reach the home only through its
ports, registers and the testbench access to the filter RAM, and they take
every expected value from the specification. Each test records the port
messages of every stashing write and checks them against the steps of a
stash: one ``SNP_STASH`` with the write's ``htid`` after its
``RSPO_ORDER_ACK``, the target's answer, for a take two beats with the
take's ``txn`` and state M carrying the merged line and no memory write,
for a cancel two beats with state I and one memory write, for a decline or
a drop one memory write after the answer and no beats, and
``RSPO_WRITE_COMP`` after the target's ``RSPI_COMP_ACK`` and the write
response. It then reads the four stash counts and the target's cache. The
CA models take or decline as each test forces them, and the reference
model checks every stash on its own.

``stash_review_s1`` gives partition 1 (the target ca3 and the writer) four
ways and slows the memory fill of the stream's first write, a partial
write of line A, by 700 cycles. Full writes of lines B to E of the same set
follow in stream order and are installed into the four ways, where they wait
for A. A's install must then be cancelled (four taken, one cancelled), and
the writes complete in stream order. The test checks that B to E were
installed before A was offered, so the case really arose.

``stash_review_s2`` chains a read of ca5 and an atomic behind a partial
stashing write. After a take the successor's ``SNP_FWD_SHARED`` or
``SNP_INV_HOME`` to the target must come after the target's
acknowledgment and the write's completion, and the read must be forwarded
by the target (ca3 in O, ca5 in S). After a decline, with every AXI write
response held back, the successor must get its data after the decline and
while the write's memory write still waits for its response, without a
memory read.

``stash_review_s3`` makes the target a sharer of the line and holds another
sharer's answers in the fabric for 300 cycles. ``SNP_STASH`` must follow
every invalidation answer, for a full and for a partial write. Before each
write, the fabric keeps back every RSP_OUT credit that the home returns
while full writes of other lines use 15 of the 16 credits, so the write's
grant takes the last one. Its ``RSPO_ORDER_ACK`` then waits at the home
until the credits are given back, 200 cycles after the slow answer, and
``SNP_STASH`` must not come before it.

``stash_review_s4`` keeps three reads of the target (``txn`` 0 to 2)
waiting 700 cycles for memory, while two writers with ``txn`` 0 and 1
stash to it. Each stash's beats must carry the ``txn`` of its take answer,
and each read must get exactly its own two beats.

``stash_review_s5`` sends a stash field on a read once, an atomic, a CA's
read and writes naming agent 18 or 31, and a target without the stash bit.
Each refused field must log code 11 with ``STASH`` set, source 1, the
requester and its line, add one to ``ERR_COUNT6`` and ``STASH_DROPPED``,
and the request must run without a stash. The target without the stash bit
must log nothing.

``stash_outcomes`` goes through a take, a decline, the four causes of a
drop (partition disabled, target in another partition, a lost tag word in
the write's row, an owner that answers its ``SNP_INV_HOME`` without data)
and the two causes of a cancel (the only way of the mask busy with a slow
read, a tag word lost between the offer and the install), and checks each
outcome and the growth of the four counts.

``stash_review_s5`` also sends a read once with a stash field while
partition 3 is owed every spare tracker, so that it is retried. Nothing may
be logged or counted at the retry, and the resend must be logged and counted
once.

``stash_review_s6`` makes ca0 the owner (O) and ca1 a sharer (S) of a line,
delays ca1's snoop answers by 300 cycles and sends a partial write of the
line, once without a stash and once with a stash that is dropped because
stashing is off. ca0's read unique is sent once ca0 has answered its
``SNP_INV_HOME``. The write's ``RSPO_ORDER_ACK`` and the first beat of the
read must both come after ca1's answer.

``stash_review_s7`` gives partition 1 one way, which a slow read keeps busy.
A partial stashing write W1 to ca3 is taken and its install cancelled,
and every DAT_OUT beat to ca3 is held in the fabric for 300 cycles from
W1's offer. W2, a full stashing write of the same line in the same stream
from another IO agent, must then be offered while ca3 waits for W1's beats,
and declined. The test checks that W2's memory write follows the response
of W1's, that memory ends with W2's line and that the completions keep
stream order.

``stash_review_s8`` fills ways 0 to 7 with partition 0 lines and ways 8 to
15 with partition 1 lines, and moves the target ca3 from partition 0 to
partition 1 after the offer while its take answer is held back. The install
must make exactly one victim, a partition 0 line, and place the stashed
line in ways 0 to 7.

``stash_wrong_answer`` makes the target ca3 break the answer rule of
Stashing writes, one case a line and a stream. ca3 answers the offer with
``RSPI_SNP_ACK``, with ``RSPI_SNP_DATA`` and its two snoop beats, or with
``RSPI_COMP_ACK``, and each of these writes must end as a decline. The snoop
beats are sent once at once and once 150 cycles later, so that code 14 can
be read alone. ca3 also takes an offer twice, which must leave the stash
taken once, and takes an offer after its decline, both while the write runs
and after it has ended. ca5 sends a take with the write's ``htid`` ahead of
ca3's decline, and ahead of ca3's take. Each case checks the error log and
the seven error counts after a clear, the four stash counts, the port
messages, memory and ca3's line, and then a read of the line by ca12. A
write with no ``RSPO_WRITE_COMP`` after 3,000 cycles fails its case, and the
next case runs.

``stash_pool_empty_full`` shares 1,023 lines among four CAs each, which
leaves one vector of the 1,024-vector pool, and sends a stash that is
taken. ``OCC_POOL0`` must still read 1,023. A second stash is offered with
its take answer held in the fabric while another line takes the last vector
and one more line finds the pool empty and becomes broadcast, so
``OCC_POOL0`` reads 1,024 before the answer and must still read 1,024 after
the install. Both installed entries must be pointer mode with the target as
sole owner, read through the testbench access, and the next unique request
of each line must be forwarded by the target alone.

``stash_snp_credit_wait`` keeps every SNP credit return in the fabric while
an upgrade invalidates 15 sharers, so only the credit kept for forwarding
snoops is left. A stashing write to another line must then not be offered
for 400 cycles after its ``RSPO_ORDER_ACK``, and once the credits are given
back it must be offered and taken with the write's data.

``stash_drop_early_wake`` drops the stash of a partial write on a lost tag
word in its row and holds the AXI address channels once the write's fill is
on its way. A read behind the write must get the merged line from the data
buffer before the memory write, with no offer and one drop counted.

``stash_dirty_partial``, ``stash_target_wb``, ``stash_victim``,
``stash_pool_empty``, ``stash_stream_mix``, ``stash_install_dbe``,
``stash_many`` and ``stash_reset`` check the cases of the table of a stash
and other operations and of Reset. ``stash_victim`` predicts the victim way
from the replacement rule, and its second part fills the 13 victim entries
partition 1 may take with held victims, so that the install must wait for
one to end and is then taken. ``stash_pool_empty`` reaches the partition's
pool limit (one vector) while the take answer is held. ``stash_reset``
arms the write for the first cycle after reset by turning the read once
that the IO model arms into a write. ``perf_stash_latency`` prints the
cycles from the write's admission (its ``RSPO_DBUF_GRANT``) to the first
stash beat, with the home idle and no fabric latency. The specification
gives no target for it.

``stash_order_ack`` runs five cases (a full write of an invalid line, of a
line the target shares with two CAs and of a line the target holds in E, and
a partial write of an invalid line and of a line another CA holds dirty). Each
case brings its line to the same state five times and sends one write of one
stream: without a stash, with a stash while ``STASH_CTRL`` is off (a drop),
with a stash the target takes, with one it declines, and without a stash
again. The run uses ``+fab_lat=0 +crd_lat=0 +axi_pace_pct=0
+axi_stall_pct=0``, so the cycles from the write's acceptance at the port to
its ``RSPO_ORDER_ACK`` repeat exactly. The two plain writes must take the same
number of cycles, or the comparison is void and the test fails, and no stash
variant may take more. Only one write is in flight at a time, so that no other
write's stash shares the pipeline with the write measured, because the
specification bounds the order ack only against the write's own stash.

``stash_target_evict`` races the target's ``REQ_EVICT`` with a stashing write.
An evict admitted first must get ``RSPO_COMP`` before the write's order ack,
and the write must send the target no snoop. The target then takes, or, when
the fabric holds the evict's ``RSPO_COMP`` for 150 cycles, declines because
its evict is outstanding. An evict sent after the write's admission, with the
target's snoops slowed by 100 cycles, must get one ``SNP_INV`` from the write,
make the target decline, and get ``RSPO_COMP`` only after the write's
``RSPO_WRITE_COMP``. An installed line is in M, so the target gives it up with
a write-back. The last case holds the AXI response of an older write of the
stream for 400 cycles, so that the taken write waits with its line installed,
and the target writes the line back meanwhile. The write-back must be granted
only after the taken write's completion, which follows the older write's, and
memory must end with the stashed line.

``stash_reset_phases`` resets the home three times in a stash that the target
takes: three cycles after the take reaches the port, before any beat; in the
cycle after the first stash beat; and after both beats while the fabric holds
the target's ``RSPI_COMP_ACK``. A stashing write from another IO agent is
armed for the first cycle after each reset. Nothing of the cut stash may
appear after reset, ``STASH_CTRL`` and the four counts must read 0, and the
armed write must be dropped when software leaves stashing off (first reset)
and taken when software enables partition 0 during the initialization (the
other two).

``rand_stash_take_mix`` gives the CAs take rates with ``+stash_take``, a list of
percentages separated by commas that repeats over the 16 CAs. Besides the
checks of ``rand_sharing_stash``, each CA must have been offered a stash. A CA
at 0% must never take and never get stash beats, a CA at 100% must have a
stash installed, and a CA in between must have both.

The four tests passed on a build of a copy of commit 73a4ec8 whose testbench
differs only by a port shim between the home's RSP_OUT and DAT_OUT outputs and
the testbench, which passes every flit through unless a ``+fault`` plusarg of
the copy is given. ``stash_order_ack`` measured the same cycles in every
variant (8, 23, 25, 21 and 8 for the five cases). ``rand_stash_take_mix`` had
425 stashing writes, 187 taken and 238 declined. With a planted fault in that
copy, three tests failed on their own checks: ``stash_order_ack`` when the
shim held the order ack of a stashing write for four cycles,
``stash_target_evict`` (the later and installed cases) when it held the
``RSPO_WRITE_COMP`` of a stashing write for 60 cycles, and
``rand_stash_take_mix`` when the CA models ignored the take rates. When the
shim sent a stash beat again after reset, ``stash_reset_phases`` failed on the
reference model and an RTL credit assertion before its own check of the
beats after reset ran, so that check has not been seen to fire.

Each stash test was first run on a copy of the tree whose RTL has no
stashing, the tree of the specification's change. Every one failed:
``STASH_CTRL`` and the counts answered PSLVERR, no ``SNP_STASH`` was sent,
so every take, decline and cancel check failed and no target held a
stashed line, ``stash_review_s2``'s read was answered by the home with E
instead of a forward, ``stash_victim`` saw no victim, ``stash_many`` saw no
stash answer, and ``stash_review_s5`` found no code 11 log with ``STASH``.
That run used the tests as they stood before the last changes listed in
Results of the stash tests below, which add checks.

Results of the stash tests
^^^^^^^^^^^^^^^^^^^^^^^^^^

On the stash RTL of commit 574d9c2, with ``JOBS=2 bash dv/run_tests.sh``,
13 of the 15 tests passed, and ``stash_outcomes`` and ``stash_many`` failed.
After the filter fix of commit 2697f83, the rehearsal of ``.ci/run`` on
commit 274b56a ran all 15: ``stash_outcomes`` passed, ``stash_many`` failed
on the fault of its port records, and ``stash_review_s4`` failed, as
``dv/known_issues.txt`` states. The other 12 passed. ``perf_stash_latency``
printed 29 cycles from admission to the first stash beat (14 to the offer,
10 from the take answer to the first beat).

``stash_wrong_answer`` fails on commit 2359dfe, whose RTL is that of 19f5255, as
``dv/known_issues.txt`` states. The home logs code 13 for each of the four
writes whose target answers with ``RSPI_SNP_ACK``, ``RSPI_SNP_DATA`` or
``RSPI_COMP_ACK``, and code 14 for the snoop beats, but none of those writes
gets ``RSPO_WRITE_COMP`` within 3,000 cycles. The second take, the two stray
takes and the two late takes pass every check of their cases. In a copy of
the tree outside the repository, the CA model followed its ``RSPI_SNP_ACK``
with a take 20 cycles later. The home then sent both stash beats in M, and
the reference model reported them as stash beats after a decline.

Cancels in the random stash runs
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``rand_sharing_stash`` never cancels an install, because its pool of six
lines in each of four sets never holds all 16 ways of a set busy. Four
plusargs of the random test let installs meet both causes of a cancel that
Stashing writes gives. Without them the run is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Effect
   * - ``+stash_ways=N``
     - ``WAY_MASK0`` is written to ways 0 to N-1 before traffic starts, so
       the lines of one set can hold every way of partition 0 busy
   * - ``+pool_sets=S``, ``+pool_lines=L``
     - the random pool has L lines in each of S sets (4 and 6 by default)
   * - ``+stash_errors=P``
     - at P% of the take answers the test loses the tag word of an unused
       way in the stash's set (two data bits flipped in the filter RAM),
       unless the row already holds an error

Only ways outside the mask are damaged. They stay invalid, so the error
makes no victim and leaves every held line listed, and the reference model's
victim checks and the filter monitor's read of the filter RAM stay as they
are. The reference model keeps its exact stash checks. It accepts a cancel
only when, at some cycle from the take answer to the first stash beat, at
least as many other lines of the set were in flight as the target's partition
has ways, less one for a set reservation, or when the test placed a filter
error in the set at some time since the write arrived. The install lookup
runs somewhere in that window, so the model cannot judge the set at the beat
alone. An
error counts from the flip until the test reads the row clean again. A drop
is accepted for the same filter errors, beyond the drops that the model
predicts. The model counts each cancel by the cause that allows it, busy
ways first, so a cancel that both causes allow counts as busy.

The run fails when ``+stash_ways`` is below 16 and no install was
cancelled, and when ``+stash_errors`` is set and no cancel is explained by a
filter error alone. Each check was seen to fail once on this testbench:
with ``+stash_ways=15`` the six lines of a set cannot fill the mask, and seed
301 saw no cancel, and with two sets and three ways (seed 201) every cancel
was also allowed by busy ways.

With ``+stash_ways=2`` the filter-error check is skipped. The model then
allows a cancel as busy while one other line of the set is in flight, which
the random traffic nearly always has, so it credits every cancel to busy
ways (146 of 146 on seed 204 before the reservation order was fixed, 139
of 139 after). The
run also does not hold its requests to 2,000 cycles there, because Set
reservation gives no cycle bound for a wait on the reservation (see Traced
stalls and faults). It prints the worst latency, and fails when no lookup
reserved after waiting, while ``a_resv_oldest`` and ``a_resv_wait_bound``
check the order.

The runs below used ``JOBS=2 COVERAGE=0`` and ``dv/run_tests.sh`` with a test
list, with ``+txns=4000 +stash_percent=100 +filter_backdoor`` for every
``rand_stash_cancel`` run. Except for the first row, they ran on a build of
commit a1c9111. An earlier build without the last reference model change of
that commit gave the same counts. Seed 205 is the entry of ``make test``, the
others were probes.

.. list-table:: Outcomes of the random stash runs
   :header-rows: 1
   :widths: 26 14 10 10 10 10 10 10

   * - Run
     - Sets, lines, ways, errors
     - Stashing writes
     - Taken
     - Declined
     - Dropped
     - Cancelled
     - Result
   * - ``rand_sharing_stash`` 13, commit e7f40ff
     - 4, 6, 16, none
     - 257
     - 50.2%
     - 49.8%
     - 0%
     - 0%
     - pass
   * - ``rand_sharing_stash`` 13, commit a1c9111
     - 4, 6, 16, none
     - 257
     - 50.2%
     - 49.8%
     - 0%
     - 0%
     - pass
   * - ``rand_stash_cancel`` 205
     - 4, 6, 4, 30%
     - 273
     - 20.5%
     - 57.1%
     - 0.4%
     - 22.0%
     - fail
   * - ``rand_stash_cancel`` 206
     - 4, 6, 4, 30%
     - 268
     - 24.3%
     - 54.5%
     - 0.4%
     - 20.9%
     - fail
   * - ``rand_stash_cancel`` 207
     - 4, 6, 4, 30%
     - 266
     - 24.4%
     - 54.5%
     - 0.8%
     - 20.3%
     - fail
   * - ``rand_stash_cancel`` 208
     - 4, 6, 4, none
     - 282
     - 37.2%
     - 48.6%
     - 0.4%
     - 13.8%
     - fail
   * - ``rand_stash_cancel`` 202
     - 2, 6, 3, none
     - 315
     - 3.2%
     - 58.4%
     - 0%
     - 38.4%
     - pass

Seed 13 ran 24,468 cycles with a worst request latency of 1,291 cycles, the
same on commit e7f40ff and with the new plusargs, so they leave it as it
was. Its shares differ from the 46.5% and 53.5% of 256 stashing writes in the
rehearsal on commit 274b56a, which was built with coverage. That difference
was there on commit e7f40ff and has not been traced. Seed 205 ran 17,525
cycles (worst request latency 1,417 cycles) and 16 s, and its cancels were
56 allowed by busy ways and 4 by a filter error alone, from 35 lost tag
words. Seeds 206 and 207 had 53 and 48 busy cancels and 3 and 6 filter
error cancels. Seed 202 ran 31,610 cycles.

Every run on four masked ways failed on one or two drops that the
specification does not allow, with no other error of the scoreboard, the
filter monitor or the checker. The reference model names the latest filter
error of the write's set in each report, and none was in the set after the
write arrived (in seed 205 the row was clean again at cycle 6081 and the
write arrived at cycle 6086). In each, a stashing write was replayed behind
an ordinary victim of its own line, then ran as a miss and wrote memory with
no ``SNP_STASH``. Seed 208 placed no filter error. Stashing writes drops a
stash behind an error or sweep victim of its own line only, so this is
was a design fault. It was fixed in the filter and tracker (commit 53dc181),
whose unit tests failed on the tree without the fix. On the fixed design seed
205 then failed on a reference-model report of a request that began behind a
stashing partial write whose stash had been dropped. The model settled such a
drop only at the write's next message, and it now ends the write first when a
request for its line begins. Seed 205 passes since, with 23.8% of its 269
stashing writes taken, 55.0% declined, 0.4% dropped and 20.8% cancelled (53
cancels by busy ways, 3 by a filter error alone). Two probes with more
crowded sets, two masked ways on two sets of five lines (seed 204) and four
masked ways on one set of eight lines (seed 203), also held requests longer
than the checker's 2,000-cycle bound (worst 2,205 and 2,233 cycles, and 2,084
for seed 204 after both fixes). They are not in ``make test``.

Faults planted at the ports
^^^^^^^^^^^^^^^^^^^^^^^^^^^

To show that the stash checks of the reference model, the scoreboard, the
filter monitor and the CA models can fail, faults were planted at the home's
ports in a copy of the tree at commit e7f40ff, outside the repository. In
that copy a testbench module sat between the home's ports and the fabric,
the memory and the APB master, and rewrote, held, dropped or forged port
traffic. Each run planted one fault, named by a plusarg of the copy, on the
fourth event that the fault applies to (for example the fourth take
answer). With no fault, ``rand_sharing_stash`` and four directed stash tests
passed on the copy. The copy was built through the build lock and removed
after its runs, as was the second copy named below.

Every ``rand_sharing_stash`` run was seed 13 with ``+txns=3000
+filter_backdoor``. A directed test ran on its seed in ``dv/run_tests.sh``
with ``+filter_backdoor``, and its fault was planted on the first event. The
last column gives the first check that fired, and others where they add to
it.

.. list-table::
   :header-rows: 1
   :widths: 30 18 14 38

   * - Fault
     - Planted at
     - Test run
     - Check that fired
   * - both beats of a taken stash sent in E
     - DAT_OUT state
     - ``rand_sharing_stash``
     - reference model, stash beats in M or I, and the CA model's beat
       state check
   * - both beats of a taken stash sent in I
     - DAT_OUT state
     - ``rand_sharing_stash``
     - reference model, a cancel while the target's mask had free ways
   * - a cancel's beats sent in M
     - DAT_OUT state
     - ``stash_review_s1`` and ``stash_outcomes``
     - reference model, a memory write by a taken stash, then the test's
       outcome check and the filter monitor (target holds a line the
       design's filter does not list)
   * - one data bit of a stash beat flipped
     - DAT_OUT data
     - ``rand_sharing_stash``
     - scoreboard, at the target's install
   * - ``err`` set on both stash beats
     - DAT_OUT ``err``
     - ``rand_sharing_stash``
     - reference model, stash beat ``err`` zero, and the CA model
   * - stash beats with another ``htid``
     - DAT_OUT ``htid``
     - ``rand_sharing_stash``
     - reference model, DAT_OUT for no request, and the CA model's beat
       ``htid`` check
   * - an AXI write of the line between the take answer and the beats
     - AXI write channels, beats held until its AW
     - ``rand_sharing_stash``
     - reference model, no memory write for the taken stash
   * - an AXI write of the line just after the beats, while the write
       still holds its line
     - AXI write channels
     - ``rand_sharing_stash``
     - not at the fault (see below)
   * - ``RSPO_WRITE_COMP`` forged once both beats were out, the real one
       dropped
     - RSP_OUT
     - ``rand_sharing_stash``
     - reference model, WRITE_COMP after the target's ``RSPI_COMP_ACK``
   * - ``RSPO_ORDER_ACK`` held until after the offer
     - RSP_OUT
     - ``rand_sharing_stash``
     - reference model, ``SNP_STASH`` after ``RSPO_ORDER_ACK``
   * - ``SNP_STASH`` forged at the write's grant, ahead of its beats, the
       real offer dropped
     - SNP
     - ``rand_sharing_stash``
     - reference model, the offer after both write beats and every
       invalidation answer
   * - ``SNP_STASH`` sent to the next CA
     - SNP ``dst``
     - ``rand_sharing_stash`` with ``+stop_on_error``
     - reference model, ``SNP_STASH`` to the target
   * - ``SNP_STASH`` dropped and a decline forged into the home
     - SNP and RSP_IN
     - ``rand_sharing_stash``
     - reference model, a drop where none is allowed, then no stash outcome
       at the write's end and ``STASH_DECLINED`` one above the model
   * - ``STASH_TAKEN`` read one high
     - APB read data
     - ``rand_sharing_stash``
     - reference model, ``STASH_TAKEN`` count

The write just after the beats was the one fault that no check caught where
it happened. The reference model had stopped expecting a memory write of the
taken stash at its beats, so it kept the write as an orphan. In the random
run the next stashing write of the line took the orphan as its own, and the
model reported a memory write before that write's offer 46,000 cycles later.
The model now flags any memory write of a line that a taken stash still
holds when no transaction expects one. On a second copy, of commit 472ad52
with the same port module, this fault fired that check in the cycle of the write
(cycle 1,664) in ``rand_sharing_stash``, and ahead of the test's own count of
memory writes in ``stash_outcomes`` and ``stash_review_s1``. With no fault,
``rand_sharing_stash`` passed on that copy. On the tree itself at commit
1db33bd, ``REUSE_BUILD=1 JOBS=2 COVERAGE=0 bash dv/run_tests.sh`` with the 17
stash tests and ``rand_sharing`` on seeds 11 and 12 gave 18 passed and 0
failed, with ``stash_many`` failing as ``dv/known_issues.txt`` lists it and
``stash_review_s4``, which is listed there, passing.

The fault with the offer sent to the next CA was detected at cycle 1,316,
but without ``+stop_on_error`` the run went on until the 3,000,000-cycle
watchdog of the random test and was stopped by the wall clock after 15
minutes, so it was run again with ``+stop_on_error``.

The check that a stashing write has one outcome fires first only when the
model has settled a partial write's stash as dropped on an early successor
and the home then offers it. A copy of the testbench sent ``SNP_STASH`` for
such a write on the home's SNP port, in the next idle SNP cycle after the
successor's data. In ``stash_drop_early_wake`` (seed 161) the reference
model then reported ``expected one stash outcome ... seen SO_DECLINED after
SO_DROPPED`` at cycle 13,175, ahead of the test's own check. The same test
passed on that copy without the planted offer.

Faults planted for the empty pool and the early wake
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The checks of ``stash_pool_empty_full``, and the check of
``stash_drop_early_wake`` that the read's data comes ahead of the memory
write, were run against faults planted in the RTL of a copy of the tree at
commit e740158, outside the repository. Each fault was one changed line,
switched on by a plusarg of the copy, so that one testbench build of
``dv/run_tests.sh`` (under the build lock) served every run. Without a
plusarg the copy is the design itself, and on it both tests passed. Each run
used the test's seed and plusargs from ``dv/run_tests.sh``, without
``+stop_on_error`` and with ``+verilator+error+limit+100000``, so that the
run went on past a bound assertion to the test's own checks. The last
column lists the assertions and the test's checks that fired, in order. The
one-line form of each fault is the row of ``dv/mutants/mutants.tsv`` named
in the first column.

.. list-table::
   :header-rows: 1
   :widths: 8 36 16 40

   * - Row
     - Fault
     - Test
     - What fired
   * - m53
     - a partial write that asked for a stash never hands its line to an
       early successor, even when the filter dropped the stash
       (``shn_trk_entry``, ``passes`` tests ``stash_req`` instead of
       ``stash_hold``)
     - ``stash_drop_early_wake``
     - the test's check alone: the read's data at cycle 1,734 came after
       the memory write at 1,566
   * - m54
     - every install asks the pool for a vector, which its pointer entry
       never uses (``shn_sf``, ``fmp.alloc``)
     - ``stash_pool_empty_full``
     - ``a_install_quiet`` of the filter checker, then ``OCC_POOL0`` reads
       1,024 after the install with one vector left, 1,023 full-map entries,
       and ``OCC_POOL0`` reads 1 with every pool line written
   * - m55
     - an install that finds no free vector becomes a broadcast entry
       (``shn_sf_decide``)
     - ``stash_pool_empty_full``
     - ``a_install_quiet``, ``a_install_entry`` (filter and table
       checkers) and ``a_exclusive_alone``, then the sole-owner check of the
       second install and the check that no other CA is invalidated by the
       next unique request
   * - m56
     - the install lookup carries the writer's agent instead of the target
       (``shn_trk``)
     - ``stash_pool_empty_full``
     - ``a_install_entry``, ``a_opcode_legal``, ``a_owner_named`` and
       ``a_exclusive_alone``, then the sole-owner checks of both installs.
       The next unique request was forwarded to ca0, which the reference
       model and ca0's model flagged, and then hung, so the run was stopped
       by hand before the watchdog
   * - m57
     - the pool limit compare is one short, so the last vector is never
       granted (``shn_fmp``)
     - ``stash_pool_empty_full``
     - ``OCC_POOL0`` reads 1,023 with the last vector taken and the stash
       offered, with a further line shared, after the install into the empty
       pool and after the unique requests, and 1,023 full-map entries, with
       no assertion
   * - m58
     - a write of a full-map line keeps its vector (``shn_sf_decide``,
       ``vector_release``)
     - ``stash_pool_empty_full``
     - ``OCC_POOL0`` reads 1,024 with every pool line written, then the
       occupancy check against the reference model, with no assertion
   * - m59
     - a third sharer that finds no free vector becomes a pointer entry
       instead of broadcast (``shn_sf_decide``)
     - ``stash_pool_empty_full``
     - ``a_superset``, then the check that the last pool line is broadcast,
       then the reference model and the scoreboard at the writes
   * - m43
     - the taken count counts every action but an install
       (``shn_trk_stash``, the fault of m43)
     - ``stash_pool_empty_full``
     - the stash counts of the empty-pool case (``STASH_TAKEN`` grew by 9,
       expected 1)

No check survived its fault, so no test was changed. Two checks of
``stash_pool_empty_full`` were not seen to fire: that the next unique
request of a stashed line is forwarded by the target, and that the target's
copy is then invalid. The one fault that reached them (m56) hung the unique
request first. The setup checks, which hold the take answer until the pool
is empty, check the testbench's own stimulus and were not run against a
fault.

Row m102 was written for those two checks. Its install lookup writes a
filter entry with no owner (``shn_sf_decide``, ``new_owner.valid`` is
cleared for an install), so the next unique request of the line is served
from memory and the target keeps its copy in M. On a copy of the tree of
commit 93a8559 built without the bound checkers, as for m80 to m84 above,
``stash_pool_empty_full`` (seed 159) ran to its end. The sole-owner checks
of both installs fired first (cycles 15,095 and 16,734). At the unique
request of the first line the reference model (data from the home where a
forward was due, cycle 16,879), the scoreboard (stale data, cycle 16,887)
and the port checker (two CAs in M or E) fired, and then at cycle 16,890
both checks: the request was not forwarded by ca12, and ca12 still held the
line in M. Both fired again for the second line at cycle 17,047. Run as
``make mutants_top`` runs a row (``dv/mutants/run_one.sh``, with the
checkers and ``+stop_on_error``), m102 was killed by the filter checker's
``a_install_entry`` at cycle 14,986. On the design with the checkers,
``stash_pool_empty_full`` passed with ``+stop_on_error``.

Traced stalls and faults
------------------------

Every stall that a probe or a seed showed was traced to its cause. The
traces below give the chain of events in testbench cycles (time divided by
ten).

The filter unit test on seed 3 stopped draining at cycle 27,356 with 22
errors. Partition 2 of that test masks the single way 12. At cycle 10,652
the test breaks the tag words of line 13 in way 12 and line 37 in way 14 of
set 3, so both ways become poisoned. Every later miss of partition 2 in set
3 first sweeps its own line and then finds no candidate way, because a
poisoned way is never a victim (Filter replacement). It replays as all-busy
without a reservation, which also excludes poisoned ways, and six such
lookups were still replaying when the test began to drain. The stimulus
expected them to end without the poisoned-way clear, which the Maintenance
table names as the only way to return a poisoned way. The test now runs the
clear, with traffic stopped, before it drains, and checks the error victims
that the clear makes. Such a miss is now served in I without an entry once
it has swept its line (Poisoned way mask). The test poisons way 12 of a
clean set with a second way and checks that a read, a read unique and an
upgrade of partition 2 there are each served in I within 200 cycles, with no
entry, victim or reservation, before the clear, and that a read of partition
2 takes way 12 in E after it. With the filter of the tree before that change,
seeds 1 to 3 failed those checks with the miss replayed as all-busy, and the
top-level test ``err_poison_mask`` hit its 100,000-cycle watchdog on the RTL
of commit e740158.

With that fixed, seed 9 showed a fault of the filter. At cycle 21,313 a read
in HP4 made an idle way with a lost state word of set 12 an error victim and
wrote the row with that way freed. In the same cycle an install of set 12 was
in HP3 with the lost-word flag of its HP2 decode, which the HP4 update did
not clear, so the install was cancelled on a row that no longer held a lost
word. A stashing write in the same place would have had its stash dropped.
The row error of a lookup in HP3 now counts only the lost words that the
HP4 update leaves in the row. The ``sf`` unit test has the case (a stashing
write and an install each one cycle behind a lookup that evicts a lost way
of their set), and failed it on seeds 1 to 3 with the filter of the tree
before the fix. ``make test`` runs the ``sf`` unit test on seeds 1 to 3, and
``make scale`` on seeds 1 to 10, which all passed.

``stash_no_memory_write_held``, a bound assertion of the tracker, fired at
cycle 2,382 of ``stash_outcomes`` (seed 146) on the stash RTL of commit
574d9c2, run on commit 261a72b, which adds the stash tests and has the same
RTL. In that case the owner answers the partial write's ``SNP_INV_HOME``
without data at cycle 2,376, so the merged line is flagged and the stash
must be dropped. The tracker frees the stash at the edge at which the offer
stage picks the write (2,381) and requests its memory write in the next
cycle, while the offer stage reports the drop only in that cycle, so the
checker's record of a held stash cleared a cycle late. The RTL was right
and the assertion wrong. Commit d395ff4 masks the tracker's own dropped
flag in that assertion. That change alone was then applied to a worktree of
commit 261a72b outside the repository and ``stash_outcomes`` was run on seed
146, with the Verilator flags of that commit's ``dv/run_tests.sh``, whose
verilation was split from the C++ compile so that it could take the build
lock. No assertion fired, and the case of
the flagged line (admitted at cycle 2,356, completed at 2,411) passed its
checks. The test still failed in its two filter error cases, where the home
offered a stash that had to be dropped or cancelled, which is the filter
fault that commit 2697f83 fixed.

``rand_stash_cancel_narrow`` runs the random stash test on two masked ways,
two sets of five lines and lost tag words (seed 204). On the filter that gave
a freed reservation to the first all-busy lookup to reach HP4, three reads
were outstanding for more than 2,000 cycles counted from the agent's slot
(worst 2,205), and the read of agent 13 replayed 68 times while a read
admitted 870 cycles after it took the reservation. The filter now keeps the
refused lookups in a queue in the order of their first refusal and gives a
freed reservation only to its head. ``shn_sf_checker`` asserts that no older
refused lookup waits when the reservation is taken (``a_resv_oldest``) and
that a lookup reserves after at most one reservation for each lookup that
was ahead of it, the holder included (``a_resv_wait_bound``).

With that order the same run had a worst latency of 2,401 cycles from the
agent's slot. A copy of commit d2a59a9 with probes in the request buffer, the
tracker and HP4, run through ``dv/run_tests.sh`` with a test list, traced it.
The read of agent 12 (line 0x1066 of set 100)
left its slot at cycle 73 and its REQ flit at cycle 88, so its latency from
the REQ flit was 2,386 cycles. It waited in the request buffer while the
home initialized and was admitted at cycle 1,065 as tracker 31, behind three
older requests on its line, which it then waited for in turn:

#. Tracker 9, a read admitted at cycle 1,043, missed with both ways busy at
   cycle 1,047, with tracker 4 holding the reservation and tracker 8 waiting
   ahead of it. It reserved at cycle 1,322, after those two reservations,
   and held the reservation until the six forwarded reads already chained on
   the reserved way's line had ended. It proceeded at cycle 1,595 and ended
   at cycle 1,751.
#. Tracker 18, a full write with a stash, looked up at cycle 1,757. Its
   install was cancelled at cycle 1,805 and it ended at cycle 1,838, which
   left the line invalid, so the next read missed again.
#. Tracker 26, a read, missed with both ways busy at cycle 1,847, with
   tracker 13 holding the reservation and trackers 16, 15 and 14 waiting
   ahead of it, two of them in set 101. The four reservations ended at
   cycles 1,859, 1,928, 2,098 and 2,189. It reserved at cycle 2,197,
   proceeded at cycle 2,306 and ended at cycle 2,456.

Tracker 31 then hit at cycle 2,461 and its agent's slot was freed at cycle
2,474. Every step is allowed by the specification: Reset and initialization
lets the request wait in the request buffer while the home initializes,
requests on one line are served in their chain's order, a declined or
cancelled stash leaves the written line invalid, and Set reservation gives
the home one reservation for every set, taken in refusal order, each held
until the chain on its line has ended. The bound that holds on two masked
ways is that order: each miss reserves after at most one reservation for
each lookup ahead of it (two for tracker 9, four for tracker 26), and a
request waits for every miss ahead of it in its line's chain. No cycle bound
is specified for either, and the 2,000-cycle figure is measured with the
reset way masks (Measured figures). The test therefore holds this run to
the reservation order and not to 2,000 cycles (see Cancels in the random
stash runs). In ``make test`` on commit a2efee3, with the changes of this
section, the run passed with a worst latency of 1,970 cycles and 268
reservations taken after a wait, with at most five lookups ahead.

A copy of the tree whose filter gives a freed reservation to any refused
lookup failed the ``sf`` unit test on ``a_resv_oldest`` in its reservation
order case. A copy that also left out ``a_resv_oldest`` and ran the previous
reference model failed it on ``a_resv_wait_bound``.

A seed sweep on commit d478298 ran seeds 1000 to 1012 of
``rand_sharing_stash``, ``rand_stash_cancel``, ``rand_stash_cancel_narrow``,
``uc_isolation_stash``, ``rand_sharing``, ``rand_cfg_rewrite`` and
``reset_mid_traffic``, each with its plusargs from ``dv/run_tests.sh``: 89 of
the 91 runs passed, with no hang, no data mismatch in 830,739 checked loads
and no superset error. In 8 of the 13 runs of ``rand_stash_cancel_narrow`` a
request took more than 2,000 cycles (worst 2,306 cycles, seed 1007), which
that test allows on two masked ways (``resv_wait_no_cycle_bound``). The two
failures follow.

``rand_stash_cancel`` with the plusargs of seed 205 failed on seeds 1000
and 1001 with a reference-model report of a cancelled install that had a free
way. On seed 1000 the IO agent 18 wrote line 0x866 of set 103 with a stash to
CA 5, which took it at cycle 11,730. The cancel beat followed at cycle 11,740.
Until cycle 11,738 three or four other lines of the set were in flight, and
only two remained at the beat, where the model judged the cancel. A copy of
the tree with a probe at the install lookup in HP4 showed that lookup at cycle
11,736 with all four masked ways busy, none reserved, so it was cancelled as
Stashing writes requires, and seed 1001 showed the same for line 0x2061 of
set 101 at cycle 13,687. The design was right and the model judged too late.
The model now keeps the most other lines of the set in flight at any cycle
from the take answer to the first beat and judges the cancel against that.
On a build of the probe copy, which carries that model, seeds 1000 and 1001
passed, and seeds 1002 to 1040 passed except 1016, 1017 and 1031, which
failed the test's check for a cancel that only a filter error explains
(listed in ``dv/known_issues.txt``). Seed 1016 failed that check with the
earlier model as well. A copy whose install lookup cancels whenever any
masked way is busy, with the filter checker's cancel assertion widened to
match, was built with the new model: ``rand_stash_cancel`` failed on seeds
205, 1000 and 1001 with reference-model reports of a cancelled install that
had a free way, so the check still catches a cancel that the busy ways do
not explain.

Test helpers that fork
----------------------

Verilator 5.052 inlines a task at each call site and keeps every variable of
the task that a fork branch reads in one copy for that site, even in an
automatic task. Two calls from one site that are live at once, such as the
branches of a ``join_none`` loop, therefore share those variables. Calls
from different sites, calls that follow one another and variables declared
in the fork itself are not affected. None of the helpers
``order_read_retried``, ``fair_window_start``, ``start_saturation``,
``wait_traffic_start``, ``pool_write_lines``, ``slot_start``,
``drop_lines``, ``stash_victim_full``, ``evict_buffer_sweep_case`` and
``start_random`` is called while another call of it is in progress. The
branches of ``start_saturation`` and ``evict_buffer_sweep_case`` that outlive
their call read copies declared in their fork. Each of these helpers counts
its calls in progress, and a call that begins while another is in progress
fails the test with an error that names the helper. A copy of the tree that
called ``drop_lines`` twice from a ``join_none`` loop failed
``dir_replay_spec_read`` with that error. Eleven other helpers with a fork
(``beat_partial_round``, the four ``owner_ack_`` helpers,
``stash_io_write_after_reset``, ``stash_s2_round``, ``stash_s5_case``,
``stash_s5_retried_case``, ``stash_s6_round``, ``stash_dbe_case``) and
``full_pool_fill`` were read and are called by one process at a time, but
have no such count. If you write a helper that several branches call at
once, put the fork in the caller.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit test
     - What it covers
   * - ``common``
     - the FIFO at several depths and the SECDED encoder and decoder at
       several widths
   * - ``csr``
     - register access, refused writes, the error log and the interrupt,
       after the register header check below
   * - ``sf``
     - the filter pipeline and the full-map pool, with the pseudo-LRU order,
       filter-hit lookups spread over the banks, the stash checks beside
       lost words and a lost tag XOR word and behind an ordinary or an error
       victim of the write's line, two scrub passes over a row whose tag
       XOR word alone is lost (logged once with way 0 and line zero, the row
       written back, a tag word lost later still rebuilt), then one over a
       row whose state XOR word alone is lost, and the reservation order (a
       younger all-busy lookup that reaches HP4 first after a reservation
       ends, while an older refused lookup waits)
   * - ``trk``
     - the tracker and the retry engine with a model of the home pipeline
       (admission, retry and grant, line chains, the stash refused after a
       replay behind an error or sweep victim), grant offers refused with
       five and six retry and grant flits waiting while RSP_OUT credits are
       held, new requests held above four flits in the cycle after such an
       offer, and a second build at 32
       trackers in which agents are moved one at a time under saturating
       load with a minimum of 2 in every partition
   * - ``ioamo``
     - the tracker with the I/O stream unit, the atomic unit, the snoop
       unit's response collection and the data buffer (stream order,
       atomics, byte-enable merge, stashing writes, wrong, stray and late
       answers to a stash offer, fills that come after the line is final and
       must leave it unchanged, an uncorrectable stash beat)
   * - ``mem``
     - the memory master against an AXI4 memory model, with speculative
       reads, cancels, tracker and victim writes, write-back buffer beats,
       AXI error responses and stray IDs (see Memory master unit test)
   * - ``snp``
     - the snoop unit alone (forwarding lane, multicast queues, response
       collection, victim buffer, stash offers), see Snoop unit test
   * - ``rx``
     - the ingress against a reference model of its credits, request
       buffers, arbitration and beat steering (see Ingress unit test)

Before it builds, the ``csr`` unit test runs ``dv/unit/csr/check_regs.py``,
which reads the register map, the ``STATUS`` fields, the interrupt bits and
the error code, source and count class tables of ``doc/interface.rst``. It
compiles a small C program against ``include/shn_regs.h`` with gcc and
compares every register offset (each index of the indexed registers), every
reset value, every field mask and shift, the partition map macros, the sizes,
and the sets of error codes, sources and count classes. It then compares the
register offsets and reset values that the unit and top-level tests type in,
and every row of the register map of ``reg_reset_access`` (offset, stride,
access type and reset value), which must list every register. It fails on a
register or table that it cannot parse, a missing macro, and a header offset
or reset macro that names no register of the map. The error codes, sources
and count classes are compared only as sets of values, because their names
in the header are not those of the specification, and the script prints the
header macros that it did not compare. Field positions that the tests type
in are not compared.

The check was run once on copies of the files, each with one planted
difference: ``SHN_SCRUB_CTRL_RESET`` changed to ``0x00100000u``, the
``SHN_OCC_SF`` stride changed from 16 to 4, ``ERR_LOG_INFO.SOURCE`` moved to
bits [27:25] in the specification only, ``REG_OCC_POOL0`` changed to
``12'h10C`` in ``dv/tests/shn_review_tests.svh``, ``STATUS_RESET_VALUE``
changed to ``32'h0008_8000`` in ``dv/tests/shn_err_tests.svh``, and, in the
same file, ``SCRUB_CTRL`` made write-only and ``POISON_COUNT`` taken out of
the test's register map. In each copy ``dv/unit/csr/run.sh`` failed before
its build, with the difference named.

Each mutant of ``make mutants`` runs in a copy of ``rtl/``, ``dv/``,
``doc/`` and ``include/``. A copy without the specification and the header
fails this check, so every register mutant would count as killed. Run in a
copy of ``rtl/`` and ``dv/`` alone, the equivalent mutant m18 was reported as
killed by ``unit:csr``, and in the full copy it survives as it should.

Memory master unit test
~~~~~~~~~~~~~~~~~~~~~~~

The ``mem`` unit test (``dv/unit/mem/run.sh BUILD [SEED]``) builds
``shn_mem`` with 16 trackers, 4 victim slots and 8 read and 8 write IDs, so
that the ID tables and the read queue fill within a few hundred cycles. The
testbench plays the home pipeline, the tracker, the snoop unit and the data
buffer on the unit's interface ports, and an AXI4 memory model on its AXI
ports. The memory model returns the beats of different read IDs interleaved,
with random latency and backpressure on every channel, and answers with
OKAY, EXOKAY, SLVERR and DECERR. Like ``shn_top``, the testbench gates the
AXI valid and ready signals with ``rst_n``.

Speculative reads and cancels are drawn per tracker over a pool of 24
lines. A cancel can come at any time after the issue: while the read is
queued, in the cycle of its AR, after the AR, or while its beats wait for
the data buffer. The stimulus keeps the rules that the tracker keeps
(AXI4 master, lines): at most one read whose data is used and no write on a
line at a time, while a cancelled read may still be outstanding beside a
write of its line. DAT_IN beats go to the victim slots, some of them dropped
or held by the snoop unit, and beats for trackers pass by the buffer.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - What the testbench checks
   * - fill and read completion
     - every fill beat names a tracker whose read is owed, comes once and
       carries the memory line. The completion follows both beats, carries
       the error flag of the burst, and never comes after a cancel.
   * - AR, AW, W
     - burst shape, cache and protection fields, line-aligned addresses of
       owed reads and accepted writes, IDs below the table size and unique
       while outstanding, W in AW order and never valid ahead of its AW, all
       strobes set, ``axi_wlast`` on the second beat, and the data of the
       data buffer or of the write-back buffer slot as written through
       DAT_IN
   * - R and B
     - ``axi_rready`` and ``axi_bready`` high in the first cycle after
       reset. While AR, AW and W stall and the data buffer takes every fill,
       R and B are taken within eight cycles.
   * - write requests
     - while the memory and the data buffer are always ready and tracker
       and victim writes are offered together, neither waits more than 64
       cycles to be accepted
   * - write completions
     - the ``htid`` and error flag of each B, in order, within three cycles.
       A tracker write's flag also carries an uncorrectable data buffer
       beat.
   * - ``err_events``
     - one read error per failed burst with its line, also for a cancelled
       read, one write error per failed B with its line, a data error for
       each uncorrectable data buffer beat, and one unexpected ID event for
       each R or B beat with an ID that has nothing outstanding
   * - reset
     - valid outputs, completions, events and ``ready_wbb`` low in reset

The run passes through mixed traffic, read ID exhaustion with every tracker
queued, a cancel storm under fill backpressure, write backpressure with
every write ID busy, the R and B flow check, tracker and victim writes
offered in every cycle, and two resets in mid-traffic
with an issue, a tracker write, a DAT_IN beat and a stray R and B in the
first cycle after each. A directed sweep issues every tracker while AR
stalls, cancels one, and issues it again 0 to 31 cycles after the cancel, so
that the new issue meets the old entry in the queue, at its pop, in the
stage and after its AR. Every read and write must finish within 6,000
cycles, and the run drains to idle twice. The test fails when any of these
cases is not reached. It builds and runs in under 30 s on one core with the
``-O0`` build of ``make test``, and it passed on seeds 1 to 30.

Snoop unit test
~~~~~~~~~~~~~~~

``dv/unit/snp/run.sh BUILD [SEED]`` builds ``shn_snp`` with 16 trackers and 8
victim entries and its bound checkers. The testbench plays HP4, the CAs, the
fabric, the data buffer, the write-back buffer and the memory master. It
issues tracker jobs (forwarding snoops with or without invalidations,
invalidations of a few CAs or of every CA but one, and owner data to the
home), victims (sharers with an owner that answers clean or dirty, broadcast
victims with at most one dirty answer and clean copies from eviction
buffers, and victims with nothing to snoop), and stash offers. Every snoop
is answered after a random delay, with the beats of a data answer ahead of
it or behind it, and SNP credits come back after a random delay. The data
buffer, the write-back buffer and the memory master apply random
back-pressure.

A model of every tracker and victim entry checks the following:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Check
   * - snoop flits
     - each flit is one that a job owes, with its opcode, CA, ``htid`` and
       line, and the forwarding fields only on a forwarding snoop.
       Forwarding snoops leave in job order, and the multicast flits of one
       partition leave job by job in job order.
   * - partition turns
     - a partition in the middle of a job waits for at most three multicast
       flits of the other partitions
   * - SNP credits
     - no flit without a credit, and no multicast or stash flit on the last
       credit
   * - stash offers
     - each accepted offer leaves once, in order, with its target, tracker
       and line
   * - tracker completion
     - one ``snpdone`` per job, only after every answer and both beats of a
       data answer, with ``data``, ``dirty`` and ``lost`` as answered, and
       within 200 cycles of the last of them
   * - victim buffer
     - ``avail`` of each partition is set exactly while more entries are
       free than other partitions hold none, ``next_vic`` is a free entry,
       and a victim is released once, after every answer, its beats and,
       when an answer was dirty, the write response
   * - victim data
     - a dirty victim writes its own line once, after the dirty beats,
       with both halves of the dirty answer in the write-back buffer, also
       when its beats came while another CA's dirty beats were kept and that
       CA then acknowledged. A clean victim writes nothing, and no owed
       tracker beat is discarded.
   * - error events
     - none in normal traffic, and one each for an excess credit return, an
       answer and two beats that no job owes, an owner that answers
       ``SNP_INV_HOME`` without data (``lost`` set), and each beat taken
       ahead of an acknowledgment

The run has a light random phase, a reset in mid-traffic followed by a job,
a victim and a stash offer in the first cycle after it, a heavy random phase
in which the credits and the victim entries run out, a directed fill of the
victim buffer (a victim of partition 1 ends, partition 0 then gets exactly
the entries that leave one for each other partition, and each other
partition still gets its own), bursts of one forwarding job or stash offer a
cycle behind broadcast invalidations, the faults above, beats ahead of an
acknowledgment (from a tracker's owner, and from a CA of a broadcast victim
whose kept dirty beats hold back another CA's dirty beats) and a light
phase. It
fails if it misses a corner it counts (credits run out, the last credit
used, a full victim buffer, an offer that waits, a stalled write, a beat
ahead of its answer, forwarding jobs queued behind others, three flits of
other partitions sent while one was in mid-job).

The run also sends ``RSPI_SNP_ACK`` from the target of a forwarding snoop,
which the specification drops and logs (code 13) and whose snoop stays owed.
The snoop unit once took it as the answer and logged nothing; on that RTL the
test fails with the tracker's job ended early and one code 13 event missing.

The mutant rows m26 and m75 to m79 name this test. m26 was a top-level row
before. The rows m75 to m79 were written by hand over the multicast flit
opcode, the lane's backlog bypass, the store of a victim beat beside a kept
dirty beat, the credit kept for the lane, and the ``dirty`` flag of a tracker
completion. All six were killed by
``MUTANT_IDS="m26 m75 m76 m77 m78 m79" MUTANT_JOBS=2 MUTANT_ROWS=unit bash
dv/mutants/run.sh BUILD snp``. The bound checker caught m77
(``a_victim_dirty_kept``) and m78 (``a_lane_credit_kept``) first, and the
testbench caught the other four. At least one check of each row of the
table was also seen to fire in copies of the tree, each with one planted
fault and without the bound checkers, so that the testbench and not an
assertion caught it (a stored beat replacing a kept dirty beat, a multicast flit on the
last credit, a forwarding flit without a credit, a clean victim written, a
victim or tracker finished with answers owed, a write of the wrong line, a
victim released before its write response, a busy entry offered, a stash
flit to the wrong CA, a multicast flit with line zero, no excess-credit
event, an owed beat discarded, a stray beat kept, ``snp_valid`` set in
reset, no ``snpdone``, ``lost`` never set, a victim linked behind the
wrong job of its partition, partitions served in fixed priority, a second
dirty beat never held, and no event for beats ahead of an acknowledgment).
Ingress unit test
~~~~~~~~~~~~~~~~~

``dv/unit/rx/run.sh BUILD [SEED ...]`` builds ``shn_rx`` with its bound
checkers and ``dv/unit/rx/shn_rx_tb.sv``, and runs each seed you give, or
seed 1. The unit is built with 24 trackers and 6 victim entries, so that
every steering range has htid values beyond it that must be dropped. The
testbench is the fabric and the agents on REQ, RSP_IN and DAT_IN, the
pipeline input's ready, the two sinks' readies of the beat broadcast and the
QoS registers. Its reference model follows Channels and credits, Encodings,
Atomics and Errors of the specification and checks the outputs in every
cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Area
     - Checks
   * - Requests
     - A request that has a credit and obeys the request rules reaches the
       pipeline input with every field unchanged and ``src`` set to its
       agent. Each agent's resent requests (``allow_retry`` clear) leave
       ahead of its fresh ones, each kind in arrival order, and the stimulus
       sends 0% to 100% of requests as resent, by phase. A request is held
       while the input stalls. A request is picked in every cycle in which a
       head waits and the input is free, and never in the cycle in which it
       arrives.
   * - Credits
     - A CRD pulse names the agent one cycle after each pick. The credit of a
       dropped request comes back once, in a cycle without a pick, and no
       agent gets more than four back. The RSP_IN credit follows each flit
       by one cycle, and the DAT_IN credit follows by one cycle each beat
       that leaves or is dropped.
   * - Arbitration
     - Aged heads are picked first, by round-robin among them, and heads of
       one class by round-robin. While both classes wait and no head is aged,
       each class is picked in runs of exactly its weight, except the first
       and last run of such a stretch, which may be shorter. No agent's head
       waits through more than ``AGING_LIMIT`` + 19 picks of others, and a
       resent request that takes the head's place keeps the agent's age.
   * - Responses
     - A response with opcode 1 to 6 is passed on unchanged one cycle later,
       and a reserved opcode is dropped.
   * - Beats
     - Beats leave in arrival order. A beat for trackers 0 to 23 waits for
       the data buffer's ready, one for entries 128 to 133 for the write-back
       buffer's ready, and one with any other htid is dropped without being
       offered. The broadcast shows the dropped beat in the cycle before its
       event. A stream of 120 beats into ready sinks must pass within 136
       cycles.
   * - Errors
     - Each of the six event bits is set one cycle after its flit, and never
       otherwise.
   * - Reset
     - No output or credit return is active in the cycle after a reset
       cycle, flits sent in reset are ignored, and flits on all three
       channels in the first cycle after reset are taken.

The directed cases fill every request buffer behind a stalled input and
send five flits beyond (without a credit, and from agents 20 and 31), send a
resent request, and then two, behind three fresh requests of one agent and
check that they leave first, send a resent request to an aged agent and
check that it is picked as the aged head, send
broken requests of each kind, fill the beat buffer behind stalled sinks and
overflow it, stream 120 beats, run six weighted phases with full buffers
(weights 3 and 2, 1 and 7, 15 and 1 at the largest aging limit, then limits
0, 5 and 60 with backpressure), reset for one and for three cycles with
every buffer full, and reset while the credit of a dropped request is still
owed. Then 24 random phases of 3,000 cycles draw the weights,
the limit, the rates, the broken flits, the backpressure and resets in
mid-traffic. After each phase the test drains and checks that every credit
is back. It prints ``PASS`` only without errors and when each of 25 counted
events, such as aged picks, resent requests picked ahead of older fresh
ones, class runs checked at their weight, beats
dropped for their htid and resets in mid-traffic, happened at least once.

The specification gives no latency for the RSP_IN credit and broadcast and
no order for the beats, so the test expects one cycle and arrival order, as
of one inbound FIFO. The model lets a sender use a credit in the cycle in
which its return pulse arrives, so a flit lacks a credit only when its
sender's count is zero after that cycle's pulse.

Each check of the table failed on at least one of 34 small faults planted
in copies of the tree outside the repository. Four of them (aged heads
first, the round-robin among aged heads, the wait bound and no pick in the
arrival cycle) were seen failing only in builds without the bound checkers,
whose assertions stop the run first on those faults.

Mutants
-------

``make mutants`` plants each one-line fault of ``dv/mutants/mutants.tsv`` in
its own copy of the tree and runs the test that the row names against that
copy. A row is killed when the test fails by its own check, an assertion or
its cycle watchdog. A build error or a wall-clock time-out is not a kill. A
top-level row's build and run share one wall-clock limit of 2,400 s, which
``MUTANT_TOP_WALL`` raises on a machine where the builds wait on each other. A
row that survives must be proved equivalent in ``dv/mutants/equivalent.txt``
or waived with its reason in ``dv/mutants/waivers.txt``, which holds at most
two rows. The units whose rows run in CI are listed in
``dv/mutants/ci_units.txt``.

A unit row runs its unit test with ``UNIT_STOP_ON_FAIL=1``, which ends the
test at its first failing testbench or seed, so a survivor still runs the
whole test. Each job builds its rows in one slot folder and shares a
compiler cache there with Verilator's ``--output-groups 0 -fno-dfg``, so a
fault recompiles mostly the files it changes. The rows that run whole (the
waived and equivalent ones) and the costliest unit tests start first, and a
job keeps to one unit test while that test has rows left. Only each row's
logs are kept. At most eight jobs run unless ``MUTANT_JOBS`` is set.

``dv/mutants/draw.sh`` draws the lines of a unit with ``shuf`` on a fixed seed
and takes each line's fault from a fixed list of control and data operators.
New rows are appended and the table is committed before they run. To draw
only among certain lines, you set ``DRAW_LINES`` to a file of ``FILE:LINE``
entries. To run only some rows, you name them in ``MUTANT_IDS``::

    MUTANT_JOBS=2 MUTANT_IDS="m38 m39" bash dv/mutants/run.sh build/mutants sf

The rows m38 to m45 were drawn with seed 2027 from the lines that cache
stashing added to the filter, register and tracker units, which
``dv/mutants/stash_lines.txt`` lists together with the command that wrote
it. The filter's added lines hold no data operator of the list, so its two
rows are control faults. The tracker rows name the ``ioamo`` unit test,
because only that test sends stashing writes through the tracker. The rows
ran alone with ``MUTANT_JOBS=2 MUTANT_IDS="m38 m39 m40 m41 m42 m43 m44 m45"
bash dv/mutants/run.sh build/mutants sf csr trk``, which gave:

.. list-table::
   :header-rows: 1
   :widths: 8 8 10 44 12 18

   * - Row
     - Unit
     - Class
     - Fault
     - Test
     - Result
   * - m38
     - sf
     - control
     - the install cancel flag defaults to 1
     - ``sf``
     - killed (checker assertion)
   * - m39
     - sf
     - control
     - the set reservation ends in every cycle whose HP4 stage holds no
       install
     - ``sf``
     - killed (reservation checks)
   * - m40
     - csr
     - control
     - a refused stash field is logged without its stash mark
     - ``csr``
     - killed (stash mark check)
   * - m41
     - csr
     - data
     - the stash count addresses step down from ``STASH_TAKEN``
     - ``csr``
     - killed (register reads)
   * - m42
     - csr
     - data
     - the stash counts subtract their events
     - ``csr``
     - killed (checker assertion)
   * - m43
     - trk
     - control
     - the taken count counts every tracker action but an install
     - ``ioamo``
     - killed (outcome without a stash)
   * - m44
     - trk
     - data
     - the dropped count subtracts an offer dropped from its slot
     - ``ioamo``
     - killed (count check)
   * - m45
     - trk
     - data
     - the dropped count subtracts a write refused its stash by the filter
     - ``ioamo``
     - killed (count check)

All eight were killed, so none needed a new test, a proof or a waiver. The
three unit tests passed on the design itself. For m38 and m42 a
bound checker assertion stopped the simulation before the test's own checks
were reached. In one-off builds without the checker, run on copies outside
the repository, ``sf`` failed m38 on its expected actions and ``csr`` failed
m42 on its count reads. The other 30 rows of the table were not part of this
run.

The rows m47 to m52 were written by hand over the lines of the three latest
changes to the filter, the tracker and the data buffer: the decline of a
waiting stash on any other response of its target (commit f92779b), the
data buffer's gate on late memory fills (2f34e58) and the filter's row error
judged on the row that the HP4 update writes (75c1397). The rows m53 to m59
hold the faults that were first planted for ``stash_pool_empty_full`` and
``stash_drop_early_wake`` (under Faults planted for the empty pool and the
early wake), moved to the unit test that catches them where one does. The
unit rows ran with ``MUTANT_JOBS=1 MUTANT_IDS=... bash dv/mutants/run.sh
build/mutants UNIT`` for the units ``sf``, ``fmp``, ``trk`` and ``dbuf``,
which gave:

.. list-table::
   :header-rows: 1
   :widths: 8 8 10 44 12 18

   * - Row
     - Unit
     - Class
     - Fault
     - Test
     - Result
   * - m47
     - sf
     - control
     - a lookup counts its own read's lost word only when the HP4 update
       writes its set
     - ``sf``
     - killed (stash and install checks)
   * - m48
     - sf
     - data
     - a lost way counts only when the HP4 update rewrites it
     - ``sf``
     - killed after the test was extended (stash check)
   * - m49
     - dbuf
     - control
     - a late memory fill is written into the line
     - ``ioamo``
     - killed (checker assertion)
   * - m50
     - trk
     - control
     - an entry records a fill whenever its last fill window was open
     - ``ioamo``
     - killed (event and memory checks)
   * - m51
     - trk
     - control
     - only a take or a decline ends a waiting stash
     - ``ioamo``
     - killed (checker assertion)
   * - m52
     - trk
     - control
     - every reply of the target outside an open offer is flagged
     - ``ioamo``
     - killed (unexpected response check)
   * - m53
     - trk
     - control
     - a write that asked for a stash never hands its line on
     - ``ioamo``
     - survived, so the row names ``stash_drop_early_wake``
   * - m54
     - sf
     - control
     - every install asks the pool for a vector
     - ``sf``
     - killed (install check)
   * - m55
     - sf
     - control
     - an install that finds no free vector becomes broadcast
     - ``sf``
     - killed (install check)
   * - m56
     - trk
     - data
     - the install lookup carries the writer's agent
     - ``ioamo``
     - killed (install lookup fields)
   * - m57
     - fmp
     - control
     - the pool limit compare is one short
     - ``sf``
     - killed (``tb_fmp`` grant check)
   * - m58
     - sf
     - control
     - a write of a full-map line keeps its vector
     - ``sf``
     - killed (pool release check)
   * - m59
     - sf
     - data
     - a third sharer with no free vector becomes a pointer entry
     - ``sf``
     - killed (snoop and entry checks)

m48 survived the ``sf`` test as it stood, because no case had a lost word
left in a row that the HP4 update of the set writes. The test now also
sends a stashing write and an install one cycle behind a lookup that evicts
one lost way while a second way, held busy, keeps its lost word. Both must
be refused (code 2) and cancelled. The test passed on seeds 1 to 3 with the
design and killed m48. ``ioamo`` sends no successor behind a stashing
write, so m53 is a top-level row of ``make mutants_top``, and ``fmp`` joined
``dv/mutants/ci_units.txt`` for m57. m53 was run only in the copy with the
plusarg switch, not by ``dv/mutants/run.sh``.
The rows m80 to m84 were written by hand, each removing the fix of one of
the design review rows S1 to S5 (see Design Review), with the review test
of that row as its test. m82 removes only the offer's wait for
``RSPO_ORDER_ACK``. The offer also waits for its line to be final, which
needs the same invalidation answers as the order ack, so
``stash_review_s3`` holds the order ack for want of an RSP_OUT credit to
tell the two apart. The rows run one build at a time, with the build lock
in ``TB_VERILATE_LOCK`` and a compiler cache in ``TB_CCACHE_DIR``::

    MUTANT_IDS="m80 m81 m82 m83 m84" MUTANT_JOBS=2 MUTANT_TOP_JOBS=1 MUTANT_TOP_WALL=10000 \
      COVERAGE=0 MUTANT_ROWS=top bash dv/mutants/run.sh build/mutants trk sf csr

.. list-table::
   :header-rows: 1
   :widths: 8 8 10 44 12 18

   * - Row
     - Unit
     - Class
     - Fault
     - Test
     - Result
   * - m80
     - sf
     - control
     - an install that finds every way of its mask busy replays instead of
       being cancelled (row S1)
     - ``stash_review_s1``
     - killed (checker assertion ``a_install_no_busy_replay``)
   * - m81
     - trk
     - control
     - a partial write hands its line to an early successor while its stash
       is offered (row S2)
     - ``stash_review_s2``
     - killed (checker assertion ``stash_no_pass_held``)
   * - m82
     - trk
     - control
     - the offer does not wait for the write's ``RSPO_ORDER_ACK`` (row S3)
     - ``stash_review_s3``
     - killed (checker assertion ``stash_offer_once``)
   * - m83
     - trk
     - data
     - stash beats carry the writer's ``txn`` instead of the take
       answer's (row S4)
     - ``stash_review_s4``
     - killed (checker assertion ``stash_beats_after_take``)
   * - m84
     - trk
     - control
     - a refused stash field is not logged (row S5)
     - ``stash_review_s5``
     - killed (the test's error log check)

``stash_review_s1`` to ``stash_review_s5`` passed on the design with these
rows in the table. The rows ran with ``make mutants_top`` on commit 304e245
(``MUTANT_IDS="m80 m81 m82 m83 m84"``, ``COVERAGE=0``, two rows at a time),
and each review test failed on its copy. For m80 to m83 a bound assertion of
the filter or the tracker stopped the run before the test's own checks were
reached.

Each row was then applied to a copy of the tree of commit 93a8559 whose
testbench was built without the bound checkers, so that only the test's own
checks, the scoreboard, the reference model, the testbench's port checker
and the watchdog could fail it. In each copy ``rtl/shn_checkers.f`` was
removed, and the report of ``rand_sharing`` that reads the filter checker's
reservation counts was taken out, because the testbench does not build
without that checker. Each copy was built once with ``COVERAGE=0`` and ran
its review test with the seed of ``dv/run_tests.sh``, without
``+stop_on_error``. Every test failed on its own checks, so no review test
was changed. The table gives the first check that fired and its cycle.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Row
     - Test
     - What fired without the checkers
   * - m80
     - ``stash_review_s1``
     - the port checker at cycle 3,157 (agent 16 ``txn`` 0 outstanding for
       more than 2,000 cycles), then the same for ``txn`` 1 to 4 and the
       watchdog at 60,000 cycles. Line A's install waits for a way that the
       later writes of its stream hold, so the five writes never complete
       and the test's outcome checks are not reached.
   * - m81
     - ``stash_review_s2``
     - the reference model at cycle 1,293 (the read of ca5 active on the
       line beside the partial write it should wait for), then at cycle
       1,438 the test's checks of the take round: stash beats with state I,
       the taken line written to memory, no ``SNP_FWD_SHARED`` to the
       target and the reader served by the home. The decline rounds failed
       their check that the successor's data follows the decline.
   * - m82
     - ``stash_review_s3``
     - the test's check at cycle 2,216 that no ``SNP_STASH`` is sent while
       the order ack waits for an RSP_OUT credit (offer at cycle 2,022),
       then the reference model (no ``RSPO_ORDER_ACK``), the port checker
       and the watchdog. The offer came after the slow invalidation answer
       (cycle 2,014), so the check that ``SNP_STASH`` follows every
       invalidation answer did not fire.
   * - m83
     - ``stash_review_s4``
     - the reference model at cycle 1,208 (a DAT_OUT beat of the tracker
       of agent 17's write where it expected none), the target model's
       check of its read's granted state and the scoreboard, then at cycle 1,880 the test's checks that each stash
       beat carries the take answer's ``txn`` and that each read gets only
       its own two beats, and the watchdog
   * - m84
     - ``stash_review_s5``
     - the test's error log check at cycle 1,440 (no valid log after the
       read once with a stash field), and each later case's log, count and
       interrupt checks

The top-level mutant runs pass ``+stop_on_error``, whose watcher in the
testbench starts counting errors at the first clock edge. An error test that
counts expected errors, such as ``err_snoop_beat_extra``, fails under that
plusarg on the design itself, so a top-level row must name a test that passes
with it. The tests of six of the seven top-level rows were run with it on the
design (on commit 30b9ca7) and passed. The seventh, ``rand_sharing`` for m27,
was not run that way.

The rows m91 to m95 were written by hand over the ingress logic for the
``rx`` unit test. With that test, the two ingress rows m23 and m24, which
named the top-level tests ``err_req_no_credit`` and ``dir_dat_in_stall``,
now name ``unit:rx``. The seven rows ran with ``MUTANT_IDS="m23 m24 m65 m66
m67 m68 m69" MUTANT_JOBS=2 MUTANT_ROWS=unit bash dv/mutants/run.sh
build/mutants rx``, under the ids they had before the five new rows were
numbered m91 to m95, which gave:

.. list-table::
   :header-rows: 1
   :widths: 8 8 10 44 12 18

   * - Row
     - Unit
     - Class
     - Fault
     - Test
     - Result
   * - m23
     - rx
     - control
     - a request from a known agent always has a credit
     - ``rx``
     - killed (error event check)
   * - m24
     - rx
     - data
     - the read-ahead counts only the low bit of the stage count
     - ``rx``
     - killed (checker assertion)
   * - m91
     - rx
     - control
     - a dropped request's credit is taken off its count in a pick cycle
     - ``rx``
     - killed (drain and pick checks)
   * - m92
     - rx
     - data
     - a beat for the entry after the last victim is passed on
     - ``rx``
     - killed (beat steering check)
   * - m93
     - rx
     - data
     - a compare-and-swap is judged on address bit 4 instead of bit 3
     - ``rx``
     - killed (error event check)
   * - m94
     - rx
     - control
     - each class is served once more than its weight
     - ``rx``
     - killed (class run check)
   * - m95
     - rx
     - control
     - a response with a reserved opcode gets no credit back
     - ``rx``
     - killed (RSP_IN credit check)

The rows m97 to m101 were written by hand over the request buffer's
resend order (``shn_req_buf``). They ran with ``MUTANT_IDS="m97 m98 m99 m100
m101" MUTANT_JOBS=2 MUTANT_ROWS=unit bash dv/mutants/run.sh build/mutants
rx``, and each was killed first by an assertion of ``shn_req_buf_checker``.
In copies without that checker the test's own pick order checks failed each
of the five.

.. list-table::
   :header-rows: 1
   :widths: 8 8 10 44 12 18

   * - Row
     - Unit
     - Class
     - Fault
     - Test
     - Result
   * - m97
     - rx
     - control
     - a resent request is placed at the tail
     - ``rx``
     - killed (checker assertion ``a_order``)
   * - m98
     - rx
     - control
     - the count of resent requests is not lowered when the head leaves
     - ``rx``
     - killed (checker assertion ``a_first_count``)
   * - m99
     - rx
     - control
     - the popped slot is not freed
     - ``rx``
     - killed (checker assertion ``a_used_count``)
   * - m100
     - rx
     - data
     - the free-slot search picks the lowest used slot
     - ``rx``
     - killed (checker assertion ``a_list``)
   * - m101
     - rx
     - data
     - an insertion overwrites the list in place instead of shifting it
     - ``rx``
     - killed (checker assertion ``a_stored``)

For m24 the ingress checker's assertion ``a_data_stage_room`` stopped the
run first. In a one-off build without any checker, run on a copy outside the
repository, the test failed m24 on the beat order.

A top-level row rebuilds the testbench in its copy of the tree. The builds
share a compiler cache with the build of ``make test``, so only the changed
module is compiled again, but Verilator's scheduling step peaks near 11 GB
on this testbench. ``dv/mutants/run.sh`` therefore hands the rows a lock
(``TB_VERILATE_LOCK``), under which ``dv/run_tests.sh`` verilates one build
at a time, while the C++ of the builds compiles side by side.

In a rehearsal of ``.ci/run`` on a clean clone of commit a8b65a7, before that
lock was added, ``make mutants`` killed 35 of the 38 rows of the CI units in
12.9 minutes, and in one on commit 472a520, with the lock, it did the same in
11.9 minutes. m11 is waived and m18 proved equivalent, as before. m36, which
writes an atomic result with a zero byte mask, survived its test
``cc_partial_dirty`` and every atomic test (``io_atomic_cas``,
``uc_cas_counter``, ``dir_amo_chain_latency``, ``early_wake_copy_port``,
``err_snoop_beat_extra`` and ``err_owner_ack``, run on a copy with the fault).
The data buffer reads a row's byte mask only for a beat that was never
filled, and a probe assertion that an atomic writes only filled beats, run
over all top-level tests in a copy of the tree, fired only in ``err_owner_ack``
and ``err_owner_ack_slot``, where the owner answered without its line. The
specification leaves that line undefined (Errors, ``RSPI_SNP_ACK`` from the
owner), so m36 is waived in ``dv/mutants/waivers.txt`` as the second of the
two waivers.

The rows m27 and m28 of the memory master, first top-level rows, name the
``mem`` unit test since it was added. The rows m70 to m74 were written by
hand over the memory master for that test. The seven rows ran with
``MUTANT_IDS="m27 m28 m70 m71 m72 m73 m74" MUTANT_JOBS=2 MUTANT_ROWS=unit
bash dv/mutants/run.sh build/mutants mem``, which gave:

.. list-table::
   :header-rows: 1
   :widths: 8 10 50 32

   * - Row
     - Class
     - Fault
     - Result
   * - m27
     - control
     - the write beat reads are reset only out of reset
     - killed (writes not finished within 6,000 cycles)
   * - m28
     - data
     - the beat queue room subtracts the read in flight
     - killed (FIFO checker assertion)
   * - m70
     - control
     - a cancel marks the read ID for discard only when the issued tracker
       has a read out
     - killed (fill data, fill of a cancelled read)
   * - m71
     - control
     - an R beat with an ID above the table size aliases a read ID in use
     - killed (read ID reused)
   * - m72
     - data
     - the completion's error flag takes the last beat's response alone
     - killed (read completion error flag)
   * - m73
     - control
     - W is valid before its AW has been accepted
     - killed (W ahead of AW, W data)
   * - m74
     - control
     - the write-back buffer stores beats that the snoop unit drops
     - killed (victim W data)

m28 and m71 stopped on a bound checker assertion first. In one-off builds
without the checkers, run on copies outside the repository, the test failed
m28 on the W data and ``axi_wlast`` and m71 on a reused read ID, fill data
and an early read completion. Every other check of the table above was seen
to fail on at least one further one-line fault, each run once on a copy
outside the repository and not kept in the table.

Gate-level tests
----------------

``make pnr`` runs two tests on the synthesized netlist in Icarus Verilog, a
reset check and a line test, which the Implementation document describes
under Gate-level tests. Both pass on the netlist at the gate-test sizes.
On a copy of that netlist in which ``shn_top`` drives ``axi_wdata[0]`` at 1,
the line test failed, because the AXI4 write and the second read's data
differed from the written-back line.

Coverage
--------

The top-level testbench that ``make test`` builds is instrumented for
Verilator's line and user coverage, because the Makefile sets
``COVERAGE=1``. Every test writes its counts to ``NAME_SEED.dat`` next to its
log, and ``make coverage`` reads them without building again. It runs
``dv/coverage.py``, which merges the files with ``verilator_coverage``,
annotates the RTL into ``build/coverage/annotate`` and prints the figures
below. The target fails when a test of the last run left no data, when a
line of a data file cannot be parsed, when ``verilator_coverage`` gives no
summary, when an exclusion has no reason, or when a cover point of this plan
is missing from the data or never hit and not listed as a known issue. A
figure below 90% is printed as a miss, and it fails the target unless
``dv/known_issues.txt`` has a ``coverage`` line that records it. You can
build the tests without coverage with ``make test COVERAGE=0``, and
``make coverage`` then fails for the missing data.

Verilator counts two kinds of points in the RTL. A line point is a block of
statements that runs together, such as an ``always`` body, a ``case`` item
or one arm of an ``if`` and ``else if`` chain. A branch point is one of the
two arms of an ``if`` or of a conditional operator. Both are counted per
module over all instances, so a point is covered when any instance reaches
it. A module with other parameter values counts as a module of its own. The
unit tests are not instrumented, and their coverage is not counted.

``dv/coverage.vlt`` holds the exclusions, each with its reason in the comment
above it. They are applied when the testbench is built.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Excluded
     - Reason
   * - ``dv/``
     - the testbench is not part of the measured RTL
   * - ``rtl/*_checker.sv``
     - the checkers are simulation-only assertions. Their cover points are
       still counted.

Cover points
------------

Each cover point is a ``cover property`` in a bound checker module. It names
one corner case of the requirements, or one stall, bypass, replay or full
queue that the specification states, and it counts the cycles in which that
case occurs. ``make coverage`` prints the count of every cover point in the
tables below over all top-level tests. A cover point that no test reaches
fails the target unless ``dv/known_issues.txt`` lists it with its reason, as
it does for a failing test, and a cover point in the data that these tables
do not name fails it too. The last column gives the tests that reached each
point in the run given under Results, those with the most hits first. The
tests from ``bank_queue_full`` to ``pool_vector_bypass`` were added after
that run, and the points they reach are given from runs of those tests alone
with ``COVERAGE=1``. All of these runs were made while each filter bank was a
one-port RAM with a two-entry write queue, and they have not been repeated
since the banks took a write port. In them ``cov_sf_bypass_queue`` counted
rows taken from a write queue.

.. list-table:: Corner cases of the requirements
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Case
     - Tests that reach it
   * - ``cov_sf_writeback_stale``
     - a write-back whose CA is no longer the owner when it is looked up
       is answered ``RSPO_COMP_STALE`` (the older snoop that took the line
       is not checked)
     - ``retry_storm``, ``rand_sharing``, ``cc_pool_exhaust`` and 11 more
   * - ``cov_cam_chain_behind_victim``
     - a request is admitted behind a live victim (back-invalidation) of its
       line, from any agent
     - ``cc_backinv_race``, ``dir_replay_spec_read``
   * - ``cov_sf_upgrade_lost``
     - an upgrade from a CA that is no longer listed is served as a read unique
     - ``perf_stream_share``, ``perf_retry_fairness``, ``rand_sharing`` and 9 more
   * - ``cov_fmp_pool_limit``
     - a pool vector is refused at the partition's limit, so the entry goes broadcast
     - ``cc_pool_exhaust``, ``dir_pool_exhaust_upgrade``
   * - ``cov_fmp_pool_empty``
     - a pool vector is refused because all 1,024 vectors are in use
     - ``cc_pool_empty``
   * - ``cov_trk_partial_write_dirty``
     - a partial I/O write collects dirty data from the line's owner
     - ``dir_dat_in_stall``, ``cc_partial_dirty``, ``dir_dbuf_dbe`` and 1 more

.. list-table:: Filter pipeline
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Case
     - Tests that reach it
   * - ``cov_sf_bypass_hp4``
     - HP2 takes the row that HP4 writes to the same set
     - ``rand_sharing``, ``rand_cfg_rewrite``, ``cc_pool_exhaust`` and 19 more
   * - ``cov_sf_bypass_queue``
     - HP2 takes the row from a bank's write register, or the row that the
       bank wrote in the cycle before
     - ``rand_sharing``, ``rand_cfg_rewrite``, ``cc_pool_exhaust`` and 17 more
   * - ``cov_sf_bypass_hp3``
     - HP3 takes HP4's update of its set
     - ``rand_sharing``, ``rand_cfg_rewrite``, ``cc_pool_exhaust`` and 20 more
   * - ``cov_sf_replay_no_victim``
     - a miss is replayed because its partition has no victim entry
     - ``dir_victim_kept_entry``
   * - ``cov_sf_replay_all_busy``
     - a miss is replayed because every way of its mask is busy
     - ``dir_busy_way_starve``, ``dir_busy_way_fill``
   * - ``cov_sf_poisoned_mask``
     - a swept miss whose masked ways are all poisoned is served in I
     - ``err_poison_mask`` (its DAT_OUT beats in I come only from this
       case)
   * - ``cov_sf_replay_victim_ahead``
     - a lookup is replayed behind a victim of its line
     - ``dir_poison_clear``, ``evict_buffer_sweep_written_back``,
       ``dir_replay_spec_read`` and 5 more
   * - ``cov_sf_victim_marks_lookup``
     - a new victim marks a lookup of its line in HP1 to HP3 for replay
     - ``dir_replay_spec_read``
   * - ``cov_sf_reserve``
     - a set is reserved for a lookup that found every masked way busy
     - ``dir_busy_way_fill``, ``dir_busy_way_starve``
   * - ``cov_sf_reserve_second``
     - another lookup replays for the same cause while the reservation is held
     - none (known issue)
   * - ``cov_sf_reserve_end``
     - the reserving lookup proceeds and ends the reservation
     - ``dir_busy_way_fill``, ``dir_busy_way_starve``
   * - ``cov_fmp_read_bypass``
     - a pool read takes the vector written in the cycle before (same-index bypass)
     - none (cannot be reached, see below)

``bank_queue_full`` fills one filter bank with row writes. It counts the
cycles in which HP1 reads a bank while the bank's write port writes a row,
and fails when there are none. It also checks every value read and the
state of each line in every CA after each round.

``cov_fmp_read_bypass`` cannot be reached from the pipeline. A pool read in
HP3 and a pool write in HP4 name one vector only when both lookups use one
full-map entry, because a vector belongs to one entry at a time and HP3 sees
every row that HP4 wrote before. A lookup of the line that HP4 writes is
never in HP3, because requests on one line wait in the line's chain
(``shn_sf_checker`` asserts it), and a victim or flush in HP3 never takes the
way that HP4 changes. The ``sf`` unit test, which drives the pool directly,
checks the bypass. ``pool_vector_bypass`` stays in the suite as a test of
full-map entries whose sharers change quickly.

.. list-table:: Line chains and early wake
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Case
     - Tests that reach it
   * - ``cov_cam_chain_behind_request``
     - a request is chained behind an older request on its line
     - ``rand_sharing``, ``perf_stream_share``, ``perf_retry_fairness`` and 35 more
   * - ``cov_cam_park``
     - a request for the reserved line is parked
     - ``dir_busy_way_starve``
   * - ``cov_cam_park_hold``
     - the parked request is kept when its line's chain ends
     - ``dir_busy_way_starve``
   * - ``cov_cam_park_release``
     - the parked request is released when the reservation ends
     - ``park_release_invalid``
   * - ``cov_cam_park_behind_victim``
     - the parked request waits behind the reserved line's victim
     - ``dir_busy_way_starve``
   * - ``cov_trk_early_wake``
     - a successor of an atomic or partial write is woken early with a copy of the line
     - ``io_atomic_cas``, ``uc_cas_counter``, ``dir_dat_in_stall`` and 2 more
   * - ``cov_trk_early_wake_held``
     - an early wake waits for the data buffer's copy port
     - ``early_wake_copy_port``, ``dbuf_read_behind_merge``
   * - ``cov_io_stream_chained``
     - a stream write is admitted while an older write of its stream is live
     - ``io_read_write``, ``dir_stream_slow_snoop``
   * - ``cov_dbuf_read_behind_merge``
     - a data-buffer read waits behind a merge into its line and beat
     - none (cannot be reached, see below)

``cov_dbuf_read_behind_merge`` cannot be reached by a legal stimulus, and
``dv/known_issues.txt`` lists it for that reason. A merge reads its row in
the cycle of its grant and writes it in the next, and a DAT_OUT or memory
write read of that line and beat is held only in that write cycle. DAT_OUT
reads only the lines of reads and atomics. No agent write beat is written
into such a line, because the tracker drops a write beat for a read as stray
and the atomic unit takes an atomic's operand beats. An atomic's result marks
its beat covered as it writes it. None of these beats is therefore masked,
and every fill, snoop beat and copy into them is a full-beat write. The
memory master reads the line of a write-back, an I/O write or an atomic only
after the tracker has counted every agent beat, the fill or the owner's snoop
answer, and the copy from a predecessor. A write never takes both a fill and
a snoop answer, because its speculative read is cancelled when the owner is
to answer with data. The tracker's write request can rise one cycle after the
data buffer took the last agent beat, two cycles after a fill or a copy, and
three after a snoop beat. It then passes the tracker's write register and the
memory master's write queue, a cycle each, so the first memory read comes at
least two cycles after the write cycle of the last merge into its line.

A probe bound into the data buffer of a copy of this tree, taken before the
latest change to the IO agent model, recorded for every line and beat the
cycle of its last merge write, and for every cycle of a read request the
cycles since then. It ran on ``dbuf_read_behind_merge``,
``dir_dat_in_stall``, ``cc_partial_dirty``, ``io_read_write``,
``err_owner_ack_slot``, ``rand_sharing`` (seeds 11 and 12 at 30,000
transactions), ``early_wake_copy_port``, ``io_atomic_cas``,
``uc_cas_counter``, ``dir_write_beat_stall`` and ``dir_dbuf_dbe``, with their
seeds and arguments of ``dv/run_tests.sh``. Every test passed, and the probe
counted 1,453 merges, 1,369 of them in ``dir_dat_in_stall``. No read request
was held. The nearest memory write read came 2 cycles after a merge write of
its line and beat (``dbuf_read_behind_merge``), the nearest DAT_OUT read 169
cycles after one (``dir_dat_in_stall``), and the nearest copy read, which the
point does not count, 1 cycle after one. The hold on the two ports is kept as
a guard, and ``dbuf_read_behind_merge`` stays in the suite with its own data
checks. The point could only be reached by a tracker that reads a line
before its data has arrived.

.. list-table:: Retry and grant
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Case
     - Tests that reach it
   * - ``cov_trk_retry``
     - a fresh request is refused with ``RSPO_RETRY``
     - ``retry_storm``, ``perf_stream_share``, ``perf_retry_fairness`` and 3 more
   * - ``cov_trk_grant``
     - a credit grant reserves a tracker
     - ``retry_storm``, ``perf_stream_share``, ``perf_retry_fairness`` and 3 more
   * - ``cov_trk_reserved_admit``
     - a resent request is admitted on its reservation
     - ``retry_storm``, ``perf_stream_share``, ``perf_retry_fairness`` and 3 more
   * - ``cov_rty_grant_class0``
     - a grant of class 0 is taken
     - ``perf_stream_share``, ``perf_retry_fairness``, ``retry_storm`` and 3 more
   * - ``cov_rty_grant_class1``
     - a grant of class 1 is taken
     - ``retry_storm``, ``dir_admit_first_tracker``, ``uc_isolation`` and 1 more
   * - ``cov_rty_grant_refused``
     - an offered grant cannot be reserved and its agent is requeued
     - ``uc_isolation``, ``retry_storm``, ``perf_stream_share`` and 3 more
   * - ``cov_rty_aged_head``
     - a FIFO head past the aging limit is served first
     - none (known issue)
   * - ``cov_rty_round_robin``
     - a round-robin FIFO is served
     - ``uc_isolation``, ``retry_storm``, ``dir_admit_first_tracker`` and 3 more

.. list-table:: Full queues and credits
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Case
     - Tests that reach it
   * - ``cov_rx_request_buffer_full``
     - an agent's request buffer is full
     - ``perf_stream_share``, ``perf_retry_fairness``, ``retry_storm`` and 6 more
   * - ``cov_rx_request_held``
     - the request for the pipeline waits for the tracker
     - ``perf_stream_share``, ``perf_retry_fairness``, ``rand_sharing`` and 29 more
   * - ``cov_rx_beats_full``
     - the DAT_IN beat buffer is full
     - ``dir_dat_in_stall``
   * - ``cov_rx_beat_held``
     - the DAT_IN output stage is held
     - ``dir_dat_in_stall``, ``retry_storm``, ``rand_sharing`` and 2 more
   * - ``cov_first_passes_fresh``
     - a resent request enters an agent's request buffer ahead of a
       waiting fresh one
     - ``perf_stream_share``, ``perf_retry_fairness``, ``retry_storm`` and 17 more
   * - ``cov_push_pop``
     - an agent's request buffer takes a request in the cycle in which its
       head leaves
     - ``dir_dat_in_stall``, ``cc_pool_empty``, ``uc_isolation`` and 60 more
   * - ``cov_trk_response_queue_full``
     - new requests wait for room in the retry and grant queue
     - ``retry_storm``, ``perf_stream_share``, ``dir_admit_first_tracker`` and 2 more
   * - ``cov_trk_rsp_credits_empty``
     - RSP_OUT credits run out
     - ``dir_dat_in_stall``
   * - ``cov_trk_dat_credits_empty``
     - DAT_OUT credits run out
     - ``dir_dat_in_stall``
   * - ``cov_snp_lane_and_multicast``
     - the forwarding lane and the multicast queues both wait with credits, and alternate
     - ``rand_sharing``, ``cc_pool_exhaust``, ``rand_cfg_rewrite`` and 7 more
   * - ``cov_snp_last_credit_kept``
     - a multicast snoop waits because the last SNP credit is kept for the lane
     - none (known issue)
   * - ``cov_snp_no_credit``
     - snoops wait with no SNP credit
     - none (known issue)
   * - ``cov_snp_lane_backlog``
     - a forwarding snoop waits in the lane backlog
     - ``rand_sharing``, ``cc_pool_exhaust``, ``rand_cfg_rewrite`` and 5 more
   * - ``cov_snp_victims_full``
     - every victim entry is in use
     - none (known issue)
   * - ``cov_snp_victim_write_held``
     - a victim write waits for the memory master
     - ``dir_flush_full_set``, ``maint_flush_range``
   * - ``cov_mem_cancel_after_ar``
     - a speculative read is cancelled after its AR has left
     - ``rand_sharing``, ``cc_pool_exhaust``, ``rand_cfg_rewrite`` and 30 more
   * - ``cov_mem_read_ids_exhausted``
     - a read waits for a free AXI read ID
     - ``dir_dat_in_stall``, ``retry_storm``, ``perf_mem_rate`` and 2 more
   * - ``cov_mem_ar_held``
     - AR waits for ``ARREADY``
     - ``rand_sharing``, ``perf_stream_share``, ``cc_pool_exhaust`` and 42 more
   * - ``cov_mem_w_held``
     - W waits for ``WREADY``
     - ``dir_dat_in_stall``, ``dir_write_beat_stall``, ``retry_storm`` and 34 more
   * - ``cov_mem_r_held``
     - an R beat waits for the fill path
     - ``dir_dat_in_stall``, ``retry_storm``, ``rand_sharing`` and 4 more

.. list-table:: Cache stashing
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Case
     - Tests that reach it (hits)
   * - ``cov_sf_stash_go``
     - a stashing write's lookup lets its stash go ahead
     - ``rand_stash_cancel_narrow``, ``uc_isolation_stash``,
       ``rand_stash_cancel`` and 20 more (1,268)
   * - ``cov_sf_stash_drop_disabled``
     - a stashing write's lookup drops its stash because ``STASH_CTRL.ENABLE``
       is clear for the write's partition
     - ``stash_outcomes``, ``stash_review_s6`` (2)
   * - ``cov_sf_stash_drop_partition``
     - a stashing write's lookup drops its stash because the target is in
       another partition
     - ``stash_outcomes`` (1)
   * - ``cov_sf_stash_drop_error``
     - a stashing write's lookup drops its stash because its filter row has an
       uncorrectable error
     - ``rand_stash_cancel_narrow``, ``stash_drop_early_wake``,
       ``stash_outcomes`` (3)
   * - ``cov_sf_stash_drop_poison``
     - a stashing write's lookup drops its stash because its set holds a
       poisoned way
     - ``err_poison_mask`` (1)
   * - ``cov_sf_stash_drop_barred``
     - a stashing write's lookup drops its stash because the write was replayed
       behind an error or sweep victim of its own line
     - ``err_poison_mask`` (1)
   * - ``cov_sf_install``
     - an install lookup allocates the line for the target
     - ``uc_isolation_stash``, ``rand_sharing_stash``, ``rand_stash_cancel``
       and 18 more (394)
   * - ``cov_sf_install_victim``
     - an install lookup evicts a valid way of the target's partition
     - ``uc_isolation_stash``, ``rand_stash_cancel``, ``stash_victim`` and 2
       more (179)
   * - ``cov_sf_install_no_victim``
     - an install lookup that needs a victim finds no victim entry and is
       replayed
     - ``stash_victim`` (1)
   * - ``cov_sf_cancel_busy``
     - an install lookup finds every way of the mask busy and is cancelled
     - ``rand_stash_cancel_narrow``, ``rand_stash_cancel``, ``stash_review_s7``
       and 2 more (124)
   * - ``cov_sf_cancel_reserved``
     - an install lookup finds the only idle way of the mask reserved by
       another lookup's set reservation and is cancelled
     - ``rand_stash_cancel_narrow`` (3)
   * - ``cov_sf_cancel_error``
     - an install lookup finds an uncorrectable error in its filter row and is
       cancelled
     - ``rand_stash_cancel_narrow``, ``rand_stash_cancel``,
       ``stash_install_dbe`` and 1 more (63)
   * - ``cov_sf_cancel_poison``
     - an install lookup finds a poisoned way in its set and is cancelled
     - ``stash_install_dbe`` (1)
   * - ``cov_trk_stash_offer``
     - a tracker offers its line to the target
     - ``rand_stash_cancel_narrow``, ``uc_isolation_stash``,
       ``rand_stash_cancel`` and 20 more (1,267)
   * - ``cov_trk_stash_decline``
     - a target declines an offer with ``RSPI_STASH_DECLINE``
     - ``rand_stash_cancel_narrow``, ``uc_isolation_stash``,
       ``rand_stash_cancel`` and 8 more (678)
   * - ``cov_trk_stash_decline_other``
     - a target answers an offer with another response, which settles the stash
       as a decline
     - ``stash_wrong_answer`` (4)
   * - ``cov_trk_stash_install``
     - a tracker takes an install outcome
     - ``uc_isolation_stash``, ``rand_sharing_stash``, ``rand_stash_cancel``
       and 18 more (394)
   * - ``cov_trk_stash_cancel``
     - a tracker takes a cancel outcome
     - ``rand_stash_cancel_narrow``, ``rand_stash_cancel``,
       ``stash_install_dbe`` and 3 more (190)
   * - ``cov_trk_stash_drop_fill_error``
     - a stash is dropped because its merged line is flagged, and its tracker
       took a memory fill with an error
     - ``stash_fill_err`` (2)
   * - ``cov_trk_stash_drop_owner_lost``
     - a stash is dropped because its merged line is flagged, and the line's
       owner answered with the line lost
     - ``stash_outcomes`` (1)
   * - ``cov_trk_stash_field_opcode``
     - a stash field on a request other than ``REQ_WR_FULL`` or
       ``REQ_WR_PARTIAL`` is refused (code 11 with ``STASH``)
     - ``stash_review_s5`` (4)
   * - ``cov_trk_stash_field_target``
     - a stash field of a write whose ``stash_target`` is not a CA is refused
       (code 11 with ``STASH``)
     - ``stash_review_s5`` (2)
   * - ``cov_snp_stash_sent``
     - the snoop unit sends ``SNP_STASH``
     - ``rand_stash_cancel_narrow``, ``uc_isolation_stash``,
       ``rand_stash_cancel`` and 20 more (1,267)
   * - ``cov_snp_stash_credit_wait``
     - a stash offer waits while at most the SNP credit kept for forwarding
       snoops is left
     - ``stash_snp_credit_wait`` (391)

A drop or cancel counts under every cause that holds for it, so one stash
can count under two causes. The drop causes at the lookup are those of
Stashing writes in the interface specification, with ``STASH_CTRL.ENABLE``
and the partition map as the write's lookup read them. ``a_stash_drop_cause``
in ``shn_sf_checker`` asserts that every stash dropped at the lookup has one
of the five causes. Without a row error or a poisoned way, an install finds
no lost or poisoned way, so it is cancelled either because every way of its
mask is busy or because the only idle way is reserved for another lookup.
``a_cancel_reserved_way`` asserts that an install cancelled with an idle way
in its mask has a set reservation in its set on exactly that way. A flagged
line is dropped at the offer, and each tracker keeps which of the two causes
of a flag it has seen since its admission: a memory fill with an error, or an
owner's answer with the line lost. ``stash_flagged_drop_cause`` in
``shn_trk_checker`` asserts that every flagged drop has seen one of them.
Each of the three assertions failed once on a copy of the tree with a fault
planted for it, in the unit test that binds its checker: a stash dropped on
bit 0 of the line address (``sf`` unit test, seed 1), installs cancelled
while an invalid way was free (``sf``, seed 1), and every offered line
dropped as flagged (``ioamo``, seed 1). The unit tests pass on the tree as it
is.

The tests and hits were read from the coverage data of one ``COVERAGE=1``
build of ``dv/run_tests.sh`` on commit 1c2466c, each test's data file read on
its own. It ran the 27 tests that send stashing writes, with their seeds and
arguments of ``dv/run_tests.sh``: ``rand_sharing_stash``,
``rand_stash_cancel``, ``rand_stash_cancel_narrow``, ``uc_isolation_stash``,
``perf_stash_latency``, every ``stash_`` test, and, with ``REUSE_BUILD=1`` on
the same build, ``err_poison_mask``. All 27 passed. No other test sends a
stashing write. An offer waits for a pool credit only while the fabric holds
back 15 SNP credits, which ``stash_snp_credit_wait`` does.

``err_poison_mask`` sends a stashing partial write to a lost line of a set
with two poisoned ways. The write misses, so it is first replayed behind its
own sweep victim, and its one drop counts under both
``cov_sf_stash_drop_poison`` and ``cov_sf_stash_drop_barred``. The
``sf`` unit test also checks a drop behind the write's own error victim and a
drop in a poisoned set.

``stash_fill_err`` reaches ``cov_trk_stash_drop_fill_error`` with two
stashing partial writes whose memory reads answer SLVERR and DECERR, and the
``ioamo`` unit test checks the same drop. The reference model judges the
merged line's flags when the line becomes final, which for a partial write
with no owner is when its memory fill has returned. It then expects a
flagged line to be dropped and a clean one to be offered, and it fails an
offer that comes before the fill. The test's third write gets a clean fill
and must be offered and taken.

The points below are in the testbench (``dv/tests/shn_stash_tests.svh``).
Each one counts the cycles in which the reference model settles a stash of a
random stash run (``rand_sharing_stash`` or ``rand_stash_cancel``) with that
outcome, and a cancel or drop by the cause that the model found for it (see
Cancels in the random stash runs). They show that the random runs reach each
outcome and cause, which the design's points above cannot tell apart from the
directed tests.

.. list-table:: Stash outcomes of the random runs
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Case
     - Settled in ``rand_sharing_stash`` seed 13 and ``rand_stash_cancel``
       seed 205, before the filter banks gained a write port
   * - ``cov_rand_stash_taken``
     - a stash is taken
     - 185
   * - ``cov_rand_stash_declined``
     - a stash is declined
     - 284
   * - ``cov_rand_stash_cancel_busy``
     - a cancel while every way of the mask can be busy
     - 56
   * - ``cov_rand_stash_cancel_error``
     - a cancel that only a filter error placed by the test explains
     - 4
   * - ``cov_rand_stash_drop_error``
     - a drop that only a filter error placed by the test explains
     - 0

The last column gives the outcomes that the reference model counted in the
logs of those two runs on a build of commit a1c9111 without coverage, so a
point's hits can be fewer where two stashes settle in one cycle. ``make
coverage`` was later run with these points in the rehearsal of ``.ci/run``
on commit a8b65a7, where every one of them was hit, ``cov_rand_stash_drop_error``
once, after the fix of stashes dropped behind an ordinary victim of their own
line.

Results
-------

The figures below were printed by ``make coverage`` on the data of
``make test`` in a run of ``.ci/run`` on commit 6f728fe. That ``make test``
ended with 145 passed and 0 failed, with ``rand_stash_cancel`` seed 205
failing as listed. Release 1.0 measured 95.6% of lines,
96.0% of branches and 51 of 53 cover points.

.. list-table::
   :header-rows: 1
   :widths: 40 15 20 25

   * - Figure
     - Target
     - Measured
     - Make target
   * - RTL line points covered
     - 90%
     - 95.5% (943 of 987)
     - ``make coverage``
   * - RTL branch points covered
     - 90%
     - 96.3% (1,190 of 1,236)
     - ``make coverage``
   * - Cover points reached
     - all 84
     - 82 of 84
     - ``make coverage``

The two cover points not reached cannot be reached by a legal stimulus and
are listed in ``dv/known_issues.txt`` (see Cover points).

Least covered files
~~~~~~~~~~~~~~~~~~~

The table gives the files with the lowest share of covered points, as
``make coverage`` listed them in an earlier run, what their missed points
are, and the kind of test that would reach them. In the run above the
least covered files were the two SECDED files, ``shn_fifo.sv`` (90.0% of
branches), ``shn_sf_match.sv`` (85.7% of lines), ``shn_trk_admit.sv``
(95.5% of lines, 92.9% of branches), ``shn_req_buf.sv`` (90.9% of 11
lines), ``shn_wrr_arb.sv`` (92.9% of
branches, with ``qos_weights`` running weights above one), ``shn_fmp.sv``,
``shn_sf_decide.sv`` (91.3% of lines), ``shn_sf.sv`` and
``shn_trk_entry.sv``.

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 50

   * - File
     - Lines
     - Branches
     - Missed points and the test that would reach them
   * - ``rtl/common/shn_secded_dec.sv``
     - 33.3% of 24
     - 70.0% of 40
     - The functions that size the code and build the check masks run only
       at elaboration, where Verilator folds them into constants, so no test
       can reach them. They are not excluded, and they count as missed once
       for each code width.
   * - ``rtl/common/shn_secded_enc.sv``
     - 60.0% of 40
     - 50.0% of 24
     - the same elaboration-only functions as in the decoder
   * - ``rtl/rx/shn_wrr_arb.sv``
     - 100% of 7
     - 85.7% of 14
     - A class keeping its turn for a second request is never reached,
       because every test runs with both ``QOS_CTRL`` weights at their reset
       value of one. A test with a weight above one and both classes waiting
       would reach it.
   * - ``rtl/common/shn_fifo.sv``
     - 100% of 18
     - 90.0% of 60
     - The pointer wrap in the function that advances a pointer is counted
       as never reached, although the FIFOs do wrap. Verilator appears not to
       count a ``return`` inside an ``if`` of a function, and the position
       function of the SECDED files shows the same. This was found by reading
       the annotation, not checked against Verilator's source.
   * - ``rtl/rty/shn_rty.sv``
     - 95.2% of 21
     - 93.3% of 30
     - The same class-weight path as in the ingress arbiter, and the error
       for an agent's pending retry count overflowing at 255. A grant test
       with class weights above one, and an error test whose agent is
       retried 255 times without resending, would reach them.
   * - ``rtl/sf/shn_sf_walk.sv``
     - 100% of 14
     - 90.0% of 10
     - A maintenance operation that has waited out the full wait count and
       is still not taken. A flush or scrub under traffic that keeps the
       pipeline input busy for that long would reach it.
   * - ``rtl/fmp/shn_fmp.sv``
     - 100% of 9
     - 96.2% of 26
     - A vector released straight into the prefetch while the free list is
       empty. A test that uses all 1,024 vectors (``cov_fmp_pool_empty``)
       would reach it.
   * - ``rtl/sf/shn_sf.sv``
     - 100% of 41
     - 95.7% of 70
     - A filter double-bit error or a poisoned-set sweep while the
       partition has no victim entry. An error test run while another
       partition fills the victim buffer would reach it.
   * - ``rtl/trk/shn_trk_entry.sv``
     - 97.6% of 41
     - 97.1% of 70
     - The ``default`` arm of the tracker state machine, which no state
       reaches, and replays that find their victim already ended.
   * - ``rtl/common/shn_rr_arb.sv``
     - 100% of 36
     - 95.8% of 48
     - In the 10-input arbiter of the victim buffer and in an 80-input
       arbiter the last input never wins, so the pointer never wraps. A test
       that keeps the highest-numbered victim entry busy until it is
       arbitrated would reach the first.

Cost of the instrumentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench of ``make test`` is built with coverage, so CI builds it once
and ``make coverage`` only reads what the tests wrote. The mutant builds
inherit ``COVERAGE=1`` from the Makefile, so they use the same flags as the
test build and can share its compiler cache. ``make mutants`` has not been
run with coverage. ``make scale`` builds without coverage.

The cost was measured with ``JOBS=2`` on the shared machine of Results, so
CPU seconds are given. Both builds started from an empty compiler cache
(``CCACHE_RECACHE=1``). The build with coverage compiled the checkers before
their cover points were added, and took 2,197 s of wall-clock time. The five
tests ran on both builds within the same hour, and their wall-clock times
were three to four times their CPU times.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - Without coverage
     - With coverage
     - Increase
   * - Top-level testbench build, CPU seconds
     - 1,357
     - 1,475
     - 9%
   * - Five top-level tests (``dir_read``, ``retry_storm``,
       ``reset_mid_traffic``, ``cc_pool_exhaust`` on two seeds), CPU seconds
     - 213.5
     - 231.9
     - 9%

Building once with coverage therefore costs far less than a second build
for coverage alone. Merging and checking the data (``make coverage``) took 3
seconds.

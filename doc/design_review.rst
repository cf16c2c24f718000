=============
Design Review
=============

The architecture was reviewed twice by working concrete cases through it, and
the admission rule was reviewed again in the same way after trackers came to
be held for a partition. Every case that held is listed below with its fix and
the test or run that covers it. Rows 1 to 10 come from the first review, rows
11 to 15 from the second, rows 16 and 18 from the message model, row 17 from a
fault found in the filter's error handling, and rows 19 to 22 from the review
of the admission rule. Rows S1 to S5 come from the review of cache stashing
before its RTL, rows S6 to S8 from working the stash cases of the
specification and from the stash model (see Protocol models), and row S9
from a code review of the stash RTL. Row 23 comes from a case that the filter
unit test found and that the specification did not cover. A test marked "known issue" exists and is run by
``make test``, but has not yet passed and is listed in ``dv/known_issues.txt``
with its reason.

The fixes of rows 19 to 22 were first built in one cycle of admission logic,
which made the full-size netlist miss the clock by 2,738 ps (``make synth``,
WC, before placement). They were then built again with every flag that the
admission decisions read kept in a register. That form differs from the rows
as decided in three points, which the specification states. An ended tracker
is freed or held a cycle after its end, the held trackers beyond a minimum are
returned from the counts at the start of a cycle, and admission pauses for four
cycles after a change of ``TRK_MIN`` or ``PART_MAP``.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - 1
     - A miss takes way W and waits about 120 cycles for its fill. A later
       miss in the same set picks W as its victim. The back-invalidation
       finds the first requester still in I, then the fill installs E. The
       filter no longer lists that CA, and a second CA can be granted E on
       stale memory. A forwarded read unique fails the same way.
     - critical
     - A way is busy while its line has an active tracker (successors
       inherit the way record) or a lookup in the first three pipeline
       stages. A busy way is never a victim, flushed or evicted for an
       error. When every masked way is busy the lookup is replayed.
     - dir_busy_way_fill (passes), the filter unit testbench
       (narrow and one-way masks with pending fills), ``make model``
       (pipeline model, run ``pipe``)
   * - 2
     - A speculative memory read leaves early, then the lookup is replayed
       behind a victim whose dirty data reaches memory later. The lookup
       returns and uses the old fill.
     - critical
     - A replay cancels the speculative read and its data is discarded. The
       lookup reads again when it re-enters.
     - dir_replay_spec_read (passes), the filter unit testbench
       (cancellation on every replay)
   * - 3
     - Two CAs share a line and the pool is empty. One sharer's upgrade is
       retried, another CA takes the line unique, and two readers turn the
       entry broadcast. The upgrade then counts as listed and gets M without
       data, so the unique owner's write is lost.
     - critical
     - A CA is listed only by a pointer, the vector or the owner field. An
       upgrade from a CA not listed that way is served as a read unique with
       data.
     - dir_pool_exhaust_upgrade (passes), ``make model`` (message
       model, run ``msg_upgrade_forwarded``, which found the related hole of
       row 16)
   * - 4
     - Lowering a partition's tracker minimum in mid-traffic made per-kind
       counts promise more trackers than were free, so another partition
       found none and a request resent after a credit grant could not be
       admitted.
     - critical
     - Admission counts physical trackers: free trackers, holdings per
       partition and per agent, and what is owed to other partitions'
       minimums and to idle agents. A grant reserves one physical tracker.
     - rand_cfg_rewrite (passes), the tracker unit testbench
       (admission model with minimums rewritten in mid-traffic)
   * - 5
     - Two bits flip in the tag word of a line held in M. Invalidating the
       way lost the line's holder, so a later reader got stale memory and
       the dirty data was dropped as a stale write-back.
     - critical
     - The way is kept as poisoned. A miss in that set first invalidates its
       own line everywhere through a broadcast victim, collecting dirty
       data, and then proceeds as a true miss. Software clears poisoned ways
       after flushing the caches.
     - dir_tag_dbe_dirty and dir_poison_clear (pass), the filter unit
       testbench (forced tag and state errors, poisoned sweep), ``make model``
       (message model, runs ``msg_errors`` and ``msg_errors_one_line``)
   * - 6
     - An upgrade got E while another sharer's invalidation still waited
       behind a broadcast, so a writer and a stale reader coexisted. A
       stream write released its line before its invalidation was
       acknowledged, and a later write of the stream became visible first.
     - critical
     - No unique grant completes, no write unique ends and no atomic
       executes before every invalidated holder has acknowledged.
     - rand_sharing with the SWMR checker (passes), dir_stream_slow_snoop
       (passes), the I/O and atomic unit testbench, ``make model`` (message
       model)
   * - 7
     - A forwarding snoop waited behind other partitions' snoops and behind
       invalidation acknowledgments, and missed the 8-cycle budget from
       acceptance.
     - high
     - Forwarding snoops leave at the last pipeline stage through their own
       lane with a kept credit, alternating with the multicast queues. The
       home completes a forwarded unique grant after the acknowledgments.
       Acceptance is admission.
     - perf_fwd_latency (passes)
   * - 8
     - Shared reads of full-map entries needed a read and a write of a
       one-port pool RAM in every cycle and ran at half rate.
     - high
     - The pool and its free list use one-read one-write RAM, read in the
       third stage and written in the fourth, with a same-index bypass.
     - perf_fullmap_hits (passes)
   * - 9
     - Fifteen agents saturate memory reads and a victim agent requests at
       5%. Round-robin gives the victim one grant in sixteen, below its
       offered rate, so its wait grows without bound.
     - high
     - Each class has a first-retry FIFO that is served before the
       round-robin FIFO.
     - perf_retry_fairness (passes at the reset configuration)
   * - 10
     - A flush of a set with 16 in-range ways needed 16 victim entries in one
       operation and replayed forever.
     - high
     - A flush operation evicts at most one way, and the walker repeats the
       set until no in-range way is left.
     - dir_flush_full_set, maint_flush_range and dir_flush_range_traffic
       (pass)
   * - 11
     - A stream writes line D in one home slice and then flag F in another.
       The first slice sent the ordering acknowledgment at admission while
       the write of D still waited behind a read and a sharer still held D.
       The second slice completed F at once. A CA read the new F and then
       the old D from its own cache.
     - critical
     - The ordering acknowledgment is sent only when the write is the
       active transaction on its line and every cached copy has acknowledged
       invalidation. The data-buffer grant stays at admission.
     - dir_stream_cross_slice (passes), the I/O and atomic unit
       testbench (acknowledgment never before every snoop answer)
   * - 12
     - Four hot lines, each with a chain of read uniques, keep every way of a
       four-way mask busy. A miss in that set is replayed each time a
       transaction ends, but every way record passes to a successor, so the
       miss waits without bound while holding its tracker.
     - high
     - The set is reserved for the oldest lookup replayed for this cause.
       Requests for the reserved way's line admitted later wait behind its
       eviction instead of joining the chain. The home holds one
       reservation at a time.
     - dir_busy_way_starve (passes, worst miss 294 cycles on seed 63 in
       ``make test``. Run against a copy without the reservation, its first
       miss did not finish within 2,000 cycles.), dir_resv_oldest (the
       reservation given in the order of first refusal, passed in
       ``make test`` on commit a2efee3 and failed on a filter that gave it
       to the first all-busy lookup to reach HP4)
   * - 13
     - A tag word of a line held in M by one CA loses two bits while the
       line's way is busy with a chained read. The way is not yet poisoned,
       so the read misses and grants E on stale memory. On an idle way the
       line was poisoned, but the dirty data stayed in the cache with no
       snoop sent.
     - critical
     - Each row keeps the XOR of its 16 tag words. A single lost tag word is
       rebuilt before the tag compare, and the entry is then evicted as for
       a state-word error. A way is poisoned only when the rebuild is
       impossible.
     - dir_tag_dbe_busy (passes), the filter unit testbench (tag
       rebuild from the XOR word)
   * - 14
     - Four partitions of five agents with minimums of 10. One partition
       fills while the agents of the other three hold one tracker each, and
       those trackers then end. An agent of a partition that holds nothing
       is refused although 30 trackers are free, because releasing an
       agent's first tracker restored two debts while freeing one tracker.
     - high
     - An agent's first tracker does not count towards its partition's
       minimum, so a release adds at most one to what is owed.
     - dir_admit_first_tracker (passes), the tracker unit testbench
       (admission model)
   * - 15
     - Chained atomics or partial writes on one line each waited for the
       predecessor's memory write response and then read memory again.
       Twenty compare-and-swap increments on one counter took about 4,800
       cycles, beyond the 2,000-cycle completion limit.
     - high
     - A successor is woken when the line is final in the data buffer and
       takes a copy of the line from there, without a memory read. The
       chain's memory writes are issued in order, each after the response of
       the one before, and an atomic whose successor writes the line leaves
       its write to that successor, so trackers do not queue behind memory
       writes.
     - dir_amo_chain_latency, uc_cas_counter and io_atomic_cas (pass),
       the I/O and atomic unit testbench (chains of atomics and partial
       writes on one line, no two memory writes of a line outstanding)
   * - 16
     - Found by the message model. Two readers make the owner O and the entry
       broadcast. A third CA, still in S but listed only by the broadcast,
       upgrades. The home forwards as for a read unique, its completion (M)
       overtakes the forwarded beats, and the CA takes it for a dataless
       upgrade.
     - critical
     - Such an upgrade gets ``SNP_INV_HOME`` to the owner and data with
       state M from the home, never a forwarding snoop.
     - ``make model`` (run ``msg_upgrade_forwarded``),
       dir_pool_exhaust_upgrade (directed rounds), the filter unit
       testbench, cc_pool_exhaust (passes)
   * - 17
     - Two bits flip in the state word of a full-map entry. The error victim
       cannot read the pool index, so the vector is never released and the
       partition's count stays one too high. Its later entries fall back to
       broadcast early.
     - high
     - Each row keeps the XOR of its 16 state words. One lost state word is
       rebuilt from it and its vector released. Two lost state words in one
       row still keep their vectors until reset.
     - the filter unit testbench (state-word errors on full-map entries,
       each release checked)
   * - 18
     - Found by the message model. A CA evicts a line held in E, and its
       eviction buffer supplies a forwarded read, so the buffer holds the
       line in O with clean data. Another CA then upgrades and writes. The
       line's tag words are lost and a miss sweeps it with
       ``SNP_INV_HOME``. The first CA answers from its buffer with the dirty
       flag set, as the snoop-answer table gives for O, its answer arrives
       last, and memory ends with its stale line.
     - critical
     - The eviction buffer of a ``REQ_EVICT`` answers ``SNP_INV_HOME`` with
       the dirty flag clear, also in O, and a write-back buffer keeps
       answering with it set. A broadcast victim can then get data from two
       CAs, and it writes only the dirty answer and ends once every CA has
       answered. The specification's snoop-answer table and the testbench
       agent model give this rule. A victim takes one data answer from every
       CA it sent ``SNP_INV_HOME``, keeps a dirty beat in its write-back
       buffer over a later clean one, and writes memory only when an answer
       was dirty.
     - ``make model`` (runs ``msg_evict_buffer_dirty`` and
       ``msg_errors_one_line``), evict_buffer_sweep (passes),
       evict_buffer_sweep_written_back (passes)
   * - 19
     - ``TRK_MIN0`` is 60 and ``TRK_MIN1`` is 0. Agents 0 to 9 are in
       partition 0 and agents 10 to 19 in partition 1. Partition 0 runs 70
       trackers, agents 10 to 18 run 57 and agent 19 is idle, so one tracker
       is free. Partition 0 then pauses with one long transaction per agent,
       and its 60 other trackers end and are held for it. Software writes
       ``TRK_MIN0`` to 0 and then ``TRK_MIN1`` to 60, so partition 1 is owed
       12 and agent 19 its first tracker. Partition 0 now sends a request in
       every cycle. Each one takes a held tracker whatever F and the amount
       owed are, and no held tracker is returned in a cycle in which one is
       taken. Partition 0 ends with all 60 of them. The one free tracker
       goes to partition 1 or to agent 19, and the other keeps waiting,
       below its minimum or without a tracker, until some transaction ends.
     - medium
     - A request or grant of p takes a held tracker without the admission
       check only while H'(p) is at most min(p). Above it, p's held trackers
       beyond its minimum count in F, and a request of p is judged under the
       admission rule like any other. The held trackers that are beyond a
       minimum at the start of a cycle are returned at its end, at most two,
       also in a cycle in which a request takes a held tracker. Because F
       counts them already, the time of their return changes no admission.
       The admission flags count the held trackers as unused and each
       shortfall without them, which gives F less what is owed with no new
       sum.
     - review_trk_held_min_lowered (passes), tracker unit test (a lowered
       minimum and the flags of the trackers held for a partition)
   * - 20
     - ``TRK_MIN0`` is 4. Agent 0 of partition 0 holds five trackers, so
       H'(0) is 4, and agent 1 holds none. One of agent 0's trackers ends and
       is held. Agent 1 sends a request and takes the held tracker, which is
       its first and does not count towards the minimum, so H'(0) falls to 3
       with no register change. A grant to agent 1 does the same. In a second
       case agent 0 holds six trackers and two of them end in one cycle, one
       on ``RSPI_COMP_ACK`` and one, an atomic's, on the AXI write response.
       The rule names no order for ends in one cycle, so each is judged
       without itself but with the other. Neither is held, and H'(0) falls
       from 5 to 3. The specification states that H'(p) never
       falls below min(p) once reached, so a checker written from it fires.
     - low
     - A request that would be its agent's first tracker under p takes a free
       one when the rule allows it and a held one only when the rule refuses
       it, so an agent that holds no tracker takes a held one only when F is
       0. That case is the one exception to the kept minimum. The home ends
       at most one tracker per cycle, and an ended tracker is freed or held
       in the next cycle, so no two are judged in one cycle.
     - review_trk_held_first_tracker (passes, its second case with an
       acknowledgment and a write response that reach the home in one
       cycle), tracker unit test
   * - 21
     - Agent 3 sends request A of class 0, which is retried. It then sends
       request B of class 0, which the admission rule takes because an
       agent's own waiting retries do not hold back its fresh requests. After
       the grant, A is resent and admitted. A was first sent before B but is
       admitted after it. Read plainly, the Ordering section forbids this for
       requests of one agent and one class, and it does not say that a
       retried request counts from its resend.
     - low
     - A fresh request of class c is also retried while its own agent has a
       retried request of class c not yet resent, from the cycle after the
       retry to the cycle after the resend. The window runs to the resend and
       not to the grant, because a request sent while the grant crosses the
       fabric would otherwise overtake the retried one. An agent resends its
       oldest retried request of the class first, so requests of one agent
       and one class are admitted in the order they were sent. Under
       saturation more requests then go through grants, and
       ``perf_stream_share`` (``make test``) accepted 0.318 requests per
       cycle, with its share deviation within the target.
     - review_order_after_retry (passes), tracker unit test (an agent alone
       in its partition)
   * - 22
     - ``TRK_MIN0`` is 3. Agent 4 of partition 0 holds three trackers and
       agent 5 holds one. Agent 5 is moved to partition 1, whose minimum is
       0, and is then admitted a second tracker, which is recorded under
       partition 1. The specification does not say which of agent 5's two
       trackers is its first. If it is the one under partition 1, H'(0) is 3
       and partition 0 is owed nothing. Otherwise H'(0) is 2 and it is owed
       one. When F is one above what the first reading owes, a request of
       partition 2 beyond its agent's first is admitted under the first
       reading and retried under the second, so the result at the port is
       not defined.
     - low
     - An agent's first tracker is counted once in each recorded partition,
       so a moved agent can have one exempt tracker in its old partition
       until that tracker ends. This is part of what a moved agent can leave
       owed beyond what is free, which the rule already allows. Trackers
       count under their recorded partition, reservations under the agent's
       current one, and an ended tracker is held for its recorded partition.
     - review_trk_moved_agent_first (passes), tracker unit test (agents
       moved while they hold trackers)
   * - S1
     - Stream 3 sends a stashing partial write W1 to line A, which waits for
       its memory fill, and then stashing full writes W2 to W5 to lines B to
       E of the same set, all with target CA 3, whose partition has four
       ways. W2 to W5 are taken and installed into the four ways and then
       wait for W1 in stream order. W1 is taken, and its install replays on
       busy ways for as long as they wait for it.
     - critical
     - The install never replays on busy ways and never takes a set
       reservation. When every way of the mask is busy or reserved, or the
       row has an uncorrectable error or a poisoned way, the install is
       cancelled. The target gets both beats with state I, the line is
       written to memory, and the write completes as after a decline.
     - stash_review_s1 (passes, and fails on mutant m80, which removes the
       cancel on busy ways), stash_outcomes and stash_install_dbe
       (cancel on a busy way, a lost tag or state word and poisoned ways),
       rand_stash_cancel, the filter unit test (cancel on a reserved way),
       ``make model`` (run ``stash_stream``, and ``stash_install_waits``,
       which waits instead of cancelling and ends in a deadlock)
   * - S2
     - A stashing partial write of line A has CA 5's read chained behind
       it. Its line is final, so the early wake of release 1.0 wakes the
       read, which misses and gets E. The target then takes the stash and
       its install gives it M as well. Or the install comes first, and the
       read's forwarding snoop reaches the target before its beats.
     - critical
     - No successor is woken early while the stash is offered or taken. The
       early wake applies only after a decline, drop or cancel, and a
       successor behind a taken stash is woken when the write ends.
     - stash_review_s2 (passes, and fails on mutant m81, which removes the
       hold on the early wake), stash_drop_early_wake (early wake after a
       drop), ``make model`` (run ``stash_target``, and
       ``stash_wake_behind_taken``, which wakes as in release 1.0 and fails)
   * - S3
     - CA 5 holds line A in S and its ``SNP_INV`` waits behind a broadcast
       victim's snoops. The stash offer goes out once the line is merged,
       CA 3 takes it, and its M beats arrive while CA 5 still holds the old
       line.
     - high
     - The offer waits until the write has sent ``RSPO_ORDER_ACK``, that
       is until every CA that the write invalidated has answered.
     - stash_review_s3 (passes, and holds the order ack for want of an
       RSP_OUT credit, and fails on mutant m82, which removes the offer's
       wait for it),
       ``make model`` (run
       ``stash_target``, and ``stash_offer_before_order_ack``, which
       offers once the line is merged and fails)
   * - S4
     - CA 3 has a read of another line at another home outstanding with
       ``txn`` 5, and the stash beats carry IO 16's ``txn`` 5. CA 3 fills its
       read with the stash line and never acknowledges the stash.
     - high
     - The take answer names a ``txn`` that the target keeps for the stash.
       RSP_IN carries it in a new ``txn`` field, and the stash beats carry
       it.
     - stash_review_s4 (passes, and fails on mutant m83, which gives the
       stash beats the writer's ``txn``). The model leaves out ``txn`` values.
   * - S5
     - A stash field on a read once must be logged, but every value of the
       4-bit code field is in use, and a new count would move release 1.0
       register fields.
     - medium
     - No release 1.0 field moves. The case is logged as code 11 with the
       new ``ERR_LOG_INFO.STASH`` bit set, counted in ``ERR_COUNT6`` and
       ``STASH_DROPPED``, and the request runs without the stash.
     - stash_review_s5 (passes, and fails on mutant m84, which removes the
       logged event), the
       register header check of the CSR unit test
   * - S6
     - Found while modelling the stash. CA 0 holds line A in O and CA 1 in
       S. An IO partial write of A, with no stash or with its stash dropped
       at the lookup, sends ``SNP_INV_HOME`` to CA 0 and ``SNP_INV`` to CA 1.
       CA 0 answers at once and the line is merged, which the stash section
       called final. CA 0's read unique, chained behind the write, is woken
       early, misses and gets E while CA 1's answer is still on its way, so
       CA 1 still holds the old line in S.
     - high
     - A line is final only when it is merged and every CA that its write
       invalidated has answered. The early wake and the stash offer both
       wait for that. The RTL already waits for every snoop answer before it
       hands the line on, so only the specification changed.
     - stash_review_s6 (passes), ``make model`` (run
       ``stash_wake_before_answers``, which wakes once the line is merged
       and fails)
   * - S7
     - Found by the stash model. A stashing partial write W1 of line A is
       taken by CA 3 and its install is cancelled. W1's state I beats are
       slow. The cancel lets W1 wake its successor early, a stashing write
       W2 of A of the same stream with target CA 3. W2 offers while CA 3 is
       still in the transient state of W1, which the agent rules said no
       snoop could reach, and the rules let CA 3 take it. If W2's M beats
       overtake W1's I beats, a CA that applies "the line stays I" to the
       late beats drops the line that the filter lists it as owning.
     - medium
     - A target must decline while it has taken a stash of the line whose
       beats have not both arrived, and the agent rules name that offer as
       the one snoop that can reach the transient state. No RTL change.
     - stash_review_s7 (passes; the home offers the later write only after
       the first has ended, so the target's decline in its transient state
       is checked by the model alone), ``make model`` (run
       ``stash_stream``, and ``stash_offer_in_transient``, in which the
       target may take and which fails)
   * - S8
     - Software moves the target CA from partition 0 (ways 0 to 7) to
       partition 1 (ways 8 to 15) after a stashing write's lookup and before
       its install. The specification put the install "in the target's
       partition", which then reads either way. One reading installs in ways
       8 to 15 and may back-invalidate a partition 1 line, the other in ways
       0 to 7, so the victim snoops at the port differ.
     - low
     - The install uses the partition that the write's tracker recorded,
       which the stash checks found to be the target's at the write's
       lookup.
     - stash_review_s8 (passes)
   * - S9
     - CA 3 is the target of a stashing write and answers its
       ``SNP_STASH`` with ``RSPI_SNP_ACK``, as a broken or reset agent
       might. The tracker took only ``RSPI_STASH_TAKE`` and
       ``RSPI_STASH_DECLINE`` as the answer, so the response was logged as
       unexpected, the write waited for its answer forever, and every later
       request of the line waited behind it.
     - high
     - Any other response of the target with the write's ``htid`` while
       the write waits for its answer is logged as code 13 and settles the
       stash as a decline, so the write completes through its memory write.
       A response from another agent, and an answer after the stash is
       settled, are logged and dropped.
     - stash_wrong_answer, the ``ioamo`` unit test (wrong, stray and late
       answers)
   * - 23
     - Partition 2 masks the single way 12. Two lost tag words of set 3 poison
       way 12 and another way. A read of partition 2 in set 3 sweeps its own
       line and then finds no candidate way, because a poisoned way is never a
       victim. It replays as all-busy without a reservation, and so does every
       later miss of partition 2 in the set, until software runs the
       poisoned-way clear.
     - high
     - After its sweep, an allocating miss whose masked ways are all
       poisoned is served in I with memory data and allocates nothing (see
       Poisoned way mask in the interface specification). The sweep has
       invalidated every copy, so no entry is needed. A stash in the set is
       dropped and its install cancelled as for any poisoned set.
       ``a_poisoned_mask_no_wait`` in ``shn_sf_checker`` asserts that such
       a miss never replays as all-busy.
     - err_poison_mask, the ``sf`` unit test (read, read unique and upgrade
       on a poisoned way 12)

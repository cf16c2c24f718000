Protocol models
===============

Three Murphi models check the coherence protocol, the home pipeline and cache
stashing of I/O writes before their RTL is written. All are checked with
rumur. You run them with
``make model``, which calls ``model/run.sh`` and builds into ``build/model``
(or the folder given as its first argument). The target is not part of CI.

The script translates each run with ``rumur --threads 2``, compiles the C with
``gcc -O2 -mcx16`` and runs the checker under a 300-second limit. A run passes
when the checker finishes without an error and reaches every cover property,
or, for a run that keeps a known counterexample, when it stops on exactly that
error. A missing tool, a missing constant, a build error, a time-out, a cover
that is never reached or a log without a verdict fails the target.

Message model
-------------

``model/shn_msg.m`` models the agents, the fabric and the home at the level of
flits. Message names are those of the specification (``REQ_RD_SHARED``,
``SNP_FWD_UNIQUE``, ``RSPI_SNP_DATA``, ``RSPO_CREDIT_GRANT`` and so on), so a
counterexample reads as a sequence of port transfers. A flit that the
receiving state does not expect stops the checker with an error.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Size
   * - Caching agents
     - 3 (symmetric)
   * - Lines
     - 2 (symmetric), 1 in the runs named one line and in the two
       counterexample runs
   * - Trackers
     - 2, 1 in ``msg_retry``
   * - Victim entries
     - 1
   * - Full-map pool
     - 1 vector (0 in ``msg_upgrade_forwarded``)
   * - Requests in flight
     - 1 per agent, and 1, 2 or 3 in all depending on the run
   * - Data
     - a flag per copy that is set while the copy holds the latest write

The home handles each line as a chain of transactions in arrival order. A
lookup reads and writes the filter entry in one step, because the hazard chain
keeps every other transaction off the line and the pipeline model covers the
cycles in between. The filter entry has the pointer, full-map and broadcast
modes with an exact owner field. Pointer and full-map entries keep their
holders as a set, because the order of the two pointers decides nothing.
Capacity victims, state-word double-bit errors (the entry is made broadcast
and evicted) and the loss of two tag words (the way is poisoned) can strike
any entry whose line has no transaction. Both lines share one set, so a
lookup that misses while the set is poisoned first sweeps its own line with a
broadcast victim. Agents keep an eviction buffer that answers snoops until the
home has answered the eviction.

Data is a flag rather than a value. A store clears the flag of memory and of
every other copy, buffer and flit of the line, so a stale copy stays stale
however many writes follow, which a value counter cannot promise. A unique
request stores as it completes, after checking that the data it received was
the latest, and an agent in E may store at any time. A store in M is not
modelled, because once every other copy is stale it changes nothing.

The properties are:

* at most one agent holds a line in M or E, and then no other agent holds it,
  and at most one holds it in O;
* every valid copy, including a live eviction buffer, holds the latest write,
  and every unique grant delivers it;
* the filter lists every holder (owner, holder set or broadcast), or a snoop
  to that holder is still outstanding, or the set is poisoned and the line has
  no entry;
* no state is stuck (rumur's deadlock check).

Each run also reaches the cases of its feature group, written as cover
properties: a write-back or an evict that loses its line to a snoop before its
lookup, an upgrade that loses its copy in flight, forwarded data that arrives
before the home's completion, a credit grant that arrives before its retry,
two agents waiting for a grant, one line holding the vector while the other
turns broadcast, an upgrade in flight on a broadcast entry, a request waiting
behind a back-invalidation or a poisoned-way sweep, and trackers active on
both lines. rumur reports a cover that is never reached as an error, so a run
whose cuts hide its feature fails. A cover that a run's settings rule out is
written so that it holds trivially in that run.

Message model runs
~~~~~~~~~~~~~~~~~~

No single configuration with two lines, three requests in flight and every
feature finishes within five minutes (two lines with two requests in flight
explored more than 1.6 million states without finishing). The features are
therefore checked in separate runs, each cut down as the table states. Every
run has three agents, the full request set (``REQ_RD_SHARED``,
``REQ_RD_UNIQUE``, ``REQ_UPGRADE``, ``REQ_WRITE_BACK``, ``REQ_EVICT``) and one
request per agent, except that ``msg_retry`` sends no upgrade and makes no
silent store from E. The settings are constants at the top of
``model/shn_msg.m`` that ``model/run.sh`` rewrites for each run. You can give
run names after the build folder to run only those.

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 30

   * - Run
     - Settings
     - Checks
     - Leaves out
   * - ``msg_races``
     - 2 lines, 2 trackers, 2 requests in flight, each agent holds at most
       one line
     - write-back and evict crossing snoops, forwarded unique grants completed
       by the home, upgrades that lost their copy, chained requests, requests
       on both lines at once
     - retry (never more requests than trackers), a third request in flight,
       an agent holding both lines and so pool exhaustion, victims, errors
   * - ``msg_retry``
     - 2 lines, 1 tracker, 3 requests in flight, each agent holds at most one
       line, no upgrade, no silent store
     - retry and credit grant, a grant that overtakes its retry, two agents
       in the retry FIFO, write-back and evict crossing snoops
     - chains of two requests (one tracker), upgrades (retry with upgrades is
       checked by ``msg_one_line``), a store from E other than at a unique
       grant, an agent holding both lines and so pool exhaustion, victims,
       errors
   * - ``msg_pool``
     - 2 lines, 2 trackers, 1 request in flight
     - pool exhaustion to broadcast while the other line holds the vector,
       reads and upgrades on a broadcast entry, vector release
     - races between requests, retry, victims, errors
   * - ``msg_victims``
     - 2 lines, 2 trackers, 1 request in flight, each agent holds at most one
       line, capacity victims on any idle entry
     - back-invalidation crossing a read, upgrade, write-back or evict, the
       victim entry shared by both lines
     - races between requests, retry, errors, an agent holding both lines and
       so pool exhaustion
   * - ``msg_errors``
     - 2 lines, 2 trackers, 1 request in flight, each agent holds at most one
       line, state-word errors and tag loss
     - the poisoned-way sweep ahead of a miss, broadcast victims after a
       state-word error, clearing the poisoned way
     - races between requests, retry, capacity victims, an agent holding both
       lines and so pool exhaustion
   * - ``msg_one_line``
     - 1 line, 2 trackers, 3 requests in flight
     - three requests racing on one line, retry with a chained request
     - the second line, victims, errors
   * - ``msg_errors_one_line``
     - 1 line, 2 trackers, 2 requests in flight, state-word errors and tag
       loss
     - the poisoned-way sweep and broadcast victims crossing a second
       request. It is the fixed configuration of the
       ``msg_evict_buffer_dirty`` counterexample (``EVICT_BUFFER_CLEAN``
       set), so an Evict buffer answers a sweep with ``dirty`` clear.
     - the second line, retry, capacity victims, a third request in flight
   * - ``msg_upgrade_forwarded``
     - 1 line, no pool vector, upgrades on a broadcast entry answered by
       forwarding
     - counterexample run (see Counterexamples)
     - as ``msg_one_line``
   * - ``msg_evict_buffer_dirty``
     - 1 line, 2 trackers, 2 requests in flight, state-word errors and tag
       loss, an Evict buffer in O answers ``SNP_INV_HOME`` with dirty set
     - counterexample run (see Counterexamples)
     - the second line, retry, capacity victims

Pipeline model
--------------

``model/shn_pipe.m`` steps the home pipeline one clock at a time from
acceptance through HP1 to HP4, with the stalls and bypasses of the RTL. Each rule is
one clock, with a nondeterministic choice of input (a new lookup, a replayed
one or none), of the victim way and of whether a miss takes the pool vector.
Trackers and the victim entry end between clocks at any time.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Size
   * - Banks
     - 2, one set each
   * - Ways
     - 1 per set, 2 in ``pipe_two_ways``
   * - Lines
     - 3, two of them in set 0 (4, three in set 0, in ``pipe_two_ways``)
   * - Trackers
     - 3
   * - Bank write port
     - a one-entry write register and the copy of the row written in the
       last clock, per bank
   * - Row versions
     - 2
   * - Victim entries
     - 1
   * - Pool
     - 1 vector, read at HP3, written at HP4, with the same-index bypass

An accepted lookup is registered and reaches HP1 in the next clock, where it
reads the row from its bank. HP2 takes the newest copy of the row from the
same-set bypass (the HP4 result of the same clock, then the bank's write
register, then the row that the bank wrote in the last clock, then the RAM
read). HP3 takes the HP4 result of the same clock again, compares tags, forms
the busy-way mask from the tracker records, the HP4 lookup and the tags of
the HP1 and HP2 lookups, and picks the victim way. HP4 puts the whole row
into the bank's write register, moves an evicted line into the victim entry
and records the tracker's set and way. The register is written into the RAM
in the next clock whatever the read port does, and a read in that clock
returns the old word. The input is never held for a bank write.

The RTL does not switch HP3 to the HP4 result. It compares and chooses on the
row as read and takes HP4's update as way masks, which is exact only while
HP3 and HP4 hold the same copy of a set and HP4 never changes the way that
HP3 hits. The model checks both.

The model keeps an abstract copy of every set that HP4 updates in one step.
The properties are:

* the lookup at HP4 decides from a row equal to the abstract set;
* HP3 holds the same row as HP4 when both have a lookup of one set, and HP4
  never changes the way that HP3 hits;
* the write register, or the RAM when the register is empty, equals the
  abstract set;
* HP4 uses a pool vector equal to the abstract one;
* when a victim is created, no tracker is active on its line and no lookup of
  its line is in HP1 to HP3 or accepted in that clock.

Two cover properties make the runs reach the write port: HP1 reads a bank in
the clock in which the bank writes its row, and, with two ways, a bank writes
rows in two consecutive clocks.

Stash model
-----------

``model/shn_stash.m`` models cache stashing of I/O writes (see Stashing writes
in the specification) at the level of flits, with the message names of the
specification. It is a model of its own, with two CAs and one IO writer. An
earlier form of it, with two writes and two CA requests in flight and every
feature at once, explored more than 1.6 million states in five minutes
without finishing, so its features are checked in separate runs.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Size
   * - IO writers
     - 1, with one stream and 2 writes in flight (1 in ``stash_target`` and
       ``stash_errors``)
   * - Caching agents
     - 2 (symmetric). Either can be the target of a write.
   * - Lines
     - 2 (symmetric), both in one set
   * - Ways
     - 1 for both lines, so a miss or an install of one line evicts the
       other or finds its way busy
   * - Trackers
     - 1 per write in flight and 1 or 2 for the CAs, 2 or 3 in all
   * - Victim entries
     - 1
   * - Data
     - a flag per copy, as in the message model

A CA sends ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE``, ``REQ_WRITE_BACK`` and
``REQ_EVICT``, stores silently from E, and has one request in flight. It sends
a request only while a tracker is free for it, so no request is retried. The
IO writer sends ``REQ_WR_FULL`` and ``REQ_WR_PARTIAL``, with or without a
stash, each to either line and either target, and sends the next write of its
stream only after ``RSPO_ORDER_ACK``.

The home serializes each line as a chain, as in the message model, and a
write's lookup invalidates as the specification's table of home actions
gives. The write is ordered when every invalidated CA has answered. From then
on its line is the newest write, so memory and every copy still held are
marked old at that point. A partial write's line counts as the newest only if
it was merged over the newest line, from the owner's answer or from memory at
the lookup. A write's stash is offered once the write is ordered and its line
is final. The target may decline at any time and takes only when it has no
request, eviction or stash of the line outstanding. The install lookup takes
the free way, or evicts the other line when it is idle and the victim entry is
free (it waits for a victim to end), and is cancelled when the other line's
way is busy. With errors on, an install may also find a row error and be
cancelled. The memory write is issued by the head of the chain, for a write
without a stash or after a decline or cancel, and ``RSPO_WRITE_COMP`` follows stream order, after the
memory write response or the target's ``RSPI_COMP_ACK``. A partial write hands
its final line to the next request of the chain, which takes a copy and ends
after it, never while its stash is offered or taken.

Home steps that wait for nothing outside the home (the offer, the install
lookup, the early wake, the write completion and a lookup that waited for a
way) are taken at once, at the end of the step that makes them possible. A
memory fill, a memory write response and every flit are steps of their own,
in any order.

The properties are:

* at most one CA holds a line in M or E, and then no other CA holds it;
* every valid copy, including a live eviction buffer, holds the newest write,
  every unique grant and every stash install delivers it, and memory holds it
  whenever the line has no transaction and no CA holds it in M or O;
* the filter lists every holder, or a snoop to that holder is still
  outstanding;
* order: a stash is offered only when no CA holds the line, no request is
  served on a line whose stash is taken until the write ends (so the install
  always misses), and no snoop other than an offer reaches a target between
  its take answer and its beats;
* no state is stuck (rumur's deadlock check).

``RSPO_WRITE_COMP`` in stream order is built into the model's home rather than
checked. Cover properties make each run reach its cases: an install with its
beats on their way, a decline while the target's write-back is outstanding,
an install cancelled on a busy way, an install that evicts the other line, a
read waiting behind a taken stash, a successor woken early after a decline, a
taken stash waiting for an older write of its stream, and an offer that
reaches a target whose earlier stash beats are still on their way.

.. list-table:: Stash model runs
   :header-rows: 1
   :widths: 18 22 30 30

   * - Run
     - Settings
     - Checks
     - Leaves out
   * - ``stash_target``
     - 1 write in flight, always stashing, 2 CA requests, no silent store,
       no Evict, no errors
     - take, decline, cancel on a busy way, a read and a write-back of the
       target racing the stash, the early wake after a decline, an install
       that evicts
     - a second write, writes without a stash, errors, Evict, a store from
       E other than at a unique grant
   * - ``stash_stream``
     - 2 writes in flight, always stashing, 1 CA request, shared reads only
       (no read unique, write-back, Evict or silent store), errors on
     - two stashing writes of one stream on one or two lines, a taken stash
       waiting for the older write, an install cancelled on a busy way, an
       offer behind a cancelled stash, row errors at the install
     - a second CA request, writes without a stash, CA writes
   * - ``stash_errors``
     - 1 write in flight, with or without a stash, 1 CA request, every CA
       request and the silent store, errors on
     - row errors at the install, stashing and plain writes, Evict and
       write-back of the target
     - a second request in flight of either kind
   * - ``stash_wake_behind_taken``
     - as ``stash_target``, early wake as in release 1.0
       (``STASH_HOLDS_WAKE=false``)
     - counterexample run (see Counterexamples)
     - as ``stash_target``
   * - ``stash_offer_before_order_ack``
     - as ``stash_target``, offer once the line is merged
       (``OFFER_AFTER_ORDER_ACK=false``)
     - counterexample run
     - as ``stash_target``
   * - ``stash_install_waits``
     - as ``stash_stream`` without errors, the install waits on a busy way
       (``INSTALL_CANCELS_ON_BUSY=false``)
     - counterexample run
     - as ``stash_stream``
   * - ``stash_wake_before_answers``
     - as ``stash_target`` with writes without a stash as well, a line
       final once merged (``FINAL_AFTER_ANSWERS=false``)
     - counterexample run
     - as ``stash_target``
   * - ``stash_offer_in_transient``
     - as ``stash_stream``, the target may take while its earlier stash
       beats are on their way (``TRANSIENT_DECLINES=false``)
     - counterexample run
     - as ``stash_stream``

Decisions
---------

These rules were needed to write the models. They hold for the RTL and the
testbench as well.

.. list-table::
   :header-rows: 1

   * - Topic
     - Decision
   * - Holder count
     - The owner is also counted in the holder set, so a third holder
       including the owner takes a vector. The specification keeps the owner
       out of the sharer set, so the RTL takes a vector one holder later. With
       three agents the specification's rule could never reach a full-map or
       broadcast entry that has an owner, so the model is written one holder
       earlier on purpose.
   * - Vector release
     - A vector folds back into the two pointers when two holders or fewer
       remain. A pointer-mode entry with no holder and no owner is invalidated.
   * - Credit grant order
     - ``RSPO_CREDIT_GRANT`` can arrive before the ``RSPO_RETRY`` it answers.
       An agent keeps such a grant and resends at once, with allow-retry
       clear, when the retry arrives.
   * - Upgrade handled as a read unique
     - When the home handles an upgrade as a read unique and the line has an
       owner, the owner gets ``SNP_INV_HOME`` and the home sends the data on
       ``DAT_OUT`` with state M after every response. No forwarding snoop is
       used. An upgrade therefore ends either on ``RSPO_COMP`` alone, with
       the agent still holding its copy, or on one ``DAT_OUT``.
   * - Eviction buffer data
     - An agent answers ``SNP_INV_HOME`` from the buffer of an Evict with the
       dirty flag clear, because an Evict only leaves S or E. A sweep can
       therefore get data from more than one agent, and it writes only the
       dirty answer. The specification's table of snoop answers gives the same
       rule.
   * - Victim data
     - A victim writes dirty snoop data to memory only from the owner that
       the entry named. A sweep of a poisoned set, which has no owner to go
       by, writes dirty data from any agent.
   * - Eviction done
     - Once the home has processed an Evict or WriteBack, the agent's buffer
       is no longer a copy, although it still answers snoops until the
       answer arrives.
   * - Row bypass
     - Each bank is a one-read one-write RAM. The HP4 row goes into the
       bank's one-entry write register and is written in the next clock,
       whatever the read port does, so the input is never held for a bank
       write. A read in the clock of a write to the same row may return the
       old word, so the bank keeps a copy of the row that it wrote in the
       last clock. HP2, one clock after the RAM read, takes the HP4 result
       of its clock, else the write register, else that copy, else the RAM
       read. Every row written before the clock of the read is in the RAM,
       and every later row is in one of the three.
   * - Victim line
     - Lookups in HP1 to HP3 whose line equals a victim created at HP4 are
       replayed behind that victim, and so is a lookup accepted in that
       clock, because the hazard check at admission does not see a victim
       created in the same clock.
   * - Victim entry
     - A miss that needs a victim while the victim entry is taken replays at
       HP4 and writes nothing.
   * - Write register
     - The write register can write its row and take the next HP4 row in
       the same clock.
   * - Final line
     - A write's line is final in the data buffer once it is merged and
       every CA that the write invalidated has answered. The early wake and
       the stash offer both wait for it. The specification's stash section
       first left out the answers (design review row S6).
   * - Stash offer in the transient state
     - A later write woken early behind a cancelled stash can offer the same
       line to the same target while the cancel beats are still on their
       way. The target declines it. The specification first said that no
       snoop could reach the transient state (design review row S7).

Results
-------

The message model figures below were produced by one ``make model`` run of the
nine message runs and the six pipeline runs of the one-port bank, one after
another, with rumur v2025.02.02 (Debian package 2025.02.02-1) and gcc 12.4.0,
on the specification of this release. The machine has 8 cores and was also
running testbench builds, a synthesis and layouts, at a load average between 6
and 15. Every run gave its expected verdict within its five-minute limit, and
the target printed ``model: PASS``. The time is the checker's own, without the
translation and the C compile. The whole target took 28 minutes, about 20 of
them in the translation and the compile. For a counterexample run, the states
are those explored before the error, and their number varies from run to run
with the order in which the two threads explore. Settings are listed in
Message model runs for the message model and in ``model/run.sh`` for the
pipeline model. The message model was not changed for this release. Its
admission and retry changes (the drop at a full pending retry count, the agent
rule that an agent resends its oldest retried request first, and the admission
rules of design review rows 19 to 22) are not in the message model, which
admits a request whenever a tracker is free and has one tracker in
``msg_retry``.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Verdict
   * - ``msg_races``
     - 538,447
     - 127 s
     - pass
   * - ``msg_retry``
     - 368,094
     - 80 s
     - pass
   * - ``msg_pool``
     - 364,904
     - 80 s
     - pass
   * - ``msg_victims``
     - 80,069
     - 19 s
     - pass
   * - ``msg_errors``
     - 561,340
     - 90 s
     - pass
   * - ``msg_one_line``
     - 237,440
     - 13 s
     - pass
   * - ``msg_errors_one_line``
     - 400,403
     - 26 s
     - pass
   * - ``msg_upgrade_forwarded``
     - 49,674
     - 3 s
     - counterexample, as expected
   * - ``msg_evict_buffer_dirty``
     - 108,661
     - 7 s
     - counterexample, as expected

The five runs of the pipeline model of the one-read one-write bank were
measured in one run of ``model/run.sh`` given their names, with the same
rumur and gcc, at a load average near 10 on the 8-core machine. Every run
gave its expected verdict within its five-minute limit, both cover
properties were reached, and the script printed ``model: PASS``. The
translation and C compile took a few seconds per run.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Verdict
   * - ``pipe``
     - 138,319
     - 1 s
     - pass
   * - ``pipe_no_victim_replay``
     - 599
     - under 1 s
     - counterexample, as expected
   * - ``pipe_search_in_hp3``
     - 4,819
     - under 1 s
     - counterexample, as expected
   * - ``pipe_no_written_row``
     - 848
     - under 1 s
     - counterexample, as expected
   * - ``pipe_two_ways``
     - 7,511,381
     - 209 s
     - pass

``pipe_two_ways`` is the longest run of the models and is close to its
limit. It took 192 s and 208 s in two earlier runs of the same model text
without the cover properties, at a similar load.

The eight runs of the stash model were measured later, in one run of
``model/run.sh`` (the script behind ``make model``) given their names, with
the same rumur and gcc, on the specification with the fixes of design review
rows S6 to S8. The machine was running other builds and tests at a load
average between 12 and 29. Every run gave its expected verdict within its
five-minute limit, and the script printed ``model: PASS``. Times and states
are counted as above, and the translation and C compile took about 90 seconds
per run.

Two copies of the model outside the repository, with the ``stash_target``
settings but writes without a stash and silent stores allowed, were each run
once to show that the properties that no
counterexample run breaks can fail. A copy whose partial write merges over
memory even when the line has an owner failed "memory holds the newest write
when no CA owns the line" after 14,569 states. A copy whose install does not
list the target failed "filter lists every holder" after 889 states.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Verdict
   * - ``stash_target``
     - 827,711
     - 75 s
     - pass
   * - ``stash_stream``
     - 221,803
     - 15 s
     - pass
   * - ``stash_errors``
     - 876,563
     - 94 s
     - pass
   * - ``stash_wake_behind_taken``
     - 2,266
     - under 1 s
     - counterexample, as expected
   * - ``stash_offer_before_order_ack``
     - 642
     - under 1 s
     - counterexample, as expected
   * - ``stash_install_waits``
     - 1,634
     - under 1 s
     - counterexample (deadlock), as expected
   * - ``stash_wake_before_answers``
     - 42,422
     - 5 s
     - counterexample, as expected
   * - ``stash_offer_in_transient``
     - 3,306
     - 1 s
     - counterexample, as expected

All 23 runs of ``model/run.sh`` of that time were later run together in one
``make model``, on commit d478298, whose message and stash models are those
of the runs above and whose pipeline model still had the one-port bank, with
the same rumur and gcc. Every run gave its expected verdict, the
longest (``stash_target``) took 75 s of checking, and the target printed
``model: PASS`` after 33 minutes, most of them in the translations and
compiles, while a testbench build ran beside it.

Counterexamples
---------------

Each counterexample below was found by the checker with the named setting.
The fixed rule is in the models' defaults. The directed tests that should
reproduce them at the top level are listed by name.

.. list-table::
   :header-rows: 1

   * - Setting
     - Short trace
     - Fix
     - Directed test
   * - credit grant taken only after the retry (earlier model text, four
       trackers, two requests per agent)
     - Agent 1 holds two trackers, its Evict is refused with ``RSPO_RETRY``.
       A CompAck frees a tracker and the home sends ``RSPO_CREDIT_GRANT``,
       which reaches the agent before the retry: the agent has no retried
       request.
     - credit grant order
     - ``grant_before_retry`` (not yet written)
   * - ``UPGRADE_DATA_FROM_HOME=false``, ``POOL_VECTORS=0``
     - Agent 1 gets E, agents 2 and 0 read through forwarding, so agent 1 is
       owner in O and the entry turns broadcast. Agent 2 sends an upgrade
       and, listed only by the broadcast entry, gets a read unique:
       ``SNP_FWD_UNIQUE`` to agent 1 and ``SNP_INV`` to agent 0. The home's
       ``RSPO_COMP`` reaches agent 2 before the forwarded data, agent 2 still
       holds S, takes it as a completion without data and sends CompAck. The
       forwarded data then arrives with no request.
     - upgrade answered with home data, never forwarded
     - the directed rounds at the end of ``dir_pool_exhaust_upgrade``
   * - ``VICTIM_LINE_REPLAY=false``
     - Line 0 is looked up and its tracker ends. A miss of line 1 in the same
       set picks line 0's way at HP3 (idle). In the clock in which HP4
       creates the victim of line 0, a new lookup of line 0 enters HP1 and
       its hazard check does not see the victim.
     - victim line
     - ``victim_line_race`` (not yet written)
   * - ``SEARCH_AT_HP2=false`` (the write register and the written copy
       searched at HP3)
     - Line 0 misses and HP4 puts its row into the write register. A lookup
       of line 1, in the same set, is accepted in that clock and reads the
       bank at HP1 in the next clock, in which the row is written, so it
       gets the old word. When line 1 reaches HP3 the register is empty and
       the copy no longer holds line 0's row, so line 1 sees an empty row
       and HP4 would overwrite line 0's entry.
     - row bypass
     - ``bypass_write_race`` (not yet written)
   * - ``KEEP_WRITTEN_ROW=false``
     - The same trace, with the search at HP2. When line 1 reaches HP2 the
       row has left the write register, so HP2 keeps the old word.
     - row bypass
     - none at the top level. The ``sf`` unit test fails on seed 1 without
       the copy, at cycle 62 (an install finds its own line in the filter).
   * - ``EVICT_BUFFER_CLEAN=false``, ``REQUESTS_IN_FLIGHT=2``,
       ``ERRORS=true``, one line
     - Agent 1 reads the line (E) and sends an Evict. Agent 2's read, looked
       up first, is forwarded from agent 1's eviction buffer, which turns to
       O with clean data. The Evict is then looked up (owner cleared) and its
       ``RSPO_COMP`` stays in flight. Agent 2 upgrades (E), writes and holds
       M. The line's tag words are lost and agent 0's read misses, so the
       home sweeps the line with ``SNP_INV_HOME`` to every agent. Agent 1
       answers from its eviction buffer with ``dirty`` set, as the snoop
       answer table then gave for O, and its answer arrives after agent 2's. The
       sweep writes both, memory ends with the old data, and agent 0 reads
       it.
     - eviction buffer data
     - ``evict_buffer_sweep`` and ``evict_buffer_sweep_written_back``
   * - ``STASH_HOLDS_WAKE=false`` (stash model)
     - A stashing partial write of a line has a CA's shared read chained
       behind it. The fill arrives, the write is ordered and offers, and
       its line is final, so the early wake of release 1.0 wakes the read,
       which misses and is granted E. The target then takes, and its
       install finds the line in the filter.
     - no early wake while a stash is offered or taken (design review row
       S2)
     - stash_review_s2 (not yet written)
   * - ``OFFER_AFTER_ORDER_ACK=false`` (stash model)
     - A stashing write offers once its line is merged, while a CA that it
       invalidated has not yet answered and still holds the old line.
     - offer after ``RSPO_ORDER_ACK`` (row S3)
     - stash_review_s3 (not yet written)
   * - ``INSTALL_CANCELS_ON_BUSY=false`` (stash model)
     - Two stashing full writes of one stream, to both lines, are offered
       and taken by one CA. The younger one's install takes the only way,
       and the write then waits for the older one in stream order. The
       older one's install finds that way busy and waits for it: deadlock.
     - the install is cancelled on busy ways (row S1)
     - stash_review_s1 (not yet written)
   * - ``FINAL_AFTER_ANSWERS=false`` (stash model)
     - CA 1 holds a line in O and CA 0 in S. A partial write without a
       stash sends ``SNP_INV_HOME`` to CA 1 and ``SNP_INV`` to CA 0. CA 1
       answers with its line and sends a shared read, which is chained
       behind the write. The line is merged, so the read is woken early,
       misses and gets E while CA 0 has not yet taken its ``SNP_INV``.
     - final line (row S6)
     - stash_review_s6 (not yet written)
   * - ``TRANSIENT_DECLINES=false`` (stash model)
     - Two stashing writes of one stream to one line, both with target
       CA 0, the first a partial write. CA 0 takes the first, whose install
       finds a row error and is cancelled. Its state I beats are still on
       their way when it wakes the second write early, which is ordered at
       once and offers to CA 0.
     - stash offer in the transient state (row S7)
     - stash_review_s7 (not yet written)

The eviction buffer case is reproduced at the ports by two directed tests.
``evict_buffer_sweep`` follows the trace above, with the Evict's
``RSPO_COMP`` held at agent 1 until it has answered the sweep and that answer
delayed behind the writer's. ``evict_buffer_sweep_written_back`` has the
writer write the line back before the sweep, so the Evict buffer gives the
sweep's only data answer. The specification's table of snoop answers now
carries the eviction buffer data decision, and the testbench's caching-agent
model follows it.

Both tests pass against the current home. A home that took one data answer
per victim dropped the Evict buffer's answer, which follows the writer's, as
an unexpected response and never ended the sweep, so the read behind it
waited. ``evict_buffer_sweep_written_back``, run once with a copy of the
caching-agent model that answers with ``dirty`` set, fails with stale data in
memory and in every later read, as the counterexample predicts.

What the models leave out
-------------------------

The message model leaves out I/O agents, read once, write unique and atomics,
QoS classes, partitions, the tracker minimums and the reserve of one tracker
per agent (it needs more trackers than agents, so the model admits a request
whenever a tracker is free), the first-retry FIFO (one FIFO is kept), request
credits and the CRD channel, and the beat structure of data (two beats travel
as one flit). Each agent has one request in flight. Capacity victims are
modelled as an eviction of any idle entry rather than through sets and ways,
and both lines share the one set that can be poisoned. A store in M is not
modelled, and a unique request always stores as it completes (see Message
model). What each run leaves out beyond this is listed in Message model runs.
No run combines retry with victims or errors, or races between requests with
pool exhaustion or capacity victims. Races between requests meet errors only
on one line (``msg_errors_one_line``).

Liveness is not checked. A liveness property (every transaction can complete)
was written once and dropped, because rumur's liveness proof did not finish
within five minutes even for one line. The deadlock check only finds a state
with no move that changes it, so a request that waits forever while other
agents keep working is not found.

The pipeline model leaves out the PLRU bits (every idle way may be picked,
which covers every PLRU state), partitions and way masks, SECDED, maintenance
operations, the speculative memory read, chained successors (a tracker that
ends later covers a successor that inherits its way) and the starvation
reservation of a set. With one way per set, the busy-way mask has a single
bit. Two lookups of one set in the pipeline then never both write a row, so a
bank never writes in two consecutive clocks. ``pipe_two_ways`` has two ways
and four lines, three of them in set 0, so that it does. Because lookups of
one line are never back to back and a newly allocated vector is written
without being read, the pool's same-index bypass is never used in the model,
so the pool property is met without it.

The stash model leaves out the ``txn`` values (the take answer's ``txn`` of
design review row S4 is left to a directed test), the stash field checks and
their logging (row S5), ``STASH_CTRL`` and the partition checks (a stash
dropped at the lookup behaves as a write without a stash, which the runs with
such writes cover), the drop of a flagged merged line, partitions and way
masks, the set reservation, the pseudo-LRU bits, pool vectors (two CAs never
need one), several streams or IO writers, read once, atomics, upgrades,
retry and credit grants, poisoned ways and sweeps, capacity victims other than
those of a miss or an install, data-buffer errors and reset. Each CA has one
request in flight, and ``RSPO_WRITE_COMP`` in stream order is built in rather
than checked. What each run leaves out beyond this is listed in Stash model
runs. No run has two writes and two CA requests in flight together, and
errors meet a second write only in ``stash_stream``. Liveness is not checked,
as for the other models.


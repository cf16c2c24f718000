Formal proofs
=============

The flop FIFO, the ingress request buffer, the round-robin arbiter, the
weighted arbiter with aging, the retry engine, the free list of the full-map
pool, the same-line chains of the tracker's hazard CAM and the filter's
transition table are proved with SymbiYosys, at reduced sizes where the unit
has a size. These are the places where an entry can be lost, duplicated or
reordered, a requester passed over, two transactions let onto one line, or a
cache left out of the filter or given a second owner, without any other sign
for many cycles. You run the proofs with ``make formal``, which calls
``formal/run.sh`` and builds into ``build/formal`` (or the folder given as its
first argument). CI runs it after the mutants.

Each proved property is a concurrent assertion in a bound checker module, in
the clocked single-expression form that Yosys reads. The same checkers are
listed in ``rtl/shn_checkers.f``, and all but the transition table's and the
weighted arbiter's checkers also in the unit test scripts. Verilator compiles
them in ``make lint`` and runs them in the top-level testbench, where they
check the full-size instances, and in those unit tests. A checker
keeps a small reference of its own (a queue, a set of vectors in use, a count
of grants waited, an arrival rank per CAM entry) and asserts both the property
and the invariants that make it provable by induction. A failure of either
kind fails the proof and the simulation.

The proof harnesses in ``formal/`` instantiate one unit at the parameters
below, start it in reset and leave every input free except where the table
says otherwise. Reset may assert again at any later cycle.

Running the proofs
------------------

Every task of every ``.sby`` file in ``formal/`` is run, two at a time, each
in its own SymbiYosys call and folder and under a limit of
``FORMAL_TASK_TIMEOUT`` seconds (900 unless set), with the ``smtbmc`` engine and the solver that the file names (Yices or Bitwuzla). A task passes only when SymbiYosys reports a successful
proof by k-induction. A failed assertion, an induction that does not close
(``UNKNOWN``), a time-out, an error or a missing tool fails the target. The
script prints one line per task with its depth and run time, and
``formal: PASS`` or ``formal: FAIL`` at the end.

Yosys checks a clocked assertion one step after the values it samples, so an
induction depth of 2 is the shortest that constrains the state. The base case
is run to the same depth, which is chosen so that a fault near reset shows as
a counterexample rather than only as an open induction.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Task
     - Unit and sizes
     - Properties
     - Inputs constrained
     - Depth
   * - ``shn_fifo_depth1``, ``shn_fifo_depth3``, ``shn_fifo_depth4``
     - ``shn_fifo``, 3-bit data, depth 1, 3 and 4
     - Data leaves in push order, none lost or duplicated. The count, full and
       empty follow the accepted transfers. The stored entries and both
       pointers match the reference queue.
     - none
     - 6
   * - ``shn_req_buf_depth1``, ``shn_req_buf_depth3``, ``shn_req_buf_depth4``
     - ``shn_req_buf``, 3-bit data, depth 1, 3 and 4
     - Requests pushed with ``push_first`` leave ahead of the others, and
       each kind leaves in push order, none lost or duplicated. The count,
       full and empty follow the accepted transfers, and no push is accepted
       while full. The used slots number the count, the first count entries
       of the order list name distinct used slots, the count of resent
       requests matches the reference, and the listed entries match the
       reference queue in order.
     - none
     - 6
   * - ``shn_rr_arb_n4``, ``shn_rr_arb_n5``
     - ``shn_rr_arb`` with ``shn_first_set``, 4 and 5 requesters
     - At most one grant, only to a requester, and one whenever any requests.
       A request that is held is granted before N grants go to others. The
       grants waited plus the requester's distance from the pointer stay below
       N. The pointer mask is one run of ones up to the top requester, and the
       grant and pointer equal those of a model that scans from a pointer.
     - none
     - 8
   * - ``shn_fmp_vectors4``
     - ``shn_fmp``, 4 vectors
     - No vector is granted while it is in use. After the fill, the free list,
       the read in flight and the prefetched heads hold every vector not in use
       exactly once, so a released vector is never lost. The list pointers
       match its count, and at most two heads are prefetched or in flight.
     - A release names a vector that is in use.
     - 10
   * - ``shn_wrr_arb_n4``, ``shn_wrr_arb_n5``
     - ``shn_wrr_arb``, 4 and 5 requesters, 2-bit weights, 3-bit ages
     - At most one grant, only to a requester, and one whenever any requests.
       A request that is held is granted before ``aging_limit`` + N grants go
       to others while the limit is unchanged, and before 2\ :sup:`AGE_W` - 1
       + N grants in any case. Inductive form: the grants waited stay within
       the age until it saturates, and once the requester is aged, the grants
       waited since then plus its distance from the aged arbiter's pointer
       stay below N.
     - none (weights, classes and the aging limit are free and may change in
       any cycle)
     - 4
   * - ``shn_rty_agents3``
     - ``shn_rty``, 3 agents, two classes, four FIFOs of depth 3
     - Every agent and class with retries pending sits exactly once in the
       FIFOs of its class or in the grant offer. A pending count changes only
       by its retries and taken grants. An agent joins the first-retry FIFO of
       a class exactly when its count rises from zero, and the round-robin
       FIFO exactly after a refused grant or a taken one that leaves retries
       pending. Each FIFO hands out agents in the order they joined it, and a
       class's round-robin FIFO is served while its first-retry FIFO holds an
       agent only when the round-robin head is aged. A grant names an agent
       with retries pending. A retry that meets a count of 255 is dropped and
       reported in the next cycle, also when that agent's grant of the class
       is taken in the same cycle. While the aging limit is unchanged, an
       agent leaves a FIFO, with a grant offer, within 3 × (``aging_limit``
       + 4) cycles of joining it, and an agent with retries pending in a
       class is offered a grant of that class within 3 × (``aging_limit`` +
       4) + 1 cycles of the retry that made its count nonzero, of its last
       refused offer, or of its last taken grant that left retries pending.
       Inductive form: an aged head's cycles aged plus its distance from the
       aged arbiter's pointer stay below 4, an agent's cycles in its FIFO,
       plus ``aging_limit`` + 4 for each agent ahead of it, plus the most
       cycles the head can still wait, stay within the first bound, and the
       grant wait equals the stay while the agent is in a FIFO and is
       nonzero in the offer.
     - ``aging_limit`` is at most 31. It may change in any cycle.
     - 6
   * - ``shn_sf_decide_table``
     - ``shn_sf_decide``, full size (16 CAs, 4 I/O agents)
     - For every entry state, opcode, requester and pool answer: every CA
       that the entry listed (all 16 for a broadcast entry or a lost vector)
       and that no invalidation, ``SNP_INV_HOME`` or ``SNP_FWD_UNIQUE``
       removes, and that does not leave by its own write-back or evict, is
       still listed by the written entry, and so is a requester granted S, E
       or M. An E or M grant leaves the requester as the only CA listed, as
       owner, and every other listed CA is snooped away. The written owner is
       the requester granted E or M, or the old owner that keeps its copy. The
       owner is never also listed as a sharer, and a map entry always has its
       vector written. An install lookup of a taken stash gives
       ``ACT_INSTALL`` and M without a snoop, memory read or vector, and
       writes a pointer entry of its partition that lists only the target,
       as owner. No other lookup gives ``ACT_INSTALL`` or ``ACT_CANCEL``.
     - The opcode is one that ingress accepts from the requester's kind of
       agent, a hit is never on a poisoned way, and an install is a read
       unique that misses. The install's cancel causes (busy or reserved
       ways, a lost word, a poisoned way) are decided outside the table and
       are checked by the bound assertions and the ``sf`` unit test only.
     - 3
   * - ``shn_trk_cam_trackers4``
     - ``shn_trk_cam``, 4 trackers, 2 victim entries, lines 0 and 1
     - A search matches at most one entry. Every link runs to a newer tracker
       on the same line, and no tracker has two predecessors. A line has at
       most one tail and one head, the head is older than every tracker on
       the line, and each entry links to the next tracker to arrive on it. A
       woken tracker is older than every other tracker left on its line.
     - The set reservation is off. An entry enters only when it is free and
       ends only when it has no predecessor. A victim that is not behind a
       lookup enters only for a line with no tail and not for the line of a
       request entering in the same cycle.
     - 6

The request buffer's checker keeps one reference queue for resent requests and
one for fresh requests, and pops the resent queue first. Because
``push_first``, ``push_valid`` and ``pop_ready`` are free, the proof includes
a push and a pop in one cycle and a resent request that passes fresh ones. A
cover run of the same harness reaches both cases in step 3. On a copy of the
buffer that places resent requests at the tail, the depth 3 and depth 4 tasks
fail on ``a_order`` in step 4. The depth 1 task passes there, because one
entry has no order to break. On a copy that does not decrement ``first_count``
on a pop, every task fails on ``a_first_count`` in step 4, and a bounded run
at depth 4 with the internal assertions taken out fails on ``a_order`` in step
5.

The arbiter's bound counts grants, not cycles. A requester that holds its
request is granted within N cycles in which ``advance`` is asserted with a
grant.

The weighted arbiter's bound also counts grants, because ``advance`` is an
input. The proof runs at 4 and 5 requesters. At full size (20 requesters,
10-bit ages) the same checker asserts in simulation that a held request at
ingress is granted before ``QOS_CTRL.AGING_LIMIT`` + 20 grants go to other
agents, and before 1,043 in any case. The proof does not rely on the weights or the
classes, so it says nothing about the share of each class. The checker keeps
its own count of the grants each requester has waited, and reads the age
registers and the aged arbiter's pointer mask through its binding.

The transition table is combinational, so its proof has no size to reduce and
is a complete check of every input at once. The pool answer (the vector read,
its double-bit error, and whether a new vector was granted) is the only
response the table meets. It writes the entry before any snoop is answered,
so the snoop responses do not enter it. Its checker has no clock of its own,
so ``rtl/sf/shn_sf_decide_bind.sv`` binds it into ``shn_sf``, where it checks
each decision that HP4 takes. The two input rules are asserted there as well.

The retry engine's agent count is a parameter, ``AGENTS``, that only the
proof harness sets (to 3), and the FIFOs and pending counts follow it. At
its default of 20 the engine is unchanged. The bound queue checker and the
retry checker, which run in simulation at full size, are the ones proved. The
order within each FIFO is proved by the FIFO's order checker, bound in the
same proof. The pending counts keep their 8 bits, so a full count lies beyond
the six steps of the base case and only the induction step reaches it.

The wait bound is proved for aging limits of 0 to 31. Over all 10 bits of the
limit the induction did not finish within the 300-second time-out with
Bitwuzla, and runs with Yices, with a limit held constant, and with limits up
to 255 were stopped after two to five minutes without a result. With limits
up to 3, 7 and 31 it took 29, 32 and 47 seconds. At full size the queue
checker asserts in simulation that an agent leaves its FIFO within 20 ×
(``QOS_CTRL.AGING_LIMIT`` + 4) cycles of joining it, for any limit, unless the
limit changed during its stay. On a copy of the tree whose engine picks aged
heads in the fixed order of its FIFOs, the proof fails, because the induction
breaks on the aged heads' distance. A bounded run of that copy at 2 agents,
with the limit at 0 and every offer refused (ABC ``bmc3``, the bound and
queue checkers only), finds in 13 steps an agent that stays in its FIFO past
the bound of 2 × 4 cycles. The same run on this tree finds none in 24
steps.

The pool proof covers the free list and the per-vector bookkeeping. It does
not cover the per-partition limits, the vector store or its SECDED code, whose
inputs are left free. It runs at 4 vectors only. At 8 vectors the induction
took 35 to 52 seconds with Bitwuzla and did not finish in two minutes with
Yices, Boolector or ABC's PDR, which is too slow for this target.

The CAM proof takes its input rules from how ``shn_trk`` drives the CAM. They
are assumed in the harness and not asserted in simulation. The harness also
asserts that every stored line is 0 or 1 and that no request is parked, which
holds with the reservation off and narrows the states the induction considers. The early hand-off
inputs are left free. The victim of a set reservation takes the parked request
as its successor although the victim is newer, so the checker exempts that link
and the parked request's second predecessor. Because the proof runs with the
reservation off, these exemptions are covered only by simulation. At full
size (144 entries) the checker compares one entry against all others per
cycle, so in simulation a second tail or head, or an order fault, that lasts
fewer than 144 cycles can pass unseen.

The grant wait bound is the engine's share of the bound in Grant wait in the
specification. It is stated at the engine's ports. A wait starts in the cycle
after a retry that finds the agent's count of its class at zero, and again
after an offer to the agent that is refused (``grant_ready`` low) or taken
while retries stay pending. ``a_grant_wait_bound`` in
``shn_rty_queue_checker`` asserts that the offer ending each wait comes within
``AGENTS`` × (``aging_limit`` + 4) + 1 cycles of the start, unless the limit
changed during the wait. The proof leaves ``grant_ready`` free, so a wait
that its own refused offers restart is bounded anew each time, and an offer
taken is the grant. At full size the same checker asserts the bound of 20 ×
(``QOS_CTRL.AGING_LIMIT`` + 4) + 1 cycles in every top-level test. On a copy
of the tree whose engine never ages a FIFO head, with the three stay
assertions taken out of its checker, a bounded run of the same harness
(ABC ``bmc3``, depth 30) found ``a_grant_wait_bound`` failing in frame 18.
With that assertion also taken out, the same run found no failure in 22
frames.

Not proved
----------

The retry engine's grant wait is proved only at the engine's ports and for
aging limits up to 31. When trackers end, and so how long offers are
refused, depends on the tracker and the agents, which the proof leaves free.
The 32 cycles that the specification's bound adds at the ports (a tracker's
end, an offer already refused, and the flits ahead of the grant on RSP_OUT)
are checked only in simulation, by ``qos_grant_wait``, ``qos_weights`` and
``retry_aging_zero``.

The weighted arbiter's proof gives no bound on the cycles of a wait, only on
the grants, and no bound on a class's share. The fair-sharing figures are
measured by the top-level tests instead.

Results
-------

The last run of ``make formal`` took 124 seconds in all, with
``FORMAL_JOBS=1`` on a machine loaded with other builds. ``shn_rty_agents3``
includes the grant wait bound, and took 26 seconds when it was run on its own
(``sby -f shn_rty.sby`` in ``formal/``) on a less loaded machine. The
request buffer's times are from a later run of ``formal/run.sh`` with
``FORMAL_JOBS=2``, which proved every task in 32 seconds in all.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - ``shn_fifo_depth1``
     - proved
     - 3 s
   * - ``shn_fifo_depth3``
     - proved
     - 4 s
   * - ``shn_fifo_depth4``
     - proved
     - 5 s
   * - ``shn_req_buf_depth1``
     - proved
     - under 1 s
   * - ``shn_req_buf_depth3``
     - proved
     - under 1 s
   * - ``shn_req_buf_depth4``
     - proved
     - 1 s
   * - ``shn_rr_arb_n4``
     - proved
     - 2 s
   * - ``shn_rr_arb_n5``
     - proved
     - 3 s
   * - ``shn_wrr_arb_n4``
     - proved
     - 7 s
   * - ``shn_wrr_arb_n5``
     - proved
     - 13 s
   * - ``shn_rty_agents3``
     - proved
     - 60 s
   * - ``shn_fmp_vectors4``
     - proved
     - 3 s
   * - ``shn_trk_cam_trackers4``
     - proved
     - 27 s
   * - ``shn_sf_decide_table``
     - proved
     - 2 s

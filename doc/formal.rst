Formal proofs
=============

The flop FIFO, the round-robin arbiter, the free list of the full-map pool and
the same-line chains of the tracker's hazard CAM are proved with SymbiYosys at
reduced sizes. These are the places where an entry can be lost, duplicated or
reordered, a requester passed over, or two transactions let onto one line,
without any other sign for many cycles. You run the proofs with
``make formal``, which calls ``formal/run.sh`` and builds into
``build/formal`` (or the folder given as its first argument). CI runs it
after the mutants.

Each proved property is a concurrent assertion in a bound checker module, in
the clocked single-expression form that Yosys reads. The same checkers are
listed in ``rtl/shn_checkers.f`` and in the unit test scripts. Verilator
compiles them in ``make lint`` and runs them in the unit tests and in the
top-level testbench, where they check the full-size instances. A checker
keeps a small reference of its own (a queue, a set of vectors in use, a count
of grants waited, an arrival rank per CAM entry) and asserts both the property
and the invariants that make it provable by induction. A failure of either
kind fails the proof and the simulation.

The proof harnesses in ``formal/`` instantiate one unit at the parameters
below, start it in reset and leave every input free except where the table
says otherwise. Reset may assert again at any later cycle.

Running the proofs
------------------

Every task of every ``.sby`` file in ``formal/`` is run, two at a time, with
the ``smtbmc`` engine and the solver that the file names (Yices or Bitwuzla). A task passes only when SymbiYosys reports a successful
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

The arbiter's bound counts grants, not cycles. A requester that holds its
request is granted within N cycles in which ``advance`` is asserted with a
grant.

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

Not proved
----------

The retry engine (``shn_rty``) has no proof. Its sizes come from the package
(20 agents, four queues of 20), so it cannot be reduced without a change to
the RTL. Its property that every agent with retries pending sits exactly once in the queues of its class
or in the grant offer is written in ``rtl/rty/shn_rty_queue_checker.sv`` and
runs in simulation. At full size, k-induction at depth 2 did not finish in
four minutes, and a bounded run from reset reached four cycles in 80 seconds,
so the proof was dropped. The order of grants within one queue rests on the
FIFO proof.

Results
-------

The last run of ``make formal`` took 58 seconds in all on a machine shared
with other builds. The CAM proof took 20 seconds on a quieter machine.

.. list-table::
   :header-rows: 1

   * - Task
     - Result
     - Time
   * - ``shn_fifo_depth1``
     - proved
     - 4 s
   * - ``shn_fifo_depth3``
     - proved
     - 2 s
   * - ``shn_fifo_depth4``
     - proved
     - 3 s
   * - ``shn_rr_arb_n4``
     - proved
     - 1 s
   * - ``shn_rr_arb_n5``
     - proved
     - 2 s
   * - ``shn_fmp_vectors4``
     - proved
     - 3 s
   * - ``shn_trk_cam_trackers4``
     - proved
     - 43 s

==============
Implementation
==============

Salween-HN is built with the OpenROAD flow scripts on the ASAP7 platform. One
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``) serve both the synthesis and the layout targets. The
flow, its platform files and the RAM macros are used where they are installed,
so you need ``FLOW_HOME`` set to the flow folder (the folder that holds its
``Makefile``). No platform file is copied into the repository.

Running the targets
===================

Both targets write every result outside the source files, under
``$(BUILD)/syn``. Give ``BUILD`` an absolute folder outside the clone if you
keep the repository clean, for example::

   make synth BUILD=/tmp/shn
   make pnr BUILD=/tmp/shn

``make synth`` synthesizes ``shn_top`` at the package sizes and prints a
table of its cells by unit (see Cells by unit). It then times the netlist at
both corners and prints four result lines:

.. code-block:: text

   synth result: cells ...
   synth result: area ... um2
   synth result: setup WC ... ps
   synth result: hold BC ... ps

``make pnr`` lays out the design unit by unit at reduced sizes. Each unit
runs the flow to the final, routed design, and its routed result is checked
from the flow's reports. The target then synthesizes the whole block at the
smallest sizes that elaborate (the gate-test sizes) and runs two gate-level
tests on that netlist. Each unit prints seven ``pnr result`` lines and one
``pnr figures`` line. Each gate-level test prints its compile and run time
and peak memory as ``gate figures`` lines, and ends with a ``PASS`` line. It
is not part of CI.

.. code-block:: text

   shn_rty pnr result: cells ...
   shn_rty pnr result: unrouted nets ...
   shn_rty pnr result: router violations ...
   shn_rty pnr result: setup WC ... ps
   shn_rty pnr result: hold WC ... ps
   shn_rty pnr result: setup BC ... ps
   shn_rty pnr result: hold BC ... ps
   pnr figures: shn_rty flow time ... min, peak memory ... GB

Each target fails when the flow fails, when a report line it reads is missing,
when a slack cannot be parsed, or when a routed check is not met. ``make pnr``
runs every unit even after one of them fails, and fails at the end. The flow
variant folder is ``full`` for ``make synth``, ``gate`` for the whole block
in ``make pnr`` and the unit name for each unit, so no two runs share a
netlist. A gate-level test also fails when its simulator fails or runs out of
its memory limit. You can lay out one unit alone, or run the gate-level tests
alone, for example::

   make pnr PNR_UNIT=shn_sf BUILD=/tmp/shn
   make pnr_unit PNR_UNIT=shn_sf BUILD=/tmp/shn
   make pnr_netlist BUILD=/tmp/shn

``make pnr PNR_UNIT=...`` also runs the gate-level tests, and
``make pnr_unit`` lays out the unit alone.

The flow keeps a unit's netlist in its variant folder and does not see a
change of sizes, so give a unit a new ``BUILD`` when you change its sizes.

.. list-table:: Make variables
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PNR_PARAMS``
     - see the sizes table
     - top-level parameters of the unit layouts
   * - ``PNR_PARAMS_``\ *unit*
     - set for ``shn_amo`` and ``shn_snp``
     - parameters of one unit's layout, in place of ``PNR_PARAMS``
   * - ``PNR_LATENCY_``\ *unit*
     - see Port clock latency
     - latency of the port clock in ps for one unit's layout, 0 when unset
   * - ``PNR_UTILIZATION_``\ *unit*
     - 60 for ``shn_rx`` and ``shn_snp``
     - core utilization in percent of one unit's layout, 40 when unset
   * - ``PNR_DENSITY_``\ *unit*
     - 0.70 for ``shn_rx`` and ``shn_snp``
     - placement density of one unit's layout, 0.55 when unset
   * - ``GATE_PARAMS``
     - see the sizes table
     - top-level parameters of the gate-level tests' netlist
   * - ``GATE_MEMORY_KB``
     - 7,000,000
     - virtual memory limit of each Icarus compile and run, in kB
   * - ``PNR_UNITS``
     - every unit but ``shn_trk`` and ``shn_sf``, then the modules kept
       under them
     - units and modules that ``make pnr`` lays out
   * - ``PNR_UNIT``
     - none
     - lay out this unit only
   * - ``SYN_CORES``
     - 2
     - ``NUM_CORES`` of the flow
   * - ``SYN_BUILD``
     - ``$(BUILD)/syn``
     - ``WORK_HOME`` of the flow

Settings
========

Synthesis reads the file list ``rtl/shn_top.f`` through the slang front end
with ``SHN_ASAP7`` and ``SYNTHESIS`` defined. Under ``SHN_ASAP7`` the RAM
wrappers place every array over 4,096 bits in ``fakeram7_*`` (one port) or
``fakeregfile_*`` (one read, one write) macros. Their LEF and Liberty files are
listed from the platform folder. The flow runs with ``SYNTH_ARGS = -noabc
-noshare`` and with no adder map file.

Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``). Modules above the
platform's minimum keep size of 1,000 NAND2 equivalents keep their
boundaries, and ABC maps each of them alone. Flat synthesis of the full-size
design handed about 520,000 generic gates to ABC in one piece and had not
finished after more than two hours. The ``-noshare`` argument skips Yosys's
SAT-based resource sharing in the flattening pass, where it ran for more than
25 minutes on the flat design. The flow's first, per-module coarse pass still
shares resources, and it finishes in minutes.

The flow's synthesis script runs through ``syn/synth.tcl``, which replaces
only the mapping script of the flow's ``abc`` call with
``syn/abc_map.script``. That script maps for delay and then buffers and sizes
as the flow's scripts do, but it skips ABC's choice computation (``dch``). On
the data buffer alone (296,000 AND nodes) ``dch`` ran for more than ten
minutes without finishing, where mapping without it took about three.

Timing is checked at two corners. WC uses the slow (SS) libraries and BC the
fast (FF) ones, with the macro libraries at both. Setup is reported at WC and
hold at BC after synthesis. After routing, both checks are reported at both
corners.

.. list-table:: Timing constraints
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,778 ps (360 MHz)
   * - Port clock ``clk_ports``, virtual
     - 2,778 ps, source latency ``SHN_CLOCK_LATENCY``
   * - Ideal latency of ``clk`` before its clock tree
     - ``SHN_CLOCK_LATENCY``
   * - Input delay, maximum
     - 833 ps (30% of the period) from ``clk_ports``, every input but ``clk``
   * - Input delay, minimum
     - 139 ps (5% of the period) from ``clk_ports``
   * - Output delay, maximum
     - 833 ps (30% of the period) to ``clk_ports``, every output
   * - Output delay, minimum
     - 139 ps (5% of the period) to ``clk_ports``

There is no timing exception. The reset ``rst_n`` is timed as an ordinary
synchronous input.

Port clock latency
------------------

Every port delay counts from the virtual clock ``clk_ports``, whose source
latency is the clock tree insertion delay of the design being laid out.
Inside the block an input of a unit is launched by a register of another
unit on the same clock tree, and an output is captured by one. The port
clock puts the launch and capture edges of a port path where such a
register's edges are, so a port path is timed like a path between two
registers on one tree. The 30% and 5% budgets of the logic outside are
unchanged.

The latency is not an easing. It moves the port clock's edges later, which
gives an input's hold check and an output's setup check the latency, and
takes it from an input's setup check and an output's hold check. With no
latency, an input's data started at the clock port's edge while its
register's clock came through four or five buffer levels, as if the
register that launched it had no clock tree at all.

Before the clock tree is built, ``clk`` carries the same latency as ideal
latency, so placement and the timing of ``make synth`` see every path as
they would with no latency. The ideal latency is dropped once the clock is
propagated after clock tree synthesis.

The latency must not exceed the clock latency of the earliest register or
macro of the unit's own routed tree, at the corner being checked. One value
serves both corners, so it is bounded by the earliest register at BC, where
the tree is fastest. Each unit's value is set in the Makefile as
``PNR_LATENCY_``\ *unit* and reaches the constraint file as
``SHN_CLOCK_LATENCY``. A unit without a value, and ``make synth``, run with
no latency.

Two targets measure a unit's tree before it is routed, and print the
earliest and latest register's clock latency at WC and BC.

- ``make pnr_latency PNR_UNIT=...`` places the unit and builds its clock
  tree with no latency and no hold repair, in a flow variant of its own
  (*unit*\ ``_latency``). It estimates the wires from the placement.
- ``make pnr_route_latency PNR_UNIT=...`` runs the unit's own flow to its
  global route, with its latency, and estimates the wires from the global
  route. ``make pnr_unit`` goes on from the same global route.

The routed check of ``make pnr`` measures the routed tree again, with the
extracted wires, and fails the unit when the port clock's latency exceeds
the earliest register at either corner.

Neither estimate gives the routed tree. The placement's wires put the
earliest register later than the routed design does, and the global route's
put it earlier, by an amount that differs from unit to unit (see Port clock
and hold). Only the global route therefore gives a bound before a unit is
routed. A unit that has been routed takes its latency from its routed tree
when it is laid out again. A unit that has not takes the earliest register
of ``make pnr_route_latency`` at BC, scaled by 1.267, and rounded down to
10 ps. The factor is the smallest seen, that of ``shn_mem`` (123.0 ps
routed over 97.1 ps after global routing). The latency may then be well
below the routed tree, which the check allows, at the cost of more hold
buffers at the inputs.

The tree does not follow the latency. Before the tree is built, ``clk`` and
the port clock carry the same latency, so placement sees the same paths. The
trees of ``shn_mem`` with 180 ps and with 120 ps had 350 and 349 buffers,
and their global routes put the earliest register at BC at 97.1 ps and
97.2 ps.

Unit layouts
============

The block is laid out unit by unit, because even at the reduced sizes it is
too large to route on one machine (see Cells by unit). The detailed router
takes 4 GB to 14 GB of memory on a unit, and its memory follows the die and
the routing more than the cell count (see Ingress and snoop unit
floorplans). Every unit
is laid out with the same configuration and constraint file as the block.
``PNR_UNIT`` selects the design. A unit whose ports are interfaces is laid
out through a flat-port wrapper in ``syn/`` (``shn_sf_flat`` for
``shn_sf``), which instantiates the interfaces and the unit and connects
each modport signal to a port of its own. ``shn_csr`` has flat ports and is
laid out as it is. The wrappers take the top-level parameter names, so
``PNR_PARAMS`` sets every unit, and a unit ignores the names it does not
have. ``PNR_PARAMS_``\ *unit* gives one unit other sizes (see Sizes). The
data buffer has one line per tracker, in the wrapper and in the block.

``shn_trk`` and ``shn_sf`` are not laid out whole (see Tracker and filter
modules). ``make pnr`` lays out each module that synthesis keeps under them
instead, listed in ``PNR_TRK_MODULES`` and ``PNR_SF_MODULES``, with the same
sizes, configuration and constraint file. ``shn_trk_out`` and
``shn_trk_stash`` have interface ports and are laid out through flat-port
wrappers. ``shn_sf_decide``, ``shn_sf_match``, ``shn_sf_maint_pick`` and
``shn_sf_row_dec`` have no clock, so each wrapper registers every input and
every output of the module, and adds a clock port. Their registers stand for
the registers of the filter around them, and their cells are counted in the
layout.

The flow's macro placer places the RAM macros of a unit, unless the unit has
a placement script ``syn/``\ *unit*\ ``_macros.tcl``, which the
configuration passes to the flow as ``MACRO_PLACEMENT_TCL``. Only
``shn_rx`` has one (see Unit layout results).

The constraint file gives a unit's ports the same budgets as the block's
ports, 30% of the period outside the unit on each side. Paths inside a unit
are timed in full. A path that leaves one unit and ends in another is timed
only in parts, each part against 70% of the period, and the two parts
together may exceed the period. The block's paths between units are
therefore checked only by the timing of the whole netlist in ``make synth``,
before placement.

Sizes
=====

.. list-table:: Top-level sizes per target
   :header-rows: 1

   * - Parameter
     - ``make synth``
     - ``make pnr``, layouts
     - ``make pnr``, gate-level tests
   * - ``SETS``
     - 2,048
     - 64
     - 16
   * - ``POOL_VECTORS``
     - 1,024
     - 64
     - 4
   * - ``TRACKERS``
     - 128
     - 32
     - 32
   * - ``VICTIMS``
     - 16
     - 16
     - 4
   * - ``READ_IDS``
     - 64
     - 16
     - 2
   * - ``WRITE_IDS``
     - 64
     - 16
     - 2
   * - ``STREAMS``
     - 32
     - 32
     - 2

``shn_amo`` is laid out at 128 trackers (``PNR_PARAMS_shn_amo``), because
its two RAMs are mapped to flops at 32 trackers and to macros at 128, where
the unit has 60% fewer cells. ``shn_snp`` is set to the gate-test sizes
(``PNR_PARAMS_shn_snp``), its smallest.

The gate-test sizes are the smallest that the specification supports
(``doc/interface.rst``, Sizes), where the block refuses to elaborate below
them. One read ID and one write ID would elaborate, but are outside that
range.

Cells by unit
=============

``make synth`` and ``make pnr`` print the cells of their netlist by unit,
summed from the flow's ``synth_stat`` report by ``syn/unit_cells.py``. Each
module that synthesis kept is counted with the unit instance above it, so a
unit's count includes its RAM wrappers and other kept modules. Macros are
counted as cells and also on their own. The area is the cells' area from the
Liberty files, macros included. ``shn_mem`` is too small to be kept, so its
own logic is counted with the top level and its kept modules under
``shn_top.u_mem``.

The first table was printed by ``make synth`` at the package sizes, on the
RTL of release 1.0 and on commit e014adc, which adds cache stashing. Most of
the growth is in the trackers' stash state and offer stage.

.. list-table:: Cells by unit at full size (``make synth``)
   :header-rows: 1

   * - Unit
     - Cells, release 1.0
     - Cells, with stashing
     - Macros
     - Area with stashing (um2)
   * - ``shn_trk``
     - 274,517
     - 317,012
     - 1
     - 37,232
   * - ``shn_sf``
     - 206,090
     - 207,856
     - 40
     - 134,578
   * - ``shn_snp``
     - 85,006
     - 85,420
     - 4
     - 11,384
   * - ``shn_mem`` (kept modules)
     - 75,078
     - 75,078
     - 7
     - 10,721
   * - ``shn_dbuf``
     - 48,125
     - 48,133
     - 10
     - 8,258
   * - ``shn_rx``
     - 44,167
     - 46,961
     - 7
     - 6,883
   * - ``shn_amo``
     - 20,339
     - 20,339
     - 3
     - 3,217
   * - ``shn_io``
     - 18,714
     - 18,714
     - 0
     - 2,468
   * - ``shn_rty``
     - 9,717
     - 9,699
     - 0
     - 1,106
   * - ``shn_csr``
     - 9,085
     - 10,304
     - 0
     - 1,232
   * - ``shn_err_collect``
     - 4,139
     - 4,365
     - 0
     - 436
   * - ``shn_fmp``
     - 2,463
     - 2,463
     - 16
     - 4,691
   * - ``shn_top``, own logic
     - 79
     - 79
     - 0
     - 10
   * - Total
     - 797,519
     - 846,423
     - 88
     - 222,215

The area in this table sums the Liberty areas of the cells. The result line of
``make synth`` (219,035 um2) takes each instance's placement footprint, so
the two differ slightly. The second table was printed by ``make pnr``
(``pnr_netlist``) at the gate-test sizes, on commit 518d6e4, whose filter
banks were one-port RAMs.

.. list-table:: Cells by unit at the gate-test sizes (``make pnr``)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
   * - ``shn_sf``
     - 219,878
     - 180
     - 39,884
   * - ``shn_trk``
     - 108,906
     - 0
     - 13,077
   * - ``shn_snp``
     - 51,045
     - 0
     - 6,455
   * - ``shn_amo``
     - 50,931
     - 0
     - 6,601
   * - ``shn_rx``
     - 44,179
     - 7
     - 6,502
   * - ``shn_dbuf``
     - 36,067
     - 14
     - 5,335
   * - ``shn_mem`` (kept modules)
     - 29,761
     - 0
     - 4,012
   * - ``shn_rty``
     - 9,717
     - 0
     - 1,108
   * - ``shn_csr``
     - 9,085
     - 0
     - 1,088
   * - ``shn_err_collect``
     - 4,139
     - 0
     - 414
   * - ``shn_io``
     - 2,986
     - 0
     - 392
   * - ``shn_fmp``
     - 1,339
     - 0
     - 175
   * - ``shn_top``, own logic
     - 78
     - 0
     - 10
   * - Total
     - 568,111
     - 201
     - 85,054

At the gate-test sizes the block keeps 71% of the cells that the same RTL has
at full size (797,519 in ``make synth`` on commit 351ba9c), so most of its
logic does not scale with the parameters. The filter's ways, bank write
registers and SECDED logic are the same at 16 sets as at 2,048. Each filter
bank holds 4 rows of 1,256 bits, which is over the 4,096-bit limit, so each
bank is tiled into 28 ``fakeregfile_32x46`` macros of 32 rows of which 4 are
used. The results below were taken while the banks were one-port RAMs in
``fakeram7_64x28`` macros of 64 rows. The atomic unit's
two RAMs are below the limit at 32 trackers and are mapped to flops, which
gives it more cells than at full size (20,339).

Results
=======

The full-size figures below were printed by ``make synth`` on commit
a2efee3, which has cache stashing and the refusal order of the set
reservation (release 1.0 itself gave 797,519 cells, 219,035 um2 and 74.0 ps
of setup slack, commit e014adc, the first with stashing, 846,423 cells and
124.8 ps, and commit 53dc181 848,225 cells and 124.8 ps), and the gate-test
figures by ``make pnr_netlist`` (see
Gate-level tests). The layout figures are in Unit layout results. The
synthesis and layout figures in this document were measured while each
filter bank was a one-port RAM (``shn_ram_1p``) with a two-entry write
queue, except the later layouts of ``shn_csr`` and ``shn_trk_out``. The
README (Measured results) gives the later ``make synth`` run of commit
6b02005 and ``make pnr_netlist`` run of commit 543454e, whose banks are
one-read one-write arrays.

.. list-table:: Results
   :header-rows: 1

   * - Figure
     - Target
     - Target value
     - Measured
   * - Cells, full size, macros included
     - ``make synth``
     - none
     - 858,354
   * - Area, full size, macros included
     - ``make synth``
     - none
     - 225,805.7 um2
   * - Worst setup slack at WC, full size
     - ``make synth``
     - 0 ps or more
     - 120.8 ps
   * - Worst hold slack at BC, full size
     - ``make synth``
     - 0 ps or more
     - -2.0 ps (missed)
   * - Cells at the gate-test sizes, macros included (commit 518d6e4)
     - ``make pnr`` (``pnr_netlist``)
     - none
     - 568,111
   * - Control outputs known after reset, netlist at the gate-test sizes
     - ``make pnr`` (``pnr_netlist``)
     - all
     - all, in each of 64 cycles
   * - Line test on the netlist at the gate-test sizes
     - ``make pnr`` (``pnr_netlist``)
     - pass
     - pass

The netlist is timed before placement, so no net between modules or into a
macro is buffered. The RAMs take 88 macros. The worst setup endpoints are the
trackers' data-done flags (74.0 ps), on a path from the ingress unit through
the snoop collection, the data buffer's ready and the tracker's output
scheduler. The hold miss is the snoop queue's
target RAM, whose write data comes straight from a flop, which the layout
flow's hold repair pads. Before the wrappers counted the placement halo, the
filter banks were tiled into 1,312 macros of ``fakeram7_64x28``, one address
net drove 328 of them, and the worst setup slack was -19,630 ps.

The data buffer took 228,815 cells while each line's byte masks were flops
with three write ports and three read multiplexers, and 48,125 now that the
masks sit in the RAM rows beside the data (the 288-bit rows already padded
the macros to 320 bits). The hazard CAM loads entries and way records under
decoded per-entry enables, and the tracker reads the line of a memory write
from a RAM copy written at admission in place of a 128-way select.

Setup paths
-----------

The first full-size netlist missed the clock by 2,416 ps. Its failing paths
started at a tracker's state, ran through a 128-way pick and the unit it
selected in the same cycle, and on through admission and the filter into
the pool. They were changed in the RTL as follows.

* Loops that accumulate into one variable (the one-hot encoders, the CAM's
  predecessor, hand-off and busy-way logic, the lowest free tracker) were
  mapped as chains of up to 128 gates. Each is now a set of OR reductions.
  The round-robin arbiter keeps its pointer as a registered mask and finds
  the first requester with a parallel-prefix OR. The encoder
  (``shn_onehot_enc``), the lowest-set-bit pick (``shn_first_set``) and the
  adder tree (``shn_tree_sum``) are common modules.
* The end selection of the trackers is registered, so a tracker ends one
  cycle after it is picked and every consumer of the end sees a flop.
* The admission counts are a sum registered one cycle earlier plus that
  cycle's registered change, the four outcomes of a fresh request and a
  grant are formed before the two decisions pick one, and the occupancy
  module takes its free count from admission. The ended tracker's agent and
  partition are registered before admission counts the end, so the
  128-way select of the end is off the admission logic.
* The filter takes the lookup into an input register, chooses the HP3 way
  on the row as read with HP4's update applied as way masks, decides an
  entry's presence from the opcode, and compares the pool's read and write
  indices a cycle after the access.
* The DAT_IN output stage, the snoop collection and the memory read side
  keep their own state off the data buffer's late ready.
* The tracker keeps the data buffer's ready off its wide logic too. The
  stray check of a write beat compares the source with every tracker's agent
  before one tracker is selected, because the stray flag feeds the buffer's
  arbitration and returns as its ready. An accepted write beat is registered
  before it reaches the entries, and each entry counts the registered beat as
  seen, so no decision waits a cycle longer. The DAT_OUT scheduler takes a
  line into a one-line slot whenever that slot is empty, so its arbiter
  advances on registered state. An idle port loads the line straight into
  the job register, and the ready only chooses between the job and the slot.
* The tracker error events select the addressed entry's window with the
  event's tracker number, where they collected a flag from all 128 entries.
  A stray write beat is the write data error itself, because the data buffer
  takes and drops every stray beat.
* The data buffer registers a full-beat write before its SECDED encoder, so
  the DAT_IN routing decision ends at a flop. A read of the line in that
  stage takes the stage's data, so the stage adds no read latency.

An ABC script with ``balance`` added was also tried on the first netlist.
It gave -2,480 ps, so the chains came from the RTL and not from the
mapping, and the script was left as it was.

A later round changed four families that still missed, without a change of
the filter pipeline's cycle behaviour.

* The transition table builds the new entry of a full-map hit apart from
  the entries of the other modes and takes one by the mode read, so the pool
  vector reaches only that last select. Its two pointers and its test for a
  third sharer are prefix ORs, where a population count and two priority
  loops had been mapped as chains. A Yosys SAT miter of the old and new
  table found no input on which any output differs.
* The pool forms its next free count and partition counts for each outcome
  and takes the late release and grant only to choose one.
* The memory write engine holds a second AW in a spare register, so a write
  is accepted without waiting on AWREADY, and its W order queue keeps
  pointers but no count. The queue holds at most one entry per write ID,
  which an assertion checks.
* The atomic unit registers the atomic it takes before it asks the data
  buffer for the beat, so the tracker's pick no longer waits on the
  buffer's read grant. An atomic takes one cycle more.

The table gives the worst slack of each family, at WC before placement, in
the first netlist and in the netlist of this release. In the latter every
endpoint meets, with 74.0 ps at the worst, so every family is marked met.
Both netlists had the one-port filter banks.

.. list-table:: Setup slack by path family (``make synth``, WC)
   :header-rows: 1

   * - Path family
     - First netlist
     - Current
   * - Tracker end, hazard CAM and admission into the pool bypass and pool
       RAM read address
     - -2,416 ps
     - met
   * - Admission flags and partition occupancy
     - -1,832 ps
     - met
   * - Filter HP4 stage registers, target way and pseudo-LRU
     - -1,987 ps
     - met
   * - Hazard CAM links
     - -853 ps
     - met
   * - Ingress RAM count, snoop collection, memory read ID table
     - -811 ps to -696 ps
     - met
   * - Data buffer RAM write data, from DAT_IN through the snoop collection
       and the SECDED encoder
     - not listed
     - met
   * - ``apb_pslverr`` and ``apb_prdata`` outputs, against the 30% output
       budget (now registered, behind one wait state)
     - not listed
     - met
   * - Filter bank write queue rows of the one-port bank (now the write
       register), behind the pool read, its SECDED decode and the
       transition table in HP4
     - -624 ps
     - met
   * - Tracker error events
     - -725 ps
     - met
   * - Output arbiter mask of the DAT_OUT scheduler
     - not listed
     - met
   * - Tracker entry beat and data flags
     - -678 ps
     - met
   * - Pool free count and free list tail
     - not listed
     - met
   * - Memory write order queue
     - not listed
     - met
   * - Atomic execution arbiter mask
     - not listed
     - met

The admission path had two rounds of changes (the sums rewritten, then
pipelined), and the other families of the first netlist one round each. These
figures have not been placed, so neither the wire delay nor the layout flow's
repair is in them.

The fixes of design review rows 19 to 22 were first built in the admission
logic of one cycle, and that netlist missed the clock by 2,738 ps. Every
failing endpoint was in the admission flags and the held-tracker counts, on
paths from the registered tracker end through its 128-way select and about
4.9 ns of admission logic. The rows were then built again so that every count
and flag the decisions read is a register.

* The end of a tracker reaches admission a cycle later, from registers. The
  tracker counts as its agent's until then, so a minimum is never met late.
* The held trackers beyond a minimum are returned from the counts at the
  start of the cycle, at most two. The flags count them as free already, so
  the returns depend on no decision of the cycle.
* The decision to hold an ended tracker is formed for each of the four
  outcomes. The excess of a partition does not depend on it, because a
  tracker is held only for a partition at or below its minimum.
* Admission pauses for four cycles after a change of ``TRK_MIN`` or
  ``PART_MAP``, so no flag is formed from sums of two configurations and no
  count has to be repaired.

The tracker was synthesized alone at full size with this logic, through its
flat wrapper ``syn/shn_trk_flat.sv`` and the project's configuration and
constraints (the flow's ``synth`` step with ``DESIGN_NAME=shn_trk_flat``,
timed before placement at WC). The table compares it with the admission
logic before the rows, with setup slack at WC. Paths from the wrapper's
input ports carry the constraint file's 30% input budget, which a signal
from another unit's register does not use at the top level.

.. list-table:: Tracker alone at full size, before placement
   :header-rows: 1

   * - Paths
     - Before rows 19 to 22
     - Rows 19 to 22 built
   * - Register to register, worst
     - 131 ps, tracker end to the admission slack flags
     - 660 ps, admission flag ``free_two``
   * - Input port to admission flag
     - -188 ps, from ``rty_grant_agent``
     - -87 ps, from ``rty_grant_agent``
   * - Input port to output port
     - -304 ps, ``rty_grant_agent`` to ``look_valid``
     - -185 ps, ``cfg`` to ``look_valid``
   * - Whole unit, WC setup and BC hold
     - -304 ps and 47.5 ps, 256,295 cells
     - -185 ps and 48.7 ps, 274,712 cells

The new port path runs from the configuration through the check for a
changed minimum or partition map into the request ready. At the top level the
configuration comes from the register unit's flops, without the input budget.

Run time
--------

The full-size ``make synth`` above took 28 minutes in Yosys and ABC, with
1.6 GB of memory at most, on an 8-core machine that was also running CI and
a layout. Timing the netlist took about 3 minutes more.

Unit layout results
===================

A unit's layout counts for a release when none of the files that its
netlist is built from (its own RTL files, the package and the includes) has
changed between the layout's commit and the release's commit. The layouts
below count in this way. They were run by
``make pnr_unit PNR_UNIT=... SYN_CORES=2`` on the shared 8-core machine, with
the port clock at the ``PNR_LATENCY_``\ *unit* value that each table gives. The
cells are the placed instances, with buffers, tap cells and fillers. The flow
time is the sum of the flow's step times, and the peak memory is the largest
of any step, which is the detailed router's.

The package's error count width (``ERR_HITS_W``) changed after every layout
below except those of ``shn_csr`` and ``shn_trk_out``. Only the error
collection in ``shn_csr`` reads it, so the other layouts are still counted.
``shn_csr`` was laid out again on commit ef39cee (28,155 cells, 25 minutes,
3.7 GB) and ``shn_trk_out`` on commit 6b02005 (48,334 cells, 36 minutes,
6.2 GB), both with no unrouted net and no router violation.

.. list-table:: Layouts of this release's last changes
   :header-rows: 1

   * - Unit
     - Setup WC / BC
     - Hold WC / BC
   * - ``shn_csr``
     - 284.0 / 1,018.1 ps
     - 48.2 / 54.1 ps
   * - ``shn_trk_out``
     - 401.4 / 795.3 ps
     - 58.5 / 50.0 ps

These replace the earlier rows of the two units in the tables below.
``shn_dbuf``, ``shn_snp`` and ``shn_sf_bank`` changed after their rows
below and do not count until they are laid out again.

.. list-table:: Unit layouts that count (``make pnr_unit``)
   :header-rows: 1

   * - Unit
     - Commit
     - Port latency
     - Cells
     - Unrouted nets
     - Router violations
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Flow time
     - Peak memory
   * - ``shn_csr``
     - 19f5255
     - 0 ps
     - 26,624
     - 0
     - 0
     - 267.7 / 1,000.6
     - 67.1 / 54.0
     - 64 min
     - 3.6 GB
   * - ``shn_io``
     - 19f5255
     - 0 ps
     - 14,340
     - 0
     - 0
     - 623.7 / 1,333.7
     - 34.4 / 51.6
     - 39 min
     - 5.9 GB
   * - ``shn_rty``
     - 19f5255
     - 0 ps
     - 22,691
     - 0
     - 0
     - 757.2 / 1,404.6
     - 72.3 / 51.5
     - 20 min
     - 3.3 GB
   * - ``shn_fmp``
     - e740158
     - 0 ps
     - 31,439
     - 0
     - 0
     - 471.6 / 827.4
     - 29.2 / 50.6
     - 52 min
     - 4.1 GB
   * - ``shn_amo``, 128 trackers
     - e740158
     - 0 ps
     - 54,837
     - 0
     - 0
     - 242.3 / 655.5
     - 46.9 / 9.6
     - 75 min
     - 6.6 GB
   * - ``shn_mem``
     - e740158
     - 120 ps
     - 89,520
     - 0
     - 0
     - 585.4 / 840.6
     - 78.4 / 40.6
     - 37 min
     - 11.0 GB
   * - ``shn_rx``, 60% utilization
     - f0c4ff4
     - 100 ps
     - 97,013
     - 0
     - 0
     - 531.6 / 1,234.3
     - 47.8 / 0.4
     - 91 min
     - 11.9 GB
   * - ``shn_dbuf``
     - d478298
     - 80 ps
     - 91,457
     - 0
     - 0
     - 26.3 / 593.2
     - 78.3 / 43.4
     - 85 min
     - 11.5 GB

Each of these meets every routed check. The logs of the three layouts on
commit 19f5255 were lost when the machine restarted, and their figures are
taken from the flow's printed result lines as they were copied then.
``shn_fmp`` and ``shn_amo`` ran side by side, beside testbench builds.
``shn_mem`` came out with the same figures as its layout on commit c6d6530
below, from the same netlist, and its flow time counts its steps up to the
global route, which ran beside other layouts. ``shn_rx`` is described below.
The tracker and filter modules that count are
in Tracker and filter modules.

The layouts below met every routed check too, but the package or the
unit's files have changed since their commits, so they no longer count and
must be run again before a release. Their RTL is that of commit 30b9ca7.
The commit column gives the commit that each layout ran on, which differs
from 30b9ca7 only in the port latencies and the latency targets.

.. list-table:: Unit layouts with the port clock (``make pnr_unit``)
   :header-rows: 1

   * - Unit
     - Commit
     - Port latency
     - Cells
     - Unrouted nets
     - Router violations
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Flow time
     - Peak memory
   * - ``shn_mem``
     - c6d6530
     - 120 ps
     - 89,520
     - 0
     - 0
     - 585.4 / 840.6
     - 78.4 / 40.6
     - 56 min
     - 10.5 GB
   * - ``shn_dbuf``
     - ca35b77
     - 80 ps
     - 91,025
     - 0
     - 0
     - 85.8 / 625.3
     - 76.3 / 43.1
     - 75 min
     - 11.3 GB

``shn_mem`` meets every check. Its routed tree reaches the earliest register
after 211.7 ps at WC and 124.0 ps at BC, both later than the 120 ps port
clock. The hold repair after its clock tree found 1,393 endpoints short of
hold and fixed them with 1,545 buffers, within the flow's own buffer limit.
The detailed router took 40.7 minutes and 10.5 GB.

``shn_dbuf`` meets every check. Its routed tree reaches the earliest
register after 190.2 ps at WC and 120.0 ps at BC, against its 80 ps port
clock. Its hold repair after the clock tree fixed 754 endpoints with 519
buffers. The detailed router took 59.0 minutes and 11.3 GB. Its worst setup
path at WC, with 85.8 ps of slack, runs from ``datin_flit`` to
``out_rd_ready`` through logic alone, so the port latency has no effect on
it.

``shn_dbuf`` was run again on commit d478298 to its global route
(``make pnr_route_latency``), with its 80 ps port clock and no overflow. Its
netlist has 36,414 cells after synthesis. Its hold repair after the clock
tree fixed 819 endpoints with 659 buffers. After global routing it has
3.6 ps of setup slack, on a path from ``fill_line`` to ``fill_ready``
through logic alone, so the routed wires may leave it short of setup. The
global route puts the earliest register at 109.5 ps at WC and 60.0 ps at
BC, below the 80 ps port clock. The rule for a unit without a routed layout
would give 70 ps (60.0 ps scaled by 1.267 is 76.0 ps), and the routed tree
of commit ca35b77 reached 120.0 ps at BC. The port clock was left at 80 ps,
and the routed check decides it. ``make pnr_unit`` then went on from that
global route, and the unit meets every check on commit d478298 (in the
table above). Its routed tree reaches the earliest register after 181.0 ps
at WC and 111.9 ps at BC, later than the 80 ps port clock, and the routed
wires left 26.3 ps of setup slack at WC. The detailed router took 68 minutes
and 11.5 GB (12.0 GB by its own count), and went from 9,200 violations
after the first pass to none.

``shn_rx`` ran on commit f0c4ff4, whose RTL is that of commit e740158, at
60% core utilization (see Ingress and snoop unit floorplans). It meets every
check. Its routed tree reaches the earliest register after 240.7 ps at WC
and 137.6 ps at BC, against its 100 ps port clock. Its hold repair after the
clock tree fixed 1,667 endpoints with 1,515 buffers. The detailed router
took 62 minutes with its pin access, and converged in six iterations, from
8,267 violations after the first pass and 450 after the second to none. Its
worst hold path at BC, with 0.4 ps of slack, ends at a beat RAM tile's input
from the read pointer. The layout ran beside other jobs that kept the
8-core machine's load between 10 and 22.

``shn_snp`` was run on commit f0c4ff4 at 60% utilization to its global
route (``make pnr_route_latency``), with no overflow. Its clock tree left
469 endpoints short of hold, fixed with 357 buffers, and after global
routing it has 1.6 ps of setup slack, on a path inside the snoop queue from
``job_valid`` to the target RAM's read data, and 42.8 ps of hold slack. Its
detailed route was not run, because it could not have finished within the
time available after ``shn_rx``'s, one router at a time. The earlier runs
of its router, at 40% utilization, are described below.

The detailed router of ``shn_snp`` was stopped by the kernel's
out-of-memory handler at 80% of its first pass, after 13 minutes, at a peak
of 13.7 GB and with 4,539 violations so far, while another job on the
machine held about 10 GB. A stopped router is not counted as an attempt. It
was started again from the same global route, ended its first pass with
8,333 violations at a peak of 13.8 GB, and stopped without a result in its
first optimization iteration, when the job that ran the flow ended.

The ``shn_mem`` layout before, on commit da879c0 with the port clock at
180 ps, was also routed with no router violation and met setup and hold at
WC and BC (hold 84.5 ps at WC and 30.9 ps at BC), but failed the check of
the port clock. That port clock had been set from ``make pnr_latency`` (194.1 ps at
BC), and the routed tree reached its earliest register at BC after 123.0 ps.
The 120 ps of the present layout is taken from that routed tree.

The five units below were laid out before the port clock was added, on the
constraint file of release 1.0, whose port delays count from the clock port
with no latency. Each of them has since been laid out again on the present
constraint file (the first table). They were printed by ``make pnr PNR_UNIT=...`` on a shared
8-core machine at the layout sizes, each with ``SYN_CORES=2`` beside another
layout, except ``shn_fmp``, which ran alone with ``SYN_CORES=3``. The RTL
column gives the commit that each layout ran on. ``shn_csr`` and ``shn_io``
ran on 280e395, whose RTL is that of release 1.0, and the ``shn_fmp``,
``shn_rty`` and ``shn_amo`` RTL of the other two commits is also that of
release 1.0. ``shn_amo`` ran at ``PNR_PARAMS_shn_amo`` (see Sizes), and its
netlist had 20,338 cells before placement. The cells are the placed
instances, with buffers, tap cells and fillers. The flow time is the sum of
the flow's step times.

.. list-table:: Unit layouts (``make pnr``)
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Unrouted nets
     - Router violations
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Flow time
     - Peak memory
   * - ``shn_csr``
     - 280e395
     - 23,900
     - 0
     - 0
     - 318.2 / 995.5
     - 49.2 / 46.2
     - 29 min
     - 3.4 GB
   * - ``shn_io``
     - 280e395
     - 14,340
     - 0
     - 0
     - 623.7 / 1,333.7
     - 34.4 / 51.6
     - 23 min
     - 5.9 GB
   * - ``shn_rty``
     - 19e7fe4
     - 22,796
     - 0
     - 0
     - 687.9 / 1,310.9
     - 86.3 / 51.5
     - 36 min
     - 3.2 GB
   * - ``shn_fmp``
     - b38b230
     - 31,409
     - 0
     - 0
     - 477.4 / 833.0
     - 21.9 / 49.6
     - 61 min
     - 4.3 GB
   * - ``shn_amo``, 128 trackers
     - 19e7fe4
     - 54,837
     - 0
     - 0
     - 242.3 / 655.5
     - 46.9 / 9.6
     - 70 min
     - 6.7 GB

Each of these meets every check. A first layout of ``shn_csr``, before
its read data and error were registered, missed setup at WC by 274.6 ps on
``apb_paddr`` through the register decode to ``apb_pslverr`` in one cycle.

Port clock and hold
-------------------

On the constraint file of release 1.0, ``shn_mem`` failed in clock tree
synthesis (commit 19e7fe4). After the clock tree was built, 3,926 endpoints
fed from input ports missed hold by up to 214.2 ps, and the hold repair
reached the flow's buffer limit after 7,227 buffers and stopped the flow.
An input's 139 ps minimum delay counted from the clock port, while the
unit's tree delays the clock at its registers by 194 ps to 248 ps at BC.
The port clock (see Port clock latency) removes that mismatch.

The table gives the earliest register of each unit's tree at BC, as each
target measured it (see Port clock latency). ``make pnr_latency`` ran on
commit da879c0 for ``shn_mem`` and ``shn_dbuf``, and on c6d6530 for
``shn_snp``. ``make pnr_route_latency`` and the routed check ran in the
layouts of the unit layout tables, on the commits given there, except the
first figure of ``shn_rx``, which ``make pnr_route_latency`` measured on
commit 9ae94e6 with no port latency. For ``shn_mem`` the figures of the
layout at 180 ps come first.

.. list-table:: Earliest register at BC (ps)
   :header-rows: 1

   * - Unit
     - ``make pnr_latency``
     - ``make pnr_route_latency``
     - Routed, ``make pnr_unit``
     - ``PNR_LATENCY_``\ *unit*
   * - ``shn_mem``
     - 194.1
     - 97.1, 97.2
     - 123.0, 124.0
     - 120
   * - ``shn_dbuf``
     - 194.3
     - 66.9, 60.0 on d478298
     - 120.0
     - 80
   * - ``shn_snp``, at ``PNR_PARAMS_shn_snp``
     - 211.9
     - 92.8, 92.9 at 60%
     - not yet routed
     - 80
   * - ``shn_rx``
     - not measured
     - 119.5, 119.5, 111.8 at 60%
     - 137.6
     - 100

The earliest clock pins are the RAM macros' clock pins, the latest are
flops. The placement's wires put the earliest register of ``shn_mem`` and
``shn_dbuf`` at the same 194 ps, and their routed trees put it at 124.0 ps
and 120.0 ps, but the global route put that of ``shn_dbuf`` 30 ps earlier.
The routed tree came out 1.27 times the global route's figure for
``shn_mem`` and 1.79 times for ``shn_dbuf``.

With the port clock at 180 ps, the hold repair of ``shn_mem`` after its
clock tree found 214 endpoints short of hold and fixed them with 238
buffers, and at 120 ps 1,393 endpoints with 1,545 buffers, each within the
flow's own buffer limit. A lower port clock moves an input's data earlier,
so more inputs need padding. ``shn_dbuf`` and ``shn_snp`` had no endpoint
short of hold after their clock trees at 180 ps and 200 ps. At 80 ps and
110 ps they had 754 and 573, fixed with 519 and 456 buffers. On the
constraint file of release 1.0, ``shn_snp`` had left 2,563 endpoints short
of hold after its tree.

Layouts to the global route
---------------------------

The layouts below ran with ``SYN_CORES=2`` on the shared 8-core machine,
while other jobs used up to 15 GB of its 23 GB. ``shn_mem`` and
``shn_dbuf`` ran on commit da879c0, ``shn_rx`` on 898c7d7, which changes
only the ingress unit's macro placement, and ``shn_snp`` on 7bda63a, which
sets only its port latency. Their RTL and port latencies are older than
those of the unit layout tables above. The slacks after global
routing are the worst over both corners, with the parasitics that the
global router estimates, from the flow's ``5_global_route`` report.

.. list-table:: Earlier layouts, state after global routing (``make pnr_unit``)
   :header-rows: 1

   * - Unit
     - Commit
     - Port latency
     - Hold endpoints and buffers after the clock tree
     - Instances
     - Global route overflow
     - Setup / hold after global routing (ps)
     - Flow time and peak memory to global routing
   * - ``shn_mem``
     - da879c0
     - 180 ps
     - 214, 238 buffers
     - 36,358
     - 0
     - 553.6 / 39.9
     - 38 min, 1.2 GB
   * - ``shn_dbuf``
     - da879c0
     - 180 ps
     - none
     - 38,189
     - 0
     - 70.4 / 44.6
     - 41 min, 1.1 GB
   * - ``shn_rx``
     - 898c7d7
     - none
     - 4,387, 4,489 buffers
     - 50,739
     - 0
     - 470.7 / 0.2
     - 49 min, 1.3 GB
   * - ``shn_snp``
     - 7bda63a
     - 200 ps
     - none
     - 51,655
     - 0
     - 1.1 / 51.4
     - 26 min, 1.5 GB

None of these units has a routed result yet, so none printed the seven
``pnr result`` lines, and none is counted as meeting the routed checks. The
detailed router grew to more than 8 GB in its first pass in every unit,
while the other jobs on the machine used up to 15 GB, and the kernel's
out-of-memory handler stopped it three times.

- ``shn_dbuf``: stopped at 20% of the first pass, 21 minutes in, at
  8.2 GB, with no violation so far. It was not started again, so that
  ``shn_mem`` could route alone.
- ``shn_mem``: stopped at 60% of the first pass after 36 minutes at
  9.1 GB, with 1,885 violations so far, and again at 40% after 37 minutes
  at 8.2 GB. It was started a third time from its global route and routed
  with no violation (see Unit layout results).
- ``shn_rx``: run to its global route only, with no port latency, because
  no second router fitted in memory. Its hold repair after the clock tree
  inserted 4,489 buffers, as on commit 19e7fe4. A port latency measured on
  its own tree would remove most of them.

The worst setup paths of ``shn_dbuf`` (``datin_flit`` to
``out_rd_ready``) and ``shn_snp`` (``rspin_flit`` to ``datin_discard``)
run from an input to an output through logic alone, so they use both port
budgets and the port latency has no effect on them. The 1.1 ps of
``shn_snp`` leaves no margin for the routed wires.

Ingress and snoop unit floorplans
---------------------------------

``shn_rx`` was laid out on commit 19e7fe4 and stopped in detailed routing
after 110 minutes, with 4,284 violations left in the router's second pass
and 13.6 GB in the router. ``shn_snp`` reached 13.7 GB in its first pass.
Both had a die of about 133 um by 133 um, set by the configuration's 40%
core utilization and not by their macros.

- The die of ``shn_rx`` is set by its cells (6,888 um2 in its netlist, of
  which the seven beat RAM tiles take 577 um2). ``shn_snp`` has no macro at
  its layout sizes.
- Each ``fakeregfile_32x46`` tile of ``shn_rx`` has its 153 signal pins on
  M4 along one 16.8 um edge and blocks M1 to M4 over its outline. The flow's
  macro placer put two tiles pin edge to pin edge 4 um apart.
  ``syn/shn_rx_macros.tcl`` now places the tiles in a row along the bottom
  edge of the core, unmirrored, so that each pin edge faces a channel with
  no tile behind it. ``place_macro`` puts every tile on the M4 track grid,
  and 152 of the 154 pins of each tile lie on an M4 track.
- The router runs with two threads (``SYN_CORES=2``) and the platform's
  layer adjustment of 0.25, as in the units that routed.

The router's memory does not follow the cell count. Its size was sampled
from the process every 20 s while ``make pnr_unit`` ran. The router of
``shn_fmp``, on a die of 68.4 um by 68.4 um, grew from 0.7 GB to 2.8 GB in
the first 20% of its first pass and to 3.8 GB at 90%. That of ``shn_rx`` at
60% held 1.5 GB when the pass began and 8.6 GB at 20%, stayed there to 50%,
and reached 11.1 GB at 80% and 11.7 GB at the end of the pass, as its
violations grew. Its peak was 11.9 GB, in its second pass. The smaller die
therefore took about 1.7 GB off the 13.6 GB of the run at 40%, less than its
share of the area, and the memory is not set by the die alone.

``shn_rx`` and ``shn_snp`` are therefore laid out at 60% core utilization
and a placement density of 0.70 (``PNR_UTILIZATION_``\ *unit* and
``PNR_DENSITY_``\ *unit*). The die of ``shn_rx`` is 112.2 um square, 71% of
the area of the die at 40%, with its tiles 15.5 um apart and a channel of
about 7.4 um before each pin edge. The die of ``shn_snp`` is 108.0 um
square. Both global routes have no overflow (``shn_rx`` uses 40% of M2 and
30% of M3). The port clocks were lowered to 100 ps and 80 ps before the
layouts, because a smaller die may give a faster tree. Their global routes
put the earliest register at BC at 111.8 ps and 92.9 ps, so the port clocks
are below their trees.

``shn_rx`` then routed with no violation in six iterations and meets every
check (see Unit layout results), so the tiles' channels and the denser
placement route. Where the violations of the run on commit 19e7fe4 lay was
not checked, because its report was not kept.

Tracker and filter modules
--------------------------

``shn_trk`` and ``shn_sf`` are too large to lay out whole here. At the
layout sizes their netlists have 120,367 cells and 216,303 cells with 176
macros, from the synthesis step of their flows (``shn_trk_flat`` and
``shn_sf_flat``, run as ``make pnr_unit`` runs it, on commit e740158). The
detailed router took up to 13.8 GB on units of about 50,000 cells (see
Ingress and snoop unit floorplans), and either unit has more than twice as
many. ``make pnr`` lays out the modules that synthesis keeps under them
instead. The tables give each kept module's cells in that netlist, with the
kept modules below it.

.. list-table:: Kept modules of ``shn_trk`` at the layout sizes
   :header-rows: 1

   * - Module
     - Cells
     - Kept modules inside
     - Laid out
   * - ``shn_trk_admit``
     - 31,709
     - none
     - ``PNR_UNIT=shn_trk_admit``
   * - ``shn_trk_cam``
     - 27,588
     - none
     - ``PNR_UNIT=shn_trk_cam``
   * - ``shn_trk_seq``
     - 19,467
     - none (the 32 ``shn_trk_entry`` instances are flattened)
     - ``PNR_UNIT=shn_trk_seq``
   * - ``shn_trk_out``
     - 18,140
     - ``shn_ram_1r1w`` (8,876 cells of flops)
     - ``PNR_UNIT=shn_trk_out``
   * - ``shn_trk_stash``
     - 4,254
     - none
     - ``PNR_UNIT=shn_trk_stash``
   * - ``shn_trk``, own logic
     - 19,209
     - none (``shn_trk_occ`` and the encoders are flattened)
     - not laid out

.. list-table:: Kept modules of ``shn_sf`` at the layout sizes
   :header-rows: 1

   * - Module
     - Cells
     - Kept modules inside
     - Laid out
   * - ``shn_sf_bank``, each of 4 (one-port bank)
     - 32,064
     - ``shn_ram_1p`` (5,208 cells with 44 ``fakeram7_64x28``),
       ``shn_sf_row_enc`` (8,836)
     - ``PNR_UNIT=shn_sf_bank``
   * - ``shn_sf_row_dec``
     - 24,620
     - none
     - ``PNR_UNIT=shn_sf_row_dec``
   * - ``shn_sf_maint_pick``
     - 8,168
     - none
     - ``PNR_UNIT=shn_sf_maint_pick``
   * - ``shn_sf_match``
     - 7,286
     - 5 ``shn_plru16`` (419 each)
     - ``PNR_UNIT=shn_sf_match``
   * - ``shn_sf_count``
     - 3,883
     - none
     - ``PNR_UNIT=shn_sf_count``
   * - ``shn_sf_decide``
     - 1,700
     - none
     - ``PNR_UNIT=shn_sf_decide``
   * - ``shn_sf``, own logic
     - 42,390
     - none (``shn_sf_walk`` and ``shn_sf_init`` are flattened)
     - not laid out

The modules were laid out by ``make pnr_unit PNR_UNIT=... SYN_CORES=2``,
one detailed router at a time. ``shn_sf_decide``, ``shn_sf_count``,
``shn_trk_stash`` and ``shn_sf_maint_pick`` ran on the RTL of commit
e740158, and their files have not changed since, so their layouts count.
For these four the commit column gives the clone's commit when the detailed
route ran. The flow up to the global route ran on commit f0c4ff4 for
``shn_sf_decide`` and 2101a30 for ``shn_sf_count`` and
``shn_sf_maint_pick`` and bcdde90 for ``shn_trk_stash``, which differ only
in the layout settings of other units. ``shn_sf_match`` and
``shn_sf_row_dec`` changed after e740158 (the miss on all-poisoned ways and
the scrub of a lost XOR word), and were run again on commit d478298, the
whole flow on that commit, as was ``shn_trk_out``. The cells are the placed instances, with the
wrapper's registers, buffers, tap cells and fillers.

.. list-table:: Tracker and filter module layouts (``make pnr_unit``)
   :header-rows: 1

   * - Module
     - Commit
     - Utilization, port latency
     - Cells
     - Unrouted nets
     - Router violations
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Flow time
     - Peak memory
   * - ``shn_sf_decide``
     - bcdde90
     - 40%, 0 ps
     - 4,934
     - 0
     - 0
     - 1,604.8 / 1,813.8
     - 9.6 / 44.1
     - 8 min
     - 3.6 GB
   * - ``shn_sf_count``
     - bcdde90
     - 15%, 50 ps
     - 16,941
     - 0
     - 0
     - 1,595.5 / 1,736.4
     - 107.0 / 52.8
     - 9 min
     - 2.4 GB
   * - ``shn_trk_stash``
     - bcdde90
     - 25%, 40 ps
     - 14,449
     - 0
     - 0
     - 493.1 / 842.9
     - 101.1 / 49.4
     - 10 min
     - 3.5 GB
   * - ``shn_sf_maint_pick``
     - abb018c
     - 40%, 50 ps
     - 24,658
     - 0
     - 0
     - 1,328.0 / 1,836.3
     - 24.4 / 39.4
     - 19 min
     - 6.1 GB
   * - ``shn_sf_match``
     - d478298
     - 40%, 50 ps
     - 22,744
     - 0
     - 0
     - 311.3 / 1,682.3
     - 21.1 / 47.8
     - 25 min
     - 3.4 GB
   * - ``shn_trk_out``
     - d478298
     - 40%, 50 ps
     - 48,272
     - 0
     - 0
     - 413.9 / 801.2
     - 57.4 / 49.8
     - 30 min
     - 5.7 GB

Each of these meets every check, and each routed tree reaches its earliest
register at BC after its port clock (48.9 ps for ``shn_sf_decide``,
54.6 ps for ``shn_sf_count``, 42.9 ps for ``shn_trk_stash``, 80.9 ps for
``shn_sf_maint_pick``, 79.8 ps for ``shn_sf_match`` and 89.6 ps for
``shn_trk_out``). The router of the
smallest module took 3.6 GB, so a router's memory has a floor of several
GB whatever the size of the unit. The netlist of ``shn_sf_match`` on commit
d478298 has 8,695 cells after synthesis, its hold repair after the clock
tree fixed 364 endpoints with 364 buffers, and its global route put the
earliest register at 64.8 ps at BC. Its detailed router took 18 minutes.
``shn_trk_out`` has 18,140 cells after synthesis and had no endpoint short
of hold after its clock tree. Its global route put the earliest register at
72.9 ps at BC, and its detailed router took 21 minutes and converged from
2,936 violations after the first pass to none.

``shn_sf_count`` and ``shn_trk_stash`` have more ports than the edges of a
die at 40% can hold (2,193 and 1,708 pins), and the flow's pin placer
stopped. They are laid out at 15% and 25% (``PNR_UTILIZATION_``\ *unit*).
With no port latency, the hold repair of ``shn_sf_match`` after its clock
tree reached the flow's buffer limit, with the inputs of its wrapper's
registers short of hold by up to 40 ps, so the modules take a port clock
of 50 ps (``PNR_MODULE_LATENCY``). The global route of ``shn_trk_stash``
put its earliest register at 35.8 ps at BC, so it takes 40 ps.

``shn_sf_row_dec`` was run on commit d478298 to its global route
(``make pnr_route_latency``), with no overflow. Its netlist has 26,895 cells
after synthesis, and its hold repair after the clock tree fixed 1,222
endpoints with 3,677 buffers. After global routing it has 212.4 ps of setup
slack, and the global route puts the earliest register at 75.9 ps at BC,
above the 50 ps port clock. The flow to the global route took 15 minutes
and 1.1 GB. Its detailed router was run under a memory limit of 6 GB and
was stopped at that limit after 11 minutes, 3 minutes into its first pass
at 20%, with no violation so far. A second detailed route from the same
global route ran alone under the shared memory lock, finished its first
pass with 5,164 violations, and reached 8.8 GB in the next pass, where it
was stopped after 25 minutes to leave the machine to the CI
rehearsal. So it has no routed result yet. ``make pnr_unit`` goes on from
the same global route.

``shn_sf_bank`` was run on commit d478298 to its global route, with no
overflow. Its netlist has 32,065 cells after synthesis, with 44
``fakeram7_64x28`` macros, and its hold repair after the clock tree fixed
2,015 endpoints with 6,976 buffers. After global routing it has 267.6 ps of
setup slack, and the global route puts the earliest register at 87.5 ps at
BC, above the 50 ps port clock. The flow to the global route took 15
minutes and 1.3 GB. Its detailed route was not run, for lack of time.

These figures are from the one-port bank. Each bank is now a
``shn_ram_1r1w`` array, so that its row write never takes the read port.
The wrapper's tiling rule places a bank in 27 ``fakeregfile_32x46`` macros at
the layout sizes (16 rows of 1,222 bits) and in 72 ``fakeregfile_128x64``
macros at 2,048 sets (512 rows of 1,137 bits). The bank has not been laid
out in this form. The full-size synthesis and the gate-test netlist that
the README gives (Measured results) include it.

``shn_trk_admit``, ``shn_trk_seq`` and ``shn_trk_cam`` have no layout on
the present files. ``shn_trk_seq`` was run to its global
route on an earlier commit, which put the earliest register at 69.0 ps at
BC, above the 50 ps port clock.

The own logic of ``shn_trk`` (16% of its cells) and of ``shn_sf`` (20%) is
not laid out. It is the logic of the unit's own file and of the small
modules that synthesis flattens into it, so it exists only as part of the
whole unit, which does not fit in memory. Its paths are checked only by the
timing of the whole netlist in ``make synth``, before placement. The four
banks of the filter are one module with the same parameters, so one layout
serves all four.

Gate-level tests
================

``make pnr`` synthesizes the whole block at the gate-test sizes (see Sizes)
and simulates that netlist in Icarus Verilog with the platform's
``verilog/stdcell`` RVT models and ``empty.v``. Icarus needs about 10 kB per
cell to compile a netlist. A run on the netlist at the layout sizes (798,032
cells in an earlier design) was stopped with Icarus still elaborating at
8 GB. The gate-test sizes keep
every unit in the netlist, with fewer entries. The filter banks, the data
buffer and the ingress beat RAM stay in macros, and the smaller RAMs are
flops. Each compile and each run is limited to ``GATE_MEMORY_KB`` of
virtual memory. The RAM macros are simulated with the models in
``syn/shn_gate_rams.sv``, because the platform's own models merge a write
with the old contents. In these models every word starts unknown, a read
returns the word as it was before a write in the same cycle, and an output
holds while its port is idle. Every flop of the netlist starts unknown.

The reset check (``syn/shn_gate_reset_tb.sv``) holds reset for 8 cycles with
every valid input low and every payload input unknown. It then requires each
control output to be known in each of the 64 cycles after reset. The
control outputs are the channel valids and credit returns, the AXI4 valids
and readies, ``apb_pready``, ``apb_pslverr`` and ``irq``.

The line test (``syn/shn_gate_line_tb.sv``) runs one line through the home
and memory. It sends its requests right after reset, so they wait in the
request buffers while the home initializes.

#. CA 0 reads a fresh line with ``REQ_RD_UNIQUE``. The bench's AXI4 memory
   answers the read with a pattern of the line address, and the test checks
   both DAT_OUT beats (destination, ``txn``, state E, no error, data) and
   answers ``RSPI_COMP_ACK``.
#. CA 0 writes the line back with new data. The test checks the
   data-buffer grant, sends the two write beats and checks that one AXI4
   write of the line carries the new data with every strobe set.
#. CA 1 reads the line with ``REQ_RD_SHARED``. Memory now holds the new
   data, and the test checks that both DAT_OUT beats carry it with state E.

The test also checks the AXI4 burst fields, that exactly two reads and one
write reached memory, that no snoop was sent, that every request, RSP_IN and
DAT_IN credit was returned, and that no control output was unknown after
reset. It passes on the RTL in Verilator at the package sizes and at the
gate-test sizes, and it fails there when the memory write side flips one
data bit.

Icarus returns true from ``$isunknown`` of a concatenation even when every
bit is known, so both tests gather the control outputs into a vector first.
Before the line test did so, it reported unknown control outputs in every
cycle on the netlist, where the reset check, reading a vector, found none.

Both tests pass on the netlist. The run below was printed by
``make pnr_netlist`` with ``SYN_CORES=2`` on commit 518d6e4, whose filter
banks were one-port RAMs, on the shared 8-core machine while a full-size
synthesis, a layout and other builds ran. The whole target took 13.5
minutes.

.. list-table:: Gate-level tests (``make pnr_netlist``)
   :header-rows: 1

   * - Step
     - Time
     - Peak memory
     - Result
   * - Flow synthesis at the gate-test sizes
     - 8 min
     - 1.7 GB
     - 568,111 cells, 201 of them macros
   * - Reset check, Icarus compile
     - 78 s
     - 5.8 GB
     -
   * - Reset check, run
     - 64 s
     - 2.1 GB
     - ``PASS``, every control output known in the 64 cycles
   * - Line test, Icarus compile
     - 76 s
     - 5.8 GB
     -
   * - Line test, run
     - 100 s
     - 2.1 GB
     - ``PASS``, the line read, written back and read again in 289 cycles

Icarus prints three ``sorry`` lines for the ``ifnone`` paths in the
specify blocks of the platform's flop models. Icarus does not apply specify
delays unless you ask it to (``-gspecify``), so the tests run without delays
and the message has no effect on them.

The line test was also run once on a copy of that netlist in which
``shn_top`` drives ``axi_wdata[0]`` at 1 and leaves the memory unit's bit
open, with the benches and the RAM models unchanged. It failed with four
errors. The AXI4 write differed from the written-back line, and both
DAT_OUT beats of the second read carried bit 0 set, where the line has it
clear.

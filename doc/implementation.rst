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

   make pnr PNR_UNIT=shn_rty BUILD=/tmp/shn
   make pnr_unit PNR_UNIT=shn_rty BUILD=/tmp/shn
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
     - 60 for ``shn_rx`` and ``shn_snp``, 25 for ``shn_trk_stash``, 15 for
       ``shn_sf_count``
     - core utilization in percent of one unit's layout, 40 when unset
   * - ``PNR_DENSITY_``\ *unit*
     - 0.70 for ``shn_rx`` and ``shn_snp``
     - placement density of one unit's layout, 0.55 when unset
   * - ``PNR_HOLD_MARGIN_``\ *unit*
     - 10 for ``shn_rx``
     - hold margin in ps of the hold repair after the clock tree and the
       global route (the flow's ``HOLD_SLACK_MARGIN``), none when unset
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
``fakeregfile_*`` (one read, one write) macros. A wrapper picks the macro
shape by its footprint, the outline plus the 2 um placement halo on each side,
so that a wide array is not tiled into hundreds of small macros. The macros'
LEF and Liberty files are listed from the platform folder. The flow runs with
``SYNTH_ARGS = -noabc -noshare`` and with no adder map file.

Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``). Modules above the
platform's minimum keep size of 1,000 NAND2 equivalents keep their
boundaries, and ABC maps each of them alone, because flat synthesis hands
ABC about 520,000 generic gates in one piece and does not finish in two
hours. The ``-noshare`` argument skips Yosys's SAT-based resource sharing in
the flattening pass, which takes more than 25 minutes on the flat design.
The flow's first, per-module coarse pass still shares resources.

The flow's synthesis script runs through ``syn/synth.tcl``, which replaces
only the mapping script of the flow's ``abc`` call with
``syn/abc_map.script``. That script maps for delay and then buffers and sizes
as the flow's scripts do, but it skips ABC's choice computation (``dch``),
which does not finish in ten minutes on the data buffer alone (296,000 AND
nodes).

Timing is checked at two corners. WC uses the slow (SS) libraries and BC the
fast (FF) ones, with the macro libraries at both. After synthesis, setup is
reported at WC and hold at BC. After routing, both checks are reported at
both corners.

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
takes it from an input's setup check and an output's hold check. Without it,
an input's 139 ps minimum delay counts from the clock port, while the tree
of a large unit delays the clock at its registers by more than that at BC.
In ``shn_mem`` that leaves thousands of input endpoints short of hold after
the clock tree, more than the hold repair can fix within the flow's buffer
limit.

Before the clock tree is built, ``clk`` carries the same latency as ideal
latency, so placement and the timing of ``make synth`` see every path as
they would with no latency, and the tree that is built does not depend on
the latency. The ideal latency is dropped once the clock is propagated after
clock tree synthesis.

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

Neither estimate gives the routed tree. The placement's wires put the earliest
register later than the routed design does, and the global route's put it
earlier, by a factor that differs from unit to unit. Only the global route
therefore gives a bound before a unit is routed. A unit that has been routed
takes a latency at or below its routed tree. A unit that has not takes the
earliest register of ``make pnr_route_latency`` at BC, scaled by 1.267 and
rounded down to 10 ps. The factor is the smallest ratio of routed tree to
global route seen, that of ``shn_mem``. A latency well below the routed tree
passes the check, at the cost of more hold buffers at the inputs.

.. list-table:: Port clock latency by unit
   :header-rows: 1

   * - Units
     - Latency
     - Reason
   * - ``shn_csr``, ``shn_io``, ``shn_rty``, ``shn_fmp``, ``shn_amo``,
       ``shn_sf_decide``
     - 0 ps (no value)
     - They meet hold at both corners without a latency.
   * - ``shn_mem``
     - 120 ps
     - Just below the earliest register of its routed tree at BC.
   * - ``shn_dbuf``
     - 80 ps
     - Below the earliest register of its routed tree at BC, which the
       routed check confirms.
   * - ``shn_rx``, ``shn_snp``
     - 100 ps, 80 ps
     - About 20% below the trees of their global routes at 40% utilization,
       because a smaller die (60%, see Floorplans) can give a faster tree.
       The routed check confirms the value of ``shn_rx``.
   * - Other modules of ``shn_trk`` and ``shn_sf`` (``PNR_MODULE_LATENCY``)
     - 50 ps
     - Without a latency, the inputs of the registers of ``shn_sf_match``'s
       wrapper are short of hold by up to 40 ps after the clock tree, and the
       hold repair reaches the flow's buffer limit. 50 ps is below the
       earliest register of a small tree.
   * - ``shn_trk_stash``
     - 40 ps
     - Its global route puts the earliest register at 35.8 ps at BC, which
       the rule above scales to 40 ps.

Unit layouts
============

The block is laid out unit by unit, because even at the reduced sizes it is
too large for the detailed router to fit in the machine's memory (see Router
memory). Every unit is laid out with the same configuration and constraint
file as the block. ``PNR_UNIT`` selects the design. A unit whose ports are
interfaces is laid out through a flat-port wrapper in ``syn/``
(``shn_sf_flat`` for ``shn_sf``), which instantiates the interfaces and the
unit and connects each modport signal to a port of its own. ``shn_csr`` has
flat ports and is laid out as it is. The wrappers take the top-level
parameter names, so ``PNR_PARAMS`` sets every unit, and a unit ignores the
names it does not have. ``PNR_PARAMS_``\ *unit* gives one unit other sizes
(see Sizes). The data buffer has one line per tracker, in the wrapper and in
the block.

``shn_trk`` and ``shn_sf`` are not laid out whole. At the layout sizes their
netlists have 120,367 cells and 216,303 cells with 176 macros (the synthesis
step of ``make pnr_unit`` for ``shn_trk_flat`` and ``shn_sf_flat`` on commit
e740158), more than twice the cells of any unit that routes. ``make pnr``
lays out each module that synthesis keeps under them instead, listed in
``PNR_TRK_MODULES`` and ``PNR_SF_MODULES``, with the same sizes,
configuration and constraint file. The four filter banks are one module with
the same parameters, so one layout serves all four.

.. list-table:: Modules laid out in place of ``shn_trk`` and ``shn_sf``
   :header-rows: 1

   * - Unit
     - Modules
     - Not laid out
   * - ``shn_trk``
     - ``shn_trk_admit``, ``shn_trk_cam``, ``shn_trk_seq`` (with its 32
       ``shn_trk_entry`` instances flattened), ``shn_trk_out``,
       ``shn_trk_stash``
     - own logic, with ``shn_trk_occ`` and the encoders (19,209 cells)
   * - ``shn_sf``
     - ``shn_sf_bank``, ``shn_sf_row_dec``, ``shn_sf_maint_pick``,
       ``shn_sf_match``, ``shn_sf_count``, ``shn_sf_decide``
     - own logic, with ``shn_sf_walk`` and ``shn_sf_init`` (42,390 cells)

The own logic of each unit exists only as part of the whole unit, so it is
not laid out, and its paths are checked only by the timing of the whole
netlist in ``make synth``. Its cells are from the same synthesis step on
commit e740158.

``shn_trk_out`` and ``shn_trk_stash`` have interface ports and are laid out
through flat-port wrappers. ``shn_sf_decide``, ``shn_sf_match``,
``shn_sf_maint_pick`` and ``shn_sf_row_dec`` have no clock, so each wrapper
registers every input and every output of the module, and adds a clock port.
Their registers stand for the registers of the filter around them, and their
cells are counted in the layout.

The constraint file gives a unit's ports the same budgets as the block's
ports, 30% of the period outside the unit on each side. Paths inside a unit
are timed in full. A path that leaves one unit and ends in another is timed
only in parts, each part against 70% of the period, and the two parts
together may exceed the period. The block's paths between units are
therefore checked only by the timing of the whole netlist in ``make synth``,
before placement.

Floorplans
----------

Every unit is laid out at the configuration's 40% core utilization and the
flow's placement density of 0.55, except those below, set by
``PNR_UTILIZATION_``\ *unit* and ``PNR_DENSITY_``\ *unit*. The flow's macro
placer places the RAM macros of a unit, unless the unit has a placement
script ``syn/``\ *unit*\ ``_macros.tcl``, which the configuration passes to
the flow as ``MACRO_PLACEMENT_TCL``. Only ``shn_rx`` has one.

.. list-table:: Units with their own floorplan settings
   :header-rows: 1

   * - Unit
     - Utilization, density
     - Reason
   * - ``shn_rx``, ``shn_snp``
     - 60%, 0.70
     - At 40% their dies are about 133 um square, set by their cells, and
       their detailed routers need 13.6 GB or more (see Router memory).
   * - ``shn_sf_count``
     - 15%, 0.55
     - Its 2,193 pins do not fit on the edges of a die at 40%, where the
       flow's pin placer stops.
   * - ``shn_trk_stash``
     - 25%, 0.55
     - Its 1,708 pins do not fit on the edges of a die at 40%.

At 60% the die of ``shn_rx`` is 112.2 um square. Each of its seven
``fakeregfile_32x46`` beat RAM tiles has its 153 signal pins on M4 along one
16.8 um edge and blocks M1 to M4 over its outline. ``syn/shn_rx_macros.tcl``
places the tiles in a row along the bottom edge of the core, unmirrored and
15.5 um apart, so that each pin edge faces a channel of about 7.4 um with no
tile behind it. ``place_macro`` puts every tile on the M4 track grid, and
152 of the 154 pins of each tile lie on an M4 track. Its global route has no
overflow and uses 40% of M2 and 30% of M3.

The router runs with two threads (``SYN_CORES=2``) and the platform's
layer adjustment of 0.25.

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

Each filter bank is a ``shn_ram_1r1w`` array, so that its row write never
takes the read port. The bank's rows grow narrower as the sets grow, because
the tags shrink.

.. list-table:: Filter bank macros per size
   :header-rows: 1

   * - Sizes
     - Rows of one bank
     - Macros of one bank
   * - Full size, 2,048 sets
     - 512 of 1,137 bits
     - 72 ``fakeregfile_128x64``
   * - Layout sizes, 64 sets
     - 16 of 1,222 bits
     - 27 ``fakeregfile_32x46``
   * - Gate-test sizes, 16 sets
     - 4 of 1,256 bits
     - 28 ``fakeregfile_32x46``, 4 of their 32 rows used

Each filter bank gates its read address with its own read, so that no
lookup set bit drives the macros of every bank. Before placement no buffer
tree is built on such a net, and one net into all 288 bank macros at full
size would miss the clock by several nanoseconds.

Cells by unit
=============

``make synth`` and ``make pnr`` print the cells of their netlist by unit,
summed from the flow's ``synth_stat`` report by ``syn/unit_cells.py``. Each
module that synthesis kept is counted with the unit instance above it, so a
unit's count includes its RAM wrappers and other kept modules. Macros are
counted as cells and also on their own. The area is the cells' area from the
Liberty files, macros included, where the area line of ``make synth`` takes
each instance's placement footprint. ``shn_mem`` is too small to be kept, so
its own logic is counted with the top level and its kept modules under
``shn_top.u_mem``.

Both tables below were printed before each filter bank became a one-read
one-write array, so the filter's rows and the totals differ from the present
design. Results gives later totals, each with its commit.

.. list-table:: Cells by unit at full size (``make synth``, commit e014adc)
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
   * - ``shn_trk``
     - 317,012
     - 1
     - 37,232
   * - ``shn_sf``
     - 207,856
     - 40
     - 134,578
   * - ``shn_snp``
     - 85,420
     - 4
     - 11,384
   * - ``shn_mem`` (kept modules)
     - 75,078
     - 7
     - 10,721
   * - ``shn_dbuf``
     - 48,133
     - 10
     - 8,258
   * - ``shn_rx``
     - 46,961
     - 7
     - 6,883
   * - ``shn_amo``
     - 20,339
     - 3
     - 3,217
   * - ``shn_io``
     - 18,714
     - 0
     - 2,468
   * - ``shn_rty``
     - 9,699
     - 0
     - 1,106
   * - ``shn_csr``
     - 10,304
     - 0
     - 1,232
   * - ``shn_err_collect``
     - 4,365
     - 0
     - 436
   * - ``shn_fmp``
     - 2,463
     - 16
     - 4,691
   * - ``shn_top``, own logic
     - 79
     - 0
     - 10
   * - Total
     - 846,423
     - 88
     - 222,215

.. list-table:: Cells by unit at the gate-test sizes (``make pnr_netlist``, commit 518d6e4)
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

Most of the logic does not scale with the parameters. The filter's ways,
bank write registers and SECDED logic are the same at 16 sets as at 2,048.
The atomic unit's two RAMs are below the macro limit at 32 trackers and are
mapped to flops, which gives it more cells at the gate-test sizes than at
full size.

Timing of the RTL
=================

The netlist of ``make synth`` is timed before placement, so no net between
modules or into a macro is buffered. The RTL is built so that the long
decisions end at flops.

* Loops that accumulate into one variable (the one-hot encoders, the CAM's
  predecessor, hand-off and busy-way logic, the lowest free tracker) are
  written as OR reductions. The round-robin arbiter keeps its pointer as a
  registered mask and finds the first requester with a parallel-prefix OR.
  The encoder (``shn_onehot_enc``), the lowest-set-bit pick
  (``shn_first_set``) and the adder tree (``shn_tree_sum``) are common
  modules.
* The end selection of the trackers is registered, so a tracker ends one
  cycle after it is picked and every consumer of the end sees a flop.
* Every count and flag that admission reads is a register. An admission
  count is a sum registered one cycle earlier plus that cycle's registered
  change, and the four outcomes of a fresh request and a grant are formed
  before the two decisions pick one. The end of a tracker reaches admission
  a cycle later, from registers, and the tracker counts as its agent's until
  then, so a minimum is never met late. At most two held trackers beyond a
  minimum are returned at the start of a cycle, and the flags count them as
  free already. Admission pauses for four cycles after a change of
  ``TRK_MIN`` or ``PART_MAP``, so no flag is formed from sums of two
  configurations.
* The filter takes the lookup into an input register, chooses the HP3 way
  on the row as read with HP4's update applied as way masks, decides an
  entry's presence from the opcode, and compares the pool's read and write
  indices a cycle after the access.
* The transition table builds the new entry of a full-map hit apart from
  the entries of the other modes and takes one by the mode read, so the pool
  vector reaches only that last select. Its two pointers and its test for a
  third sharer are prefix ORs.
* The pool forms its next free count and partition counts for each outcome
  and takes the late release and grant only to choose one.
* The DAT_IN output stage, the snoop collection and the memory read side
  keep their own state off the data buffer's late ready. The stray check of
  a write beat compares the source with every tracker's agent before one
  tracker is selected. An accepted write beat is registered before it
  reaches the tracker entries. The DAT_OUT scheduler takes a line into a
  one-line slot whenever that slot is empty, so its arbiter advances on
  registered state.
* The tracker error events select the addressed entry's window with the
  event's tracker number.
* The data buffer keeps each line's byte masks in the RAM rows beside the
  data, and registers a full-beat write before its SECDED encoder, so the
  DAT_IN routing decision ends at a flop. A read of the line in that stage
  takes the stage's data, so the stage adds no read latency.
* The memory write engine holds a second AW in a spare register, so a write
  is accepted without waiting on AWREADY, and its W order queue keeps
  pointers but no count.
* The atomic unit registers the atomic it takes before it asks the data
  buffer for the beat, so the tracker's pick does not wait on the buffer's
  read grant. An atomic takes one cycle more for it.
* The register unit registers ``apb_prdata`` and ``apb_pslverr`` behind one
  wait state.

Results
=======

.. list-table:: Results
   :header-rows: 1

   * - Figure
     - Target, commit
     - Required
     - Measured
   * - Cells at full size, macros included
     - ``make synth``, 6f728fe
     - none
     - 852,515
   * - Area at full size, macros included
     - ``make synth``, 6f728fe
     - none
     - 193,527.7 um2
   * - Worst setup slack at WC, full size, before placement
     - ``make synth``, 6f728fe
     - 0 ps or more
     - 55.8 ps, on a path from the read pointer of the ingress's inbound
       beat stage through the snoop unit's response collection and the data
       buffer to the DAT_OUT credit count of ``shn_trk_out``
   * - Worst hold slack at BC, full size, before placement
     - ``make synth``, 6f728fe
     - 0 ps or more
     - -2.0 ps (missed), at the input of the snoop queue's target RAM,
       whose write data comes straight from a flop
   * - Cells at the gate-test sizes, macros included
     - ``make pnr_netlist``, 6f728fe
     - none
     - 567,339
   * - Peak memory of each Icarus compile of that netlist
     - ``make pnr_netlist``, 6f728fe
     - none
     - 5.7 GB
   * - Control outputs known after reset, netlist at the gate-test sizes
     - ``make pnr_netlist``, 6f728fe
     - all
     - all, in each of 64 cycles
   * - Line test on the netlist at the gate-test sizes
     - ``make pnr_netlist``, 6f728fe
     - pass
     - pass

The hold miss before placement is of the kind that the layout flow's hold
repair pads, but the full-size netlist is not laid out. The layout figures
are in Unit layout results.

Unit layout results
===================

A unit's layout counts while none of the files that its netlist is built
from (its own RTL files, the package and the includes) has changed since the
layout's commit. The package's error count width ``ERR_HITS_W`` changed
after most of the layouts below. Only the error collection of ``shn_csr``
reads it, so those layouts still count.

Every layout below was run by ``make pnr_unit PNR_UNIT=... SYN_CORES=2`` on
the shared 8-core machine, with the port latency and utilization that Port
clock latency and Floorplans give. Each has no unrouted net and no router
violation, and each routed tree reaches its earliest register after the port
clock at both corners. The cells are the placed instances, with buffers, tap
cells and fillers. The flow time is the sum of the flow's step times, and the
peak memory is the largest of any step, which is the detailed router's.

.. list-table:: Unit layouts that count (``make pnr_unit``)
   :header-rows: 1

   * - Unit
     - Commit
     - Port latency
     - Cells
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Flow time
     - Peak memory
   * - ``shn_io``
     - 19f5255
     - 0 ps
     - 14,340
     - 623.7 / 1,333.7
     - 34.4 / 51.6
     - 39 min
     - 5.9 GB
   * - ``shn_csr``
     - ef39cee
     - 0 ps
     - 28,155
     - 284.0 / 1,018.1
     - 48.2 / 54.1
     - 25 min
     - 3.7 GB
   * - ``shn_rty``
     - 19f5255
     - 0 ps
     - 22,691
     - 757.2 / 1,404.6
     - 72.3 / 51.5
     - 20 min
     - 3.3 GB
   * - ``shn_fmp``
     - e740158
     - 0 ps
     - 31,439
     - 471.6 / 827.4
     - 29.2 / 50.6
     - 52 min
     - 4.1 GB
   * - ``shn_amo``, 128 trackers
     - e740158
     - 0 ps
     - 54,837
     - 242.3 / 655.5
     - 46.9 / 9.6
     - 75 min
     - 6.6 GB
   * - ``shn_mem``
     - e740158
     - 120 ps
     - 89,520
     - 585.4 / 840.6
     - 78.4 / 40.6
     - 37 min
     - 11.0 GB
   * - ``shn_rx``, 60% utilization, 10 ps hold margin
     - 3c12661
     - 100 ps
     - 105,241
     - 452.1 / 1,186.5
     - 74.7 / 16.9
     - 64 min
     - 12.9 GB
   * - ``shn_dbuf``
     - 61d5438
     - 80 ps
     - 91,721
     - 88.7 / 616.5
     - 60.0 / 42.1
     - 144 min
     - 10.1 GB
   * - ``shn_snp``, 60% utilization
     - de8579e
     - 80 ps
     - 108,685
     - 13.5 / 570.1
     - 70.6 / 49.9
     - 142 min
     - 12.6 GB
   * - ``shn_trk_out``
     - 6f728fe
     - 50 ps
     - 51,811
     - 428.9 / 792.8
     - 39.6 / 50.1
     - 58 min
     - 9.0 GB
   * - ``shn_trk_stash``, 25% utilization
     - bcdde90
     - 40 ps
     - 14,449
     - 493.1 / 842.9
     - 101.1 / 49.4
     - 10 min
     - 3.5 GB
   * - ``shn_trk_cam``
     - 93a8559
     - 50 ps
     - 67,990
     - 54.7 / 566.0
     - 69.5 / 52.8
     - 65 min
     - 7.5 GB
   * - ``shn_trk_seq``
     - 93a8559
     - 50 ps
     - 47,826
     - 466.0 / 793.2
     - 36.8 / 47.3
     - 36 min
     - 6.0 GB
   * - ``shn_sf_bank``
     - 61d5438
     - 50 ps
     - 66,713
     - 292.1 / 754.5
     - 64.1 / 26.6
     - 77 min
     - 8.3 GB
   * - ``shn_sf_match``
     - d478298
     - 50 ps
     - 22,744
     - 311.3 / 1,682.3
     - 21.1 / 47.8
     - 25 min
     - 3.4 GB
   * - ``shn_sf_maint_pick``
     - abb018c
     - 50 ps
     - 24,658
     - 1,328.0 / 1,836.3
     - 24.4 / 39.4
     - 19 min
     - 6.1 GB
   * - ``shn_sf_row_dec``
     - 93a8559
     - 50 ps
     - 74,073
     - 286.4 / 1,656.7
     - 52.3 / 30.2
     - 47 min
     - 9.0 GB
   * - ``shn_sf_count``, 15% utilization
     - bcdde90
     - 50 ps
     - 16,941
     - 1,595.5 / 1,736.4
     - 107.0 / 52.8
     - 9 min
     - 2.4 GB
   * - ``shn_sf_decide``
     - bcdde90
     - 0 ps
     - 4,934
     - 1,604.8 / 1,813.8
     - 9.6 / 44.1
     - 8 min
     - 3.6 GB

The logs of the ``shn_io`` and ``shn_rty`` layouts are not kept, and their
figures are the result lines that the target printed. The flow time of
``shn_mem`` counts only its steps up to the global route. For
``shn_sf_decide``, ``shn_sf_count`` and ``shn_sf_maint_pick`` the commit is
that of the detailed route. The steps before it ran on f0c4ff4 for
``shn_sf_decide`` and on 2101a30 for the other two, whose files of these
modules are the same. The layouts of ``shn_dbuf`` and ``shn_snp`` ran beside other jobs while
the machine was swapping, which lengthens their flow times.

``shn_rx`` has the least hold slack at BC, at a beat RAM tile's input from the
write pointer. Its beat RAM takes both addresses straight from flops into
macros with a 50 ps hold time, and its layout with no hold margin (commit
2c1e434) missed hold by 0.9 ps at BC there after the detailed route, so it
is repaired with a 10 ps margin. Its earliest register at BC is at 138.7 ps,
after its 100 ps port clock. ``shn_dbuf`` has the least setup slack at WC. Its die is 122.9
um square with 14 macros, its hold repair after the clock tree fixes 1,025
endpoints with 748 buffers, and its detailed router converges from 9,646
violations after its first pass to none in five iterations, in 127 minutes.
The die of ``shn_sf_bank`` is 121.3 um square with its 27 macros, its hold
repair fixes 1,059 endpoints with 3,848 buffers, and its detailed router
converges from 4,002 violations to none in seven iterations, in 64 minutes.
``shn_snp`` runs at the gate-test sizes (see Sizes) on a 111.0 um square
die with no macro. Its hold repair fixes 684 endpoints with 362 buffers, its
detailed router converges from 6,315 violations after its first pass to
none in five iterations, in 82 minutes, and its least setup slack at WC is
on a path through the unit from ``datin_flit`` to ``datin_discard``. All
three global routes have no overflow. The earliest register of each routed
tree at BC comes after the port clock: 117.0 ps for ``shn_dbuf``, 127.7 ps
for ``shn_sf_bank`` and 129.2 ps for ``shn_snp``. ``shn_trk_out``'s earliest
register is at 88.8 ps at BC, after its 50 ps port clock, its hold repair
finds no endpoint to fix, and its global route has no overflow.

``shn_trk_cam``, ``shn_trk_seq`` and ``shn_sf_row_dec`` are laid out on dies
of 97.6 um, 79.0 um and 98.2 um square, and their global routes have no
overflow. Synthesis flattens the 32 ``shn_trk_entry`` instances of
``shn_trk_seq`` into one module. The hold repair finds no endpoint to fix in
``shn_trk_cam`` or ``shn_trk_seq``, and the least setup slack at WC of each is
on a path through the module, from ``passes`` to ``early_wake`` and from
``comp_ack_trk`` to ``ack_error``. The detailed router of ``shn_trk_cam``
reaches no violation after its seventh pass, from 5,141 after the first, in
51 minutes, while a top-level testbench verilation beside it made the
machine swap. That of ``shn_trk_seq`` does so after its seventh pass, from
5,270, in 28 minutes. The hold repair of ``shn_sf_row_dec`` after the clock
tree fixes 1,222 endpoints with 3,677 buffers, and its detailed router
reaches no violation after its fourth pass, from 5,164 after the first, in
35 minutes. The earliest register of each routed tree at BC comes after the
50 ps port clock, at 101.5 ps for ``shn_trk_cam``, 94.2 ps for
``shn_trk_seq`` and 105.2 ps for ``shn_sf_row_dec``. The synthesis step of
``shn_trk_seq`` was run alone through the flow's ``synth`` target with the
settings of ``make pnr_unit``, which went on from it.

These units and modules have no layout that counts:

- ``shn_trk_admit`` misses setup at WC. Its ``make pnr_unit`` on commit
  93a8559 was stopped in the detailed route, because the repair after the
  global route ended at -51.0 ps on a die of 101.3 um square. The registered
  decision flags ``free_one`` and ``free_two`` miss, on paths that start at
  the inputs ``agent_part`` and ``grant_agent`` after the 833 ps input delay
  and pass about 55 cells. A timing report of that global route, with the
  wires that the global router estimates, gives the cells 2,055 ps of the
  worst path and the wires 21 ps. A smaller die shortens only the wires, so
  no floorplan setting was tried, and the path needs an RTL change. Before
  placement the floorplan's repair leaves ``free_two`` at -8.1 ps.
- The own logic of ``shn_trk`` and of ``shn_sf`` is not laid out, because
  the whole units do not fit in memory (see Unit layouts).

Router memory
-------------

The detailed router grows through its first pass as violations appear, and its
memory follows the die and the routing more than the cell count. Even the
smallest modules take several GB, and ``shn_rx`` at 60% utilization takes the
most of the layouts that count. At 40% utilization the routers of ``shn_rx``
and ``shn_snp`` need 13.6 GB or more. A top-level testbench verilation peaks
near 18 GB, so on the 23 GB machine one detailed router or one verilation runs
at a time, and ``make pnr`` lays out its units one after another.

Gate-level tests
================

``make pnr`` synthesizes the whole block at the gate-test sizes (see Sizes)
and simulates that netlist in Icarus Verilog with the platform's
``verilog/stdcell`` RVT models and ``empty.v``. Icarus needs about 10 kB per
cell to compile a netlist, and a netlist at the layout sizes has about 800,000
cells (798,032 on an earlier commit), which needs more than 8 GB. The
gate-test sizes keep every unit in the netlist, with fewer entries. The filter
banks, the data buffer and the ingress beat RAM stay in macros, and the
smaller RAMs are flops. Each compile and each run is limited to
``GATE_MEMORY_KB`` of virtual memory. The RAM macros are simulated with the
models in ``syn/shn_gate_rams.sv``, because the platform's own models merge a
write with the old contents. In these models every word starts unknown, a read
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

Icarus prints three ``sorry`` lines for the ``ifnone`` paths in the
specify blocks of the platform's flop models. Icarus does not apply specify
delays unless you ask it to (``-gspecify``), so the tests run without delays
and the message has no effect on them.

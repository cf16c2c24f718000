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

``make synth`` synthesizes ``shn_top`` at the package sizes, then times the
netlist at both corners and prints four result lines:

.. code-block:: text

   synth result: cells ...
   synth result: area ... um2
   synth result: setup WC ... ps
   synth result: hold BC ... ps

``make pnr`` runs the flow to the final, routed design at reduced sizes,
checks the routed design from the flow's reports and runs the gate-level reset
check. It prints seven ``pnr result`` lines and ends with the ``PASS`` line of
the reset check. It is not part of CI.

Each target fails when the flow fails, when a report line it reads is missing,
when a slack cannot be parsed, or when a routed check is not met. The flow
variant folder is ``full`` for ``make synth`` and ``reduced`` for ``make pnr``,
so the two targets never share a netlist.

.. list-table:: Make variables
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PNR_PARAMS``
     - see the sizes table
     - top-level parameters for ``make pnr``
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
   * - Input delay, maximum
     - 833 ps (30% of the period), every input but ``clk``
   * - Input delay, minimum
     - 139 ps (5% of the period)
   * - Output delay, maximum
     - 833 ps (30% of the period), every output
   * - Output delay, minimum
     - 139 ps (5% of the period)

There is no timing exception. The reset ``rst_n`` is timed as an ordinary
synchronous input.

Sizes
=====

.. list-table:: Top-level sizes per target
   :header-rows: 1

   * - Parameter
     - ``make synth``
     - ``make pnr``
   * - ``SETS``
     - 2,048
     - 64
   * - ``POOL_VECTORS``
     - 1,024
     - 64
   * - ``TRACKERS``
     - 128
     - 32
   * - ``VICTIMS``
     - 16
     - 16
   * - ``READ_IDS``
     - 64
     - 16
   * - ``WRITE_IDS``
     - 64
     - 16
   * - ``STREAMS``
     - 32
     - 32

Results
=======

The full-size figures below were printed by ``make synth`` on the current
design. ``make pnr`` has not been run.

.. list-table:: Results
   :header-rows: 1

   * - Figure
     - Target
     - Target value
     - Measured
   * - Cells, full size, macros included
     - ``make synth``
     - none
     - 997,729
   * - Area, full size, macros included
     - ``make synth``
     - none
     - 239,468 um2
   * - Worst setup slack at WC, full size
     - ``make synth``
     - 0 ps or more
     - -1,836 ps (missed)
   * - Worst hold slack at BC, full size
     - ``make synth``
     - 0 ps or more
     - -2.0 ps (missed)
   * - Unrouted nets and router violations
     - ``make pnr``
     - 0
     - not run
   * - Worst setup and hold slack at WC and BC
     - ``make pnr``
     - 0 ps or more
     - not run
   * - Control outputs known after reset
     - ``make pnr``
     - all
     - not run

The netlist is timed before placement, so no net between modules or into a
macro is buffered. The RAMs take 87 macros: 40 of ``fakeram7_256x256`` for
the filter banks, 34 of ``fakeregfile_128x64`` and 13 of
``fakeregfile_32x46``. Before the wrappers counted the placement halo, the
filter banks were tiled into 1,312 macros of ``fakeram7_64x28``, one address
net drove 328 of them, and the worst setup slack was -19,630 ps. The hold miss
is the operand RAM of the atomic unit, written straight from a flop, which the
layout flow's hold repair would pad.

The worst setup paths of the current netlist run from a tracker's state
through the end arbitration, hazard CAM and admission into the admission
flags (-1,836 ps) and the partition occupancy counts (-1,832 ps).

On the netlist before the filter was pipelined, the same admission path ran
on through the filter's HP3 tag compare, pseudo-LRU walk and victim choice
into the pool's same-index bypass (-2,416 ps) and the pool RAM read address
(-2,237 ps). The filter now takes the lookup into an input register, chooses
the HP3 way from the row as read with HP4's update applied as way masks, and
compares the pool's read and write indices a cycle after the access. The
worst endpoints of the filter and the pool are listed below.

.. list-table:: Filter and pool endpoints after pipelining (``make synth``, WC)
   :header-rows: 1

   * - Endpoint
     - Worst slack
     - Cause
   * - Victim mark of the input register
     - -133 ps
     - the tracker's lookup line arrives late
   * - Bank write queue rows
     - -122 ps
     - pool read, SECDED decode and the transition table in HP4
   * - Pool free count
     - -74 ps
     - the same HP4 path into the vector release
   * - Valid bit of the input register
     - -73 ps
     - the tracker's lookup valid arrives late
   * - Pool free list tail
     - -14 ps
     - the same HP4 path into the vector release
   * - Pool read address and indices, HP3 and HP4 stage registers, bank RAM
       addresses
     - +16 ps or more
     - met

The table lists the worst path of each failing family, timed to flop data
pins and macro inputs at WC on the netlist before the filter input hold was
narrowed and the admission sums were rewritten.

.. list-table:: Failing path families after synthesis
   :header-rows: 1

   * - Path
     - Worst slack
     - Cause
   * - Tracker end arbitration, hazard CAM and admission, into the admission
       flags (``shn_trk_admit``)
     - -7,301 ps
     - what the next cycle owes was summed over 20 agents and four
       partitions in series, from this cycle's admissions
   * - The same admission, into the pool's same-index bypass
     - -2,439 ps
     - the admission path
   * - The same admission, into the pool RAM read address
     - -2,260 ps
     - the admission path
   * - Tracker entries through the 128-way output and end arbiters into the
       CAM links, snoop collection, ingress RAM count, data-buffer mask and
       filter bank write queue
     - -390 ps to -855 ps
     - a tracker's state feeds a 128-way pick and the unit it selects in the
       same cycle
   * - Pool vector read to the HP3 and HP4 rows
     - -35 ps
     - pool RAM read, SECDED decode and the transition table in one cycle
   * - Retry FIFOs
     - +1,207 ps
     - met

The admission sums were then rewritten, so that this cycle's admission,
grant and release only adjust shortfalls summed from registered counts. In a
standalone Yosys and OpenSTA run at the slow corner, with every input arriving
at the clock edge, the module's worst path fell from 8,441 ps to 3,231 ps. In
the current netlist the admission flags are again the worst endpoints
(-1,836 ps), because the filter paths that were worse have been pipelined.

The DAT_IN buffer, the snoop collection and the memory read side were later
changed so that their own state no longer waits on the data buffer's ready,
which arrives late through the atomic unit's read and the merge arbitration.
The DAT_IN output stage has three entries and reads ahead without this
cycle's pop, victim beats are recorded from the write-back buffer's ready
alone, tracker beats are recorded a cycle late, and a two-entry buffer takes
R beats ahead of the fill port. The table gives the worst slack of each
family before and after that change, timed at WC before placement on the
full-size netlists of ``make synth``. The after column was read from that
netlist with OpenSTA queries per family, and the run's worst slack stayed at
-2,416 ps on the tracker and pool path above. The endpoints that remain
negative take the data buffer's ready itself one or two gates before the
flop, so they follow that path.

.. list-table:: Endpoints off the data buffer's ready
   :header-rows: 1

   * - Endpoints
     - Before
     - After
   * - ``u_rx/ram_count``
     - -811 ps
     - +1,649 ps
   * - ``u_rx``, worst (DAT_IN output stage count)
     - -811 ps
     - -542 ps
   * - ``u_snp/u_collect`` victim beat and kept-dirty flags
     - -734 ps
     - +553 ps
   * - ``u_snp/u_collect`` tracker beat flags
     - -696 ps
     - +2,225 ps
   * - ``u_snp``, worst (unmatched beat event)
     - -734 ps
     - -386 ps
   * - ``u_mem.u_rd`` ID table, ID line RAM and live flags
     - -738 ps
     - +673 ps
   * - ``u_mem.u_rd``, worst (R buffer valid after a fill)
     - -738 ps
     - -455 ps
   * - ``u_dbuf/mask``
     - -411 ps
     - -387 ps
   * - ``u_io/err_events``
     - -425 ps
     - -313 ps

The admission and occupancy counts were pipelined after that netlist, and
``make synth`` has not been run on the result. The admission module now
keeps each partition's shortfall and the amount owed as a sum registered one
cycle earlier plus that cycle's registered change, and it works out the four
outcomes of a fresh request and a grant before the two decisions pick one.
The occupancy module sums the reservations per partition in a balanced tree
and registers it before the partition counts, and it takes the free count
that the admission module keeps. In standalone Yosys and OpenSTA runs at the
slow corner with every input arriving 833 ps after the clock edge, the worst
path inside the admission module fell from 2,634 ps to 2,109 ps (slack
-708 ps to -188 ps), and inside the occupancy module from 4,427 ps to
979 ps (slack -2,506 ps to +942 ps).

Run time
--------

The full-size ``make synth`` above took 31 minutes in Yosys and ABC on one
core, with 2.2 GB of memory at most, on an 8-core machine that was also
running CI. Timing the netlist took about 4 minutes more.

Gate-level reset check
======================

``make pnr`` also simulates the synthesized netlist of the layout sizes in
Icarus Verilog (``syn/shn_gate_reset_tb.sv``) with the platform's
``verilog/stdcell`` RVT models and ``empty.v``. Every flop starts unknown.
Reset is held for 8 cycles with every valid input low and every payload input
unknown. The check then requires each control output to be known in each of
the 64 cycles after reset. The control outputs are the channel valids and
credit returns, the AXI4 valids and readies, ``apb_pready``, ``apb_pslverr``
and ``irq``. The RAM macros are simulated with the platform's models where they
exist, and the others are empty modules whose outputs stay unknown, so no
control output may depend on RAM contents right after reset.

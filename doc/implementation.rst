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
     - 823,570
   * - Area, full size, macros included
     - ``make synth``
     - none
     - 220,965 um2
   * - Worst setup slack at WC, full size
     - ``make synth``
     - 0 ps or more
     - -147 ps (missed)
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

The data buffer (``shn_dbuf``, without its SECDED decoders and RAM macros)
takes 39,369 cells. It took 228,815 while each line's byte masks were flops
with three write ports and three read multiplexers. The masks now sit in the
RAM rows beside the data, where the 288-bit rows already padded the macros
to 320 bits, and three flags per beat stay in flops. The snoop collection
(``shn_snp_collect``) takes 51,972 cells.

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
  the first requester with a parallel-prefix OR.
* The end selection of the trackers is registered, so a tracker ends one
  cycle after it is picked and every consumer of the end sees a flop.
* The admission counts are a sum registered one cycle earlier plus that
  cycle's registered change, the four outcomes of a fresh request and a
  grant are formed before the two decisions pick one, and the occupancy
  module takes its free count from admission.
* The filter takes the lookup into an input register, chooses the HP3 way
  on the row as read with HP4's update applied as way masks, decides an
  entry's presence from the opcode, and compares the pool's read and write
  indices a cycle after the access.
* The DAT_IN output stage, the snoop collection and the memory read side
  keep their own state off the data buffer's late ready.
* The data buffer registers a full-beat write before its SECDED encoder, so
  the DAT_IN routing decision ends at a flop. A read of the line in that
  stage takes the stage's data, so the stage adds no read latency.

An ABC script with ``balance`` added was also tried on the first netlist.
It gave -2,480 ps, so the chains came from the RTL and not from the
mapping, and the script was left as it was.

The table gives the worst slack of each family, at WC before placement, in
the first netlist and in the current one. The current figures were read
with OpenSTA, timed to flop data pins, macro inputs and outputs, from the
``make synth`` netlist of the design before an owner's acknowledgment
without data ended the request, which adds one registered select per
tracker, except the data buffer row. That row and the worst endpoints of the
current netlist (``apb_pslverr`` -147 ps, filter bank write queues -123 ps,
``apb_prdata`` -118 ps) come from the current ``make synth`` netlist. There
the data buffer's RAM write data have +1,082 ps, its worst endpoint is a RAM
read address at +246 ps, and the worst endpoint in the snoop collection has
+296 ps.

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
       budget
     - not listed
     - -147 ps
   * - Filter bank write queue rows, behind the pool read, its SECDED decode
       and the transition table in HP4
     - -624 ps
     - -123 ps
   * - Tracker error events
     - -725 ps
     - -111 ps
   * - Output arbiter mask of the DAT_OUT scheduler
     - not listed
     - -100 ps
   * - Tracker entry beat and data flags
     - -678 ps
     - -77 ps
   * - Pool free count and free list tail
     - not listed
     - -74 ps
   * - Memory write order count
     - not listed
     - -41 ps
   * - Atomic execution arbiter mask
     - not listed
     - -23 ps

The admission path had two rounds of changes (the sums rewritten, then
pipelined), and the other families of the first netlist one round each.
The families marked as not listed had no change, except the data buffer
row. The remaining misses are within 150 ps. They have not been placed, so
neither the wire delay nor the layout flow's repair is in these figures.

Run time
--------

The full-size ``make synth`` above took 24 minutes in Yosys and ABC on one
core, with 2.3 GB of memory at most, on an 8-core machine that was also
running other builds. Timing the netlist took about 4 minutes more.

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

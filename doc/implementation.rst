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

Synthesis is flat (the flow's default, ``SYNTH_HIERARCHICAL`` unset). The
``-noshare`` argument skips Yosys's SAT-based resource sharing, which merges
operators that are never active together to save area. On the flat full-size
design that pass ran for more than 25 minutes without finishing, so it is left
out. The netlist can be larger than with sharing, but no path is longer,
because sharing puts multiplexers in front of the operators it merges.
Hierarchical synthesis was not used, because the flow's hierarchical mode runs
its first coarse pass without ``SYNTH_ARGS``, so the sharing pass would still
run on every kept module.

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

No result of ``make synth`` or ``make pnr`` has been recorded yet, so this
table has no figures. The whole design now elaborates (``make elab``), and a
full-size ``make synth`` run with the settings above had not finished when
this was written (see Run time).

.. list-table:: Results
   :header-rows: 1

   * - Figure
     - Target
     - Target value
     - Measured
   * - Cells, full size
     - ``make synth``
     - none
     - not run
   * - Area, full size
     - ``make synth``
     - none
     - not run
   * - Worst setup slack at WC, full size
     - ``make synth``
     - 0 ps or more
     - not run
   * - Worst hold slack at BC, full size
     - ``make synth``
     - 0 ps or more
     - not run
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

Run time
--------

Synthesis is the slow step here. With the flow settings above, a trial
synthesis of an earlier, incomplete revision of the design at full size was
still in ABC mapping after 48 minutes and was stopped. At the layout sizes the
same revision spent more than 50 minutes in ABC mapping with the flow's speed
script. Both trials ran on 2 cores of a shared machine under heavy load.

The latest full-size run, flat and without resource sharing, runs on the same
shared machine at a load average of 15 to 29 on its 8 cores.

.. list-table:: Full-size synthesis run time
   :header-rows: 1

   * - Step
     - Wall time
     - Result
   * - Front end, coarse and fine passes, flip-flop mapping
     - 40 minutes
     - 520,670 generic gates handed to ABC
   * - ABC mapping, speed script
     - more than 2 hours (76 minutes of processor time)
     - stopped unfinished, with no netlist

ABC runs on one core whatever ``SYN_CORES`` is. The flow's area script
(``ABC_AREA = 1``) does much less work per gate than the speed script, but it
has not been tried at full size. Expect ``make synth`` at full size to take
well over an hour on a loaded machine.

Layout of the whole block at the sizes above has not been started, so routing
time and memory are not known. The flow's macro placement alone took about
6 minutes for one unit with seven register-file macros.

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

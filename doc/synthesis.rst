=======================
Synthesis and timing
=======================

The block is synthesized for ASAP7 unit by unit with the OpenROAD flow
scripts, and the units are then timed together in OpenSTA. Every figure is
taken at the slow corner (WC libraries) against ``syn/constraint.sdc``, with
the 1,667 ps clock. Timing before placement has no wires and ideal clocks,
so only setup is reported. Hold is checked after clock tree synthesis in the
layout runs, and so is reset release (recovery and removal), because the
reset tree is one unbuffered net until placement.

Unit runs
=========

You synthesize and time one unit with::

    bash syn/synth.sh BUILD_DIR UNIT

Yosys maps the unit, and OpenROAD removes the buffers that ABC chained onto
large fanouts, places a buffer (BUFx2) on every input and output port of the
unit (``buffer_ports``) and buffers the nets again (``repair_design
-pre_placement``). ``syn/timing.tcl`` then reports the worst paths. Because of
the port buffers, every input pin of the unit's timing model carries the load
of one buffer, and a glue net that feeds several units does not see their
internal fanout. The run leaves these files in
``BUILD_DIR/results/asap7/UNIT/base``:

.. list-table::
   :header-rows: 1

   * - File
     - Content
   * - ``1_2_yosys.v``
     - Yosys netlist
   * - ``buffered.v``
     - Netlist after buffering, read by OpenSTA
   * - ``model.lib``
     - Liberty timing model of ``buffered.v`` (``write_timing_model``)

A unit that contains another unit can be synthesized with that unit as a
blackbox. You first run the inner unit on its own, and then the outer one
with the inner unit's model::

    bash syn/synth.sh build/ms anf_ms
    SYNTH_BLACKBOXES=anf_ms ANF_MODELS=build/ms/results/asap7/anf_ms/base/model.lib \
      bash syn/synth.sh build/recov anf_recov

The outer run stops at its Yosys netlist when ``ANF_MODELS`` is not set. With
the models it writes an abstract LEF view of each model (``syn/model_lef.py``),
so that OpenROAD can link and buffer the netlist, and it then writes
``buffered.v`` and ``model.lib`` as a plain unit run does.

Timing in OpenSTA
=================

``syn/sta.sh`` times netlists in OpenSTA outside the flow. It reads the WC
cell and RAM libraries, any models given with ``--model``, and the netlists,
links the top with no blackbox allowed, and reads ``syn/constraint.sdc``::

    bash syn/sta.sh REPORT TOP [--model LIBERTY]... NETLIST...

You can time a unit with its inner units in two forms. The flat form reads
every buffered netlist, and the hierarchical form reads the outer netlist
and the inner units' models::

    bash syn/sta.sh build/sta/recov_flat.txt anf_recov \
      build/ms/results/asap7/anf_ms/base/buffered.v \
      build/recov/results/asap7/anf_recov/base/buffered.v
    bash syn/sta.sh build/sta/recov_hier.txt anf_recov \
      --model build/ms/results/asap7/anf_ms/base/model.lib \
      build/recov/results/asap7/anf_recov/base/buffered.v

A unit is a top-level instance that is a module or a timing model. Logic of
the top module itself is named after the top, and ports are ``(port)``.

The report contains these sections:

.. list-table::
   :header-rows: 1

   * - Section
     - Content
   * - Header
     - Design, netlists, models, libraries, clock, and the lines that state
       the missing wires and the setup-only check
   * - ``== summary``
     - Worst setup slack, total negative slack, failing endpoints, units, and
       the slack above which a pair of units may go unlisted
   * - ``== unit pairs``
     - Worst setup slack of each pair of units found, with the logic depth
       (cells other than buffers) and the start and end points
   * - ``== worst setup paths``
     - Full reports of the worst paths of every clock group
   * - ``== end``
     - End mark

``syn/sta_check.py`` fails when a section is missing, when a line of the
header, summary or pair table does not parse, when no path is listed, or when
any slack is negative. ``syn/sta.sh`` runs it on every report.

Whole block
===========

``make synth`` runs ``syn/synth_top.sh``. Every unit, and every channel on its
own, goes through the unit run above. anf_ms is run once on its own, and
anf_recov is then synthesized with anf_ms as a blackbox and buffered against
its model, as in the example above. The rest of ``anf_top`` is synthesized
with the units as blackboxes and buffered in OpenROAD against the unit
models. OpenSTA then times the block in the hierarchical form
(``sta_hier.txt``) and in the flat form (``sta_flat.txt``), both in
``BUILD_DIR/reports/asap7/anf_top/base``. You can set ``SYNTH_FLAT=0`` when
the flat netlist does not fit the machine, and the run then ends in failure
because the flat form was not timed. The glue run leaves the block's own
ports unbuffered, because the port budgets of ``syn/constraint.sdc`` apply
to them.

``syn/synth_report.py`` then lists every run with its cells, area, flops,
slack, time and memory in ``runs.txt``. It fails when a log, a report or a
slack line is missing, or when a unit misses 1,667 ps on its own.

You can time the units again without running Yosys, for example after a
change to ``syn/timing.tcl``::

    SYNTH_RESUME=1 SYNTH_RETIME=1 bash syn/synth_top.sh BUILD_DIR

Every unit then reads the ``1_synth.odb`` of the earlier run in
``BUILD_DIR`` (anf_recov its ``1_2_yosys.v``), and the glue keeps its Yosys
netlist. A unit without a finished Yosys run fails. anf_recov waits for the
anf_ms model of the same run, which it marks with ``units/anf_ms.done``.

Layout
======

``make pnr`` lays out every unit of ``anf_top_ci`` on its own with the stock
OpenROAD flow, from the one config and SDC, ``syn/config.mk`` and
``syn/constraint.sdc``. The block is far past 40,000 cells, so it is laid out
unit by unit, and each unit past 40,000 cells at the CI size whose
configuration can shrink it is laid out at the reduced size
``ANF_CFG_LAYOUT``. ``make pnr`` runs ``syn/pnr.sh``, which takes each unit
in ``PNR_UNITS`` through the flow's steps from synthesis to the final report
and runs the report check on every finished unit. Units run side by side,
``PNR_JOBS`` at a time (by default the core count divided by ``PNR_CORES``,
which is 2), largest first, and each step waits until 10 GB of memory are
free (``PNR_MEMORY_GB``). Detailed routing peaks at 9 to 14 GB per unit, so
routes take turns in ``PNR_ROUTE_JOBS`` slots (one per 16 GB of memory) on
``PNR_ROUTE_CORES`` threads (half the cores), each starting with 14 GB free
(``PNR_ROUTE_MEMORY_GB``). A memory wait fails its unit after two hours
(``PNR_MEMORY_WAIT``). The run fails when any unit fails. By default
``PNR_UNITS`` lists every unit instance of ``anf_top_ci``. You lay out a few
units with, for example::

    make pnr PNR_UNITS="anf_read_arb anf_regs"

The results of a unit are in ``BUILD_DIR/pnr/UNIT``, with the progress in
``pnr.log``, the flow's log in ``flow.log`` and ``PASS`` or ``FAIL`` in
``result``. The glue of ``anf_top`` (the register slices between units and
the reset and ready/busy synchronizers) is not laid out on its own. It is
synthesized and timed with ``make synth``.

Sizes
-----

The cell counts below are from Yosys runs of the flow at each size, kept
hierarchical at the CI size and flat at ``ANF_CFG_LAYOUT`` as in the layout. A
unit is laid out at the size in the last column.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at the CI size
     - Layout size
   * - anf_read_arb, anf_dec_arb, anf_chan, anf_regs, anf_gc, anf_gc_move,
       anf_recov_rebuild
     - 781 to 37,588
     - CI
   * - anf_dsched
     - 126,289
     - ``ANF_CFG_LAYOUT``, 47,229 cells
   * - anf_map
     - 134,940
     - ``ANF_CFG_LAYOUT``, 37,798 cells
   * - anf_alloc
     - 89,347
     - ``ANF_CFG_LAYOUT``, 45,570 cells
   * - anf_cmdq
     - 242,290
     - ``ANF_CFG_LAYOUT``, 94,276 cells
   * - anf_stage
     - 85,174
     - CI, because ``ANF_CFG_LAYOUT`` gives 84,800 cells (its SRAM, reader
       and CRC rows do not shrink)
   * - anf_enc
     - 158,944
     - CI. The encoder core and its accumulator are sized by the 256-bit
       datapath. ``ANF_CFG_LAYOUT`` gives 134,145 cells.
   * - anf_bf, anf_recov
     - not counted, far past 40,000
     - CI, sized by the 1,024-bit and 256-message datapaths

``ANF_CFG_LAYOUT`` has one channel of two dies, 256 command slots and CAM
entries, 4 MSHRs, 16 staging slots, 16 program jobs and 32 die ops, and keeps
the CI size's blocks, wordlines, map sets, ways and recovery contexts. No
test runs at this size, so only the layout and its netlist checks see it.

Settings
--------

Every unit takes ``CFG`` as ``ANF_CFG_CI`` and the config's floorplan
(``CORE_UTILIZATION`` 40, ``PLACE_DENSITY`` 0.55), except for these, which
are set in tables in ``syn/pnr.sh``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Setting
     - Reason
   * - anf_dec_arb
     - ``SOURCES`` 3, ``CLAIMS`` 4, ``PEER_SOURCES`` 3'b011
     - It has no ``CFG``. These are the values ``anf_top`` gives it at the CI
       size.
   * - anf_dsched, anf_map, anf_alloc, anf_cmdq
     - ``CFG`` ``ANF_CFG_LAYOUT``
     - Past 40,000 cells at the CI size.
   * - anf_chan
     - ``CORE_UTILIZATION`` 25, ``PLACE_DENSITY`` 0.40
     - Detailed routing did not converge at the config's values.

A unit whose ports do not fit around the die at its utilization on M4 and M5
gets a square die just large enough for them instead, with pins on M4 and M6
at the top and bottom and on M5 and M7 at the sides. The size comes from the
port count at two tracks per pin with 10% to spare (anf_dec_arb, with 6,466
port bits, gets 98 um by 98 um). On M4 and M5 alone it needed 171 um, and
detailed routing of that die ran out of memory. ``PNR_CORE_UTILIZATION`` and
``PNR_PLACE_DENSITY`` override the floorplan of every unit in a run.

The layouts may use the library's HB hold buffers, which the platform's list
of cells not to use leaves out with the other weak cells. Every input is timed
against the neighbours' clock 55 ps after the clock port, while the flops of a
unit of 30,000 cells are clocked 350 to 440 ps after it at WC, so each input
that loads a flop directly needs about 300 ps of hold delay. With the
platform's list, the hold repair of anf_recov_rebuild after clock tree
synthesis stopped at its buffer limit (8,763 buffers, -239.6 ps left) and,
given no limit, needed 30,683. With the HB cells it inserted 281.

Reset release
-------------

Every control flop is reset asynchronously by ``core_rst_n``, which
``anf_rst_sync`` releases on the clock. A unit laid out on its own has no
synchronizer, so its ``rst_n`` port stands for the synchronizer's output.
``syn/constraint.sdc`` gives that port a maximum input delay of 30% of the
period (500 ps) for the synchronizer flop and the top-level reset tree, and
a minimum of 30 ps. The layout then times the release from the port to every
asynchronous reset pin of the unit (recovery at the maximum, removal at the
minimum delay) once the reset tree is buffered. The flow keeps these checks
on in every step, and ``syn/corners.tcl`` switches them on explicitly for its
report.

.. list-table::
   :header-rows: 1

   * - Run
     - Reset release
   * - ``syn/timing.tcl`` (``syn/synth.sh``, units and glue of ``make synth``)
     - Not timed, the reset net is unbuffered. ``summary.txt`` says so.
   * - ``syn/sta.tcl`` (``syn/sta.sh``, both forms of ``make synth``)
     - Not timed, the reset net is unbuffered. The report's ``checks`` line
       says so.
   * - ``make pnr``
     - Timed at WC and BC from the unit's ``rst_n`` port to every reset pin
       of the unit.

The wire from the synchronizer to each unit is covered only by the port
budget, because the block is not laid out as a whole.

Report check
------------

``syn/pnr_check.py`` reads the flow's reports of a unit and fails on any of
these:

.. list-table::
   :header-rows: 1

   * - Report
     - Check
   * - ``6_corners.rpt`` (``syn/corners.tcl``)
     - Worst setup, hold, recovery and removal slack at WC and BC, each
       present and not negative, the count of asynchronous reset pins, and no
       signal net without a routed wire
   * - ``5_route_drc.rpt`` and ``5_2_route.json``
     - No violation left by the detailed router
   * - ``6_finish.rpt``
     - Worst slack and total negative slack of the flow's own final report
       not negative

A unit with no asynchronous reset pin has no recovery or removal path, and
the check fails for it.

``make netlist-xreset`` simulates the synthesized and the routed netlist of
every unit in ``PNR_UNITS`` in Icarus from X and checks that every one-bit
output is known after reset.

Limits
======

A timing model takes every input pin as driven with an ideal edge. Since
each input drives only its port buffer, the hierarchical form differs from the
flat one by the slew at that buffer, but the flat form remains the sign-off
figure whenever it fits.

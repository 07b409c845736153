=======================
Synthesis and timing
=======================

The block is synthesized for ASAP7 unit by unit with the OpenROAD flow
scripts, and the units are then timed together in OpenSTA. Every figure is
taken at the slow corner (WC libraries) against ``syn/constraint.sdc``, with
the 1,667 ps clock. Timing before placement has no wires and ideal clocks,
so only setup is reported. Hold is checked after clock tree synthesis in the
layout runs.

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

Limits
======

A timing model takes every input pin as driven with an ideal edge. Since
each input drives only its port buffer, the hierarchical form differs from the
flat one by the slew at that buffer, but the flat form remains the sign-off
figure whenever it fits.

A layout run can lower the floorplan density of a unit that does not route at
the config's values with ``PNR_CORE_UTILIZATION`` and ``PNR_PLACE_DENSITY``,
for example::

    PNR_CORE_UTILIZATION=25 PNR_PLACE_DENSITY=0.40 make pnr PNR_UNITS=anf_chan

Build flow
==========

Every step runs from the repository root through make and writes only into
``build/``. The tools behind each step and their versions are listed in
``tools/README.rst``. CI runs ``make -k lint test elab`` through ``.ci/run``, so
every check reports even after one fails.

Targets
-------

=================== ==========================================================
Target              What it runs
=================== ==========================================================
``lint``            Verilator ``-Wall`` and slang on each build, Verible lint
                    and the Verible format check of ``rtl/*.v``
``test``            every target in ``TEST_TARGETS``, in parallel
``elab``            synthesis lint of each build
``synth``           synthesis of the full build at the slow corner
``nmse``            NMSE of the datapath against the double-precision model
``mutants``         the mutants of the units in ``MUTANT_UNITS``
``format-check``    the Verible format check alone
``check-tools``     the executables that CI needs are on ``PATH``
``clean``           removes ``build/``
=================== ==========================================================

Builds
------

Lint and synthesis lint run on the three builds that we ship.

========= ===================== ==============================================
Build     Parameters            Contents
========= ===================== ==============================================
full      CROSS_EN=1 ADP_EN=1   every feature
nocross   CROSS_EN=0 ADP_EN=1   no cross terms
noadp     CROSS_EN=1 ADP_EN=0   no adaptation side
========= ===================== ==============================================

Lint
----

Any warning fails lint. Waivers are kept in ``rtl/lint/``, each with its
reason: ``verilator.vlt`` for Verilator, ``slang.f`` for slang and
``verible.rules`` for Verible. No waiver is written inside the RTL. The
format check uses Verible's default settings, so a file passes once
``verible-verilog-format --inplace`` has been run on it.

Tests
-----

A fragment (``dv/tb/tb.mk``, ``dv/harness/harness.mk`` or
``dv/unit/<name>/unit.mk``) adds its targets to ``TEST_TARGETS``. Each
target runs in a make of its own, ``TEST_JOBS`` at a time (the number of
cores by default), with its log in ``build/test/<target>.log``. The run ends
with the line ``N passed, N failed`` and fails if any target fails or if no
target is defined.

Mutants run against a copy of the repository, so a test target must reach
the design and its own files by paths inside the repository (relative, or
from ``$(TMO_ROOT)``) and write only below ``build/``.

Synthesis lint
--------------

``make elab`` reads the whole design of each build as synthesis would and
refuses any latch, combinational loop, undriven net or net with several
drivers. The logs are in ``build/elab/``.

Synthesis
---------

``make synth`` synthesizes the full build with the ASAP7 RVT cells at the
slow corner (SS) against ``syn/tmo_dpd.sdc``. The settings are in
``syn/asap7.mk`` under the flow's own variable names. ``SYNTH_BUILD=nocross``
or ``SYNTH_BUILD=noadp`` selects another build. The netlist, the timing and
area reports and ``summary.txt`` (worst setup slack, area and cell count) are
written to ``build/synth/``. A second build keeps the units apart and adds
cells, registers and area per unit to the summary. Its total is a few
percent above the flat build, which optimises across the unit borders.
Synthesis is not part of CI.

The constraints give every data port a third of the period (671 ps) as its
maximum delay and 20 ps as its minimum. Two exceptions are made, each for a
written reason in the SDC:

* ``rst_n`` is a false path, because it only reaches the asynchronous pins of
  the reset synchronizer;
* the synchronized reset net is ideal in synthesis, because it stays
  unbuffered until placement. Its recovery checks are timed after layout,
  where ``TMO_RESET_TIMED`` is set in the environment.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds one-line faults, drawn by
``dv/mutants/draw_mutants.py``. It lists every line with logic in the units
named (blank, comment and declaration-only lines, instance connections,
reset tests and generate conditions are left out), sorts each into control
or datapath, and draws half of the rows from each class with ``shuf`` on a
byte stream made from a fixed seed. Each row gets one fault from this list:

* invert an ``if`` condition;
* swap ``==`` and ``!=``;
* swap binary ``+`` and ``-``;
* change a constant by one;
* swap ``&`` and ``|`` (or ``&&`` and ``||``);
* drop an assignment in a reset branch;
* swap ``<`` with ``<=`` or ``>`` with ``>=``.

A line is control when one of its names holds a control word between
underscores (``valid``, ``ready``, ``rst``, ``lock``, ``bank``, ``count`` and
the others listed in the script). Every other line is datapath. A later draw
only adds rows, with a new seed, and never draws a line that the table holds.

``dv/mutants/run_mutants.py`` copies the repository (without ``build/``
and ``.git``) into ``build/mutants/<id>/tree``, changes the one line there,
checks that the copied design elaborates, and runs the row's test target in
the copy. Only a failing test counts as a kill,
which includes a testbench's cycle watchdog. A copy that does not build, a
line that has changed, a missing test target and a wall-clock time-out
(``MUTANT_TIMEOUT``, 900 s by default) are reported apart and are not kills.
Results go to ``build/mutants/results.tsv`` and the logs of each mutant to
``build/mutants/<id>/``. Each copy is removed after its run, because test
builds take hundreds of megabytes, unless ``run_mutants.py --keep`` is
given. ``MUTANT_JOBS`` (2 by default) mutants run at a time. ``make mutants`` runs the rows
of the units in ``MUTANT_UNITS``, and a unit joins that list once its own
tests pass.

Build flow
==========

Every step runs from the repository root through make and writes only into
``build/``. The tools behind each step and their versions are listed in
``tools/README.rst``. CI runs ``make -k lint test elab`` through ``.ci/run``, so
every check reports even after one fails, and then ``make mutants``. The
script prints the test and mutant summaries and the time of each part.

Targets
-------

===================== ==========================================================
Target                What it runs
===================== ==========================================================
``lint``              Verilator ``-Wall`` and slang on each build, Verible lint
                      and the Verible format check of ``rtl/*.v``
``test``              every target in ``TEST_TARGETS``, in parallel
``elab``              synthesis lint of each build
``synth``             synthesis of the full build at the slow corner
``pnr``               synthesis, layout, timing at both corners and equivalence
                      of each unit in ``PNR_UNITS``
``pnr-<unit>``        the same for one unit
``pnr-proof-<unit>``  the equivalence proof alone, on an earlier layout
``nmse``              NMSE of the datapath against the double-precision model
``mutants``           the mutants of the units in ``MUTANT_UNITS``
``mutant_tb_<t>``     test ``<t>`` of the top-level testbench, full build, in
                      the simulator alone
``mutant_unit_<u>``   one simulator run of a unit testbench (``in``, ``csr``,
                      and each from a random start state)
``format-check``      the Verible format check alone
``check-tools``       the executables that CI needs are on ``PATH``
``clean``             removes ``build/``
===================== ==========================================================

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

Layout
------

The full build has about 636,000 cells, far more than one layout run takes
in reasonable time, so we lay it out unit by unit. ``make pnr`` runs, for each
unit in ``PNR_UNITS``:

* synthesis of the unit alone at the slow corner, with the stage files that
  guide the equivalence proof;
* the stock OpenROAD flow on ASAP7, from the synthesized netlist to the final
  layout, with the router standing in for OpenROAD;
* a report script (``syn/pnr_report.tcl``) that loads the final layout,
  extracts the routed wires and times them at both corners;
* an equivalence proof of the routed netlist against the unit's RTL.

The flow's settings are in ``syn/config.mk`` under the flow's own variable
names, and the make rules in ``syn/pnr.mk``. The constraints are those of
``syn/tmo_dpd.sdc``, which every unit shares with the full build. Layout is
not part of CI.

Units
~~~~~

``PNR_UNITS`` holds ``tmo_in``, ``tmo_out``, ``tmo_csr``, ``tmo_div`` and
``tmo_cap`` by default, and ``pnr-<unit>`` also takes the units below, each
with the parameters of its instance in the full build:

* ``tmo_cnv_bank`` (47 terms, two lanes) and ``tmo_cnv_slice`` with eight
  terms, the largest slice;
* ``tmo_bfg_lane``, one lane of ``tmo_bfg``, with cross terms;
* the sub-units of ``tmo_aln``: ``tmo_aln_sq``, ``tmo_aln_wmul``,
  ``tmo_aln_coarse``, ``tmo_aln_farrow``, ``tmo_aln_pow8``,
  ``tmo_aln_corr3``, ``tmo_aln_err``, ``tmo_aln_fine`` and ``tmo_aln_gain``;
* the sub-units of ``tmo_lms``: ``tmo_lms_regs``, ``tmo_lms_seq`` and
  ``tmo_lms_wb``.

Note that the logic of ``tmo_aln`` and ``tmo_lms`` outside these sub-units,
``tmo_lms_core``, the other slices and the adder trees of ``tmo_cnv``, and the
histogram logic of ``tmo_bfg`` are not laid out by any target.

``tmo_cap`` holds the four capture RAMs, each a ``fakeram7_2048x39`` macro of
the platform, whose LEF and Liberty the flow reads only for that unit. The
macro's Liberty has one corner, so both corners read the same file.
``PNR_TOP_<unit>``, ``PNR_PARAMS_<unit>`` and ``PNR_MACROS_<unit>`` give a
unit's module, parameters and macros, and ``PNR_UTILIZATION_<unit>`` and
``PNR_DENSITY_<unit>`` its core utilization (40% by default) and placement
density (0.60). ``make pnr`` lays out one unit at a time, and each flow
takes three threads (``PNR_THREADS``).

Corners and constraints
~~~~~~~~~~~~~~~~~~~~~~~

Layout repairs timing against the slow corner (WC, SS cells) and times both
WC and the fast corner (BC, FF cells). Every data port has a maximum delay of
a third of the period (671 ps) and a minimum of 20 ps, in and out. The clock
of 2,034 ps carries 60 ps of setup and 20 ps of hold uncertainty.

Note that the port delays count from the ideal clock edge, while the unit's
registers see the clock after its own tree. A unit with a long clock tree
therefore has input hold paths that are shorter than they would be at the
top, where the neighbouring registers sit on the same tree. In ``tmo_cap``
the tree gives 135 to 323 ps of latency (``make pnr``), and its input hold
paths miss by up to 238 ps.

The reset differs between the top and a unit. At the top, ``rst_n`` only
reaches the reset synchronizer and is a false path. A unit laid out alone
takes the synchronized reset on its own ``rst_n``, so there the port has the
same minimum and maximum delays as a data port and its recovery and removal
checks are timed. The SDC tells the two apart by the net ``rst_sync_n``,
which only the top holds. Synthesis keeps the reset ideal, and layout, where
``TMO_RESET_TIMED`` is set, buffers and times it.

Checks
~~~~~~

A unit passes when every signal net with two or more pins carries a routed
wire, the router's last report lists no violation, the worst setup and hold
slacks at both corners are zero or more, and the routed netlist is proved
equal to the RTL.

The proof matches registers itself rather than by name, because synthesis
renames and merges them. It shows that every power-up state of the routed
netlist behaves as some power-up state of the RTL on every input sequence,
reset included (mode ``replace``), so the netlist can stand in for the RTL
wherever the RTL is used. We chose it over a proof from reset because
synthesis ties off unreset pipeline bits that only ever load a constant (bit
1 of a square in ``tmo_aln_sq``, the top bits of the capture words in
``tmo_cap``). Those differ from the RTL's power-up value until their first
load, which a proof from reset counts as a difference. The RAM macros are
compared at their pins. Fill, tap and decap cells are left out of the routed
netlist first, because they hold no logic. Any other answer than a proof,
including a time-out after ``PNR_LEC_WALL`` seconds (1,800 by default),
fails the unit.

``syn/pnr_table.py`` prints one row per unit: cells (without fill, tap and
decap cells), cell area, utilization of the core, the four slacks, unrouted
nets, violations, the result of the proof and the layout time. A missing
report, a missing or unreadable field, a negative slack, an unrouted net, a
violation or a missing proof fails it, and ``make pnr`` with it.
``make pnr-table`` prints the table again from ``build/pnr/``.

Files
~~~~~

Each unit writes into ``build/pnr/<unit>/``:

=================== ==========================================================
Folder or file      Contents
=================== ==========================================================
``synth/``          the unit's netlist, synthesis reports and stage files
``ref/``            the RTL written flat for the proof
``flow/``           the flow's ``results/``, ``reports/`` and ``logs/``
``report/``         ``layout.rpt`` (the table's fields), setup and hold paths
                    at each corner, the router's violations, the extracted
                    wires and the netlist for the proof
``lec/``            the proof's job, log and ``lec.txt``
``times.txt``       seconds taken by synthesis, layout and the proof
=================== ==========================================================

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
Each file belongs to the unit whose tree instantiates it. When one named unit
sits inside another (``tmo_lms_core`` inside ``tmo_lms``), the inner unit keeps
its files, and a file that two side-by-side units share belongs to neither.
``--files`` limits a draw to file name patterns.

``dv/mutants/run_mutants.py`` copies the repository (without ``build/``
and ``.git``) into ``<out>/<id>/tree``, changes the one line there,
checks that the copied design elaborates, and runs the row's test target in
the copy. A row follows its old text, because edits above it move its line
number. The copy nearest the drawn number is changed, and the row counts as
gone only when the text is no longer in the file (or two copies are equally
near). The results give the line that was changed.

Only a failing test counts as a kill, which includes a testbench's cycle
watchdog and a run stopped by its log limit. A copy that does not build, a
line that is gone, a missing test target and a wall-clock time-out
(``MUTANT_TIMEOUT``, 600 s by default) are reported apart and are not kills.
The light targets below print ``mutant: no build`` when the simulator refused
the copy, and the script counts that as no build rather than as a kill.

Results go to ``<out>/results.tsv`` and the logs of each mutant to
``<out>/<id>/``, where ``<out>`` is ``build/mutants`` unless ``--out`` is
given. Each copy is removed after its run, because test
builds take hundreds of megabytes, unless ``run_mutants.py --keep`` is
given. ``MUTANT_JOBS`` mutants run at a time (half the cores, at least one).
``make mutants`` runs the rows of the units in ``MUTANT_UNITS``. A unit joins
that list once its own tests pass and every row of it is killed or proved
equivalent. The list holds ``tmo_in``, ``tmo_bfg``, ``tmo_cnv``, ``tmo_csr``
and ``tmo_aln``. ``tmo_lms`` and ``tmo_lms_core`` each have a survivor, and
``tmo_out``, ``tmo_cap``, ``tmo_div`` and ``tmo_adp`` have no row yet.

Test of a row
~~~~~~~~~~~~~

Each row names the lightest target that should catch its fault, and we choose
it from the RTL before the row first runs. The light targets are in
``dv/mutants/mutants.mk`` and reuse the commands of ``dv/tb/tb.mk`` and of the
unit fragments, so they add no test of their own:

* ``mutant_unit_in``, ``mutant_unit_csr``, ``mutant_unit_aln``,
  ``mutant_unit_lms`` and ``mutant_unit_lms_core`` make one simulator run of
  the unit testbench (``tmo_lms_core`` with cross terms);
* ``mutant_unit_in_random_start``, ``mutant_unit_csr_random_start`` and
  ``mutant_unit_lms_core_random_start`` do the same from a random start state,
  for a dropped reset assignment;
* ``mutant_tb_<test>`` runs one test of the top-level testbench on the full
  build (about 6 s), for the rows of ``tmo_bfg`` and ``tmo_cnv``.

A row keeps the test of its first run. A survivor's test changes only to an
existing target that was seen to kill it, and the table's header says so.
Each log is capped at 20 MiB (``MUTANT_LOG_LIMIT``).

Equivalent mutants
~~~~~~~~~~~~~~~~~~

A survivor that no test can catch is proved equivalent and listed with its
reason in ``dv/mutants/equivalent.tsv``. ``dv/mutants/prove_equivalent.py``
builds a miter of the mutated file's module, with the original and the
mutant on the same inputs. Every register starts at any value, the reset is
held in the first clock, and from then on every output must agree. SymbiYosys
proves that for all clocks with ``abc pdr``. ``run_mutants.py`` runs the proof
in place of the row's test every time, so an RTL change that makes the fault
visible turns the row back into a failure (``not-proved``). A proof takes a
few minutes on one core, so the proofs start first.

The results of the current table are in ``dv/mutants/results.tsv``. Every row
of ``tmo_in``, ``tmo_bfg``, ``tmo_cnv``, ``tmo_csr`` and ``tmo_aln`` is killed
by its test, except m09 and m11, which drop the reset of a register that is
always loaded before it is read and are proved equivalent. No row is waived.

Three rows of the adaptation units are not killed:

* m19 (``tmo_lms_regs.v``) drops the reset of ``copy_peak_frac``, which is
  loaded on every ``seq_arm`` before a block reads it, and survives.
* m25 (``tmo_lms_seq.v``) holds ``go_run`` low after whitening, so the core
  is never started for the LMS passes. The unit testbench then waits without
  a clock limit and the run ends at the wall-clock limit, which is no kill.
* m27 (``tmo_lms_ldl.v``) drops the reset of ``op_oj``, which is set from
  ``order_j`` before any operation reads it, and survives the random start.
  The proof cannot be built, because the module holds ``x`` constants.

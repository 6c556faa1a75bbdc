Build flow
==========

Every step runs from the repository root through make and writes only into
``build/``. The tools behind each step and their versions are listed in
``tools/README.rst``. CI runs the checks through ``.ci/run``, with ``-k`` so
that every check reports even after one fails (see CI below).

Targets
-------

===================== ==========================================================
Target                What it runs
===================== ==========================================================
``lint``              Verilator ``-Wall`` and slang on each build, slang on the
                      testbench with its checkers, Verible lint and the Verible
                      format check of ``rtl/*.v``
``test``              every target in ``TEST_TARGETS``, in parallel
``elab``              synthesis lint of each build
``synth``             synthesis of the full build at the slow corner
``synth-unit``        synthesis of one unit on its own (``SYNTH_UNIT``)
``gls``               the synthesized netlist in the simulator: the start from
                      X and the top-level tests ``latency`` and ``random``
``pnr``               synthesis, layout, timing at both corners and equivalence
                      of each unit in ``PNR_UNITS``
``pnr-<unit>``        the same for one unit
``pnr-proof-<unit>``  the equivalence proof alone, on an earlier layout
``nmse``              NMSE of the datapath against the double-precision model
``mutants``           the mutants of the units in ``MUTANT_UNITS``
``formal``            the SymbiYosys proofs of ``dv/formal/proofs.tsv``
``coverage``          line and branch coverage of ``rtl/`` on each build, and the
                      cover points of the test plan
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
``verible.rules`` for Verible. The UNUSEDSIGNAL waivers of Verilator for a
few unused bits sit in the RTL beside the signals they cover, each with its
reason. The format check uses Verible's default settings, so a file passes
once ``verible-verilog-format --inplace`` has been run on it.

Tests
-----

A fragment (``dv/tb/tb.mk``, ``dv/harness/harness.mk`` or
``dv/unit/<name>/unit.mk``) adds its targets to ``TEST_TARGETS``. Each
target runs in a make of its own, ``TEST_JOBS`` at a time (the number of
cores by default), with its log in ``build/test/<target>.log``. The targets
named in ``TEST_FIRST`` start first, longest first, so that no long target
is left to run alone at the end. Each result line in
``build/test/results.txt`` gives the target's wall time and the CPU time of
everything it started. The run ends with the line ``N passed, N failed`` and
fails if any target fails or if no target is defined.

Inside a target the runs go in parallel where they can: the top-level
testbench runs ``TB_JOBS`` at a time (the number of cores by default) with
its three Verilator builds and its adaptation tests first, and the
``tmo_lms_core`` unit runs ``LMSC_JOBS`` (2) at a time with its two
Verilator builds first. The Verilator builds of the ``tmo_in``, ``tmo_cap``,
``tmo_csr`` and ``tmo_lms`` unit testbenches compile their C++ without
optimization, because at the default each build takes minutes. Without it
the runs of the first three took 7, 63 and under 1 CPU seconds.

Mutants run against a copy of the repository, so a test target must reach
the design and its own files by paths inside the repository (relative, or
from ``$(TMO_ROOT)``) and write only below ``build/``.

Closed loop
-----------

``dv/harness/tmo_loop.cpp`` runs the block in a loop with a behavioural
amplifier and an observation receiver, and ``dv/py/loop_run.py`` runs the
cases of a target side by side and measures their windows. The DUT is the
Verilator build of ``tmo_dpd`` with the bit-true model stepped beside it and
compared at every edge, or the bit-true model alone. The cases are in
``dv/tests/cases``, and each run writes ``build/loop/<case>-<dut>/``.

==================== ==========================================================
Target               What it runs
==================== ==========================================================
``adapt``            20 blocks of adapt_1c and adapt_4c on ``LOOP_DUT`` (RTL by
                     default)
``delay``            the delay sweeps delay_1c and delay_4c
``longrun``          500 blocks of longrun_1c and longrun_4c, model alone
``longrun-steady``   the same without amplifier drift
``longrun-rtl``      100 blocks of longrun_rtl_1c and longrun_rtl_4c, RTL in
                     lockstep
``longrun-replay``   the cases of ``longrun-rtl`` on the model alone, on the
                     timing of the last ``longrun-rtl``
``longrun-ideal``    the least-squares predistorter of the basis on the
                     amplifier of ``longrun``
==================== ==========================================================

The two DUTs differ only in the clocks that the specification leaves open.
The model alone takes the engine's open steps (the capture arm, the first
coefficient write and the push request) on its nominal clock counts, 83,504
to 83,763 clocks a block, and answers every bus access in one clock. The
design takes 80,349 to 80,616 clocks a block, and its AXI4-Lite accesses take
more than one clock. Every block after the first captures from the swap index
of the block before, so a run on the model alone captures other samples from
the first swap on, and it meets the amplifier drift and the observation gain
step, which follow the sample slot, at other blocks. On longrun_rtl_4c the
two part at the first capture, which starts at sample 41,024 on the model
alone (``loop_run.py --dut model``) and at 41,028 on the design (``make
longrun-rtl``), and the first swap falls at 208,078 and 201,914. Figures of
the model alone are those of another experiment, so they are not compared
with those of a run of the design.

To compare like with like, a run of the design writes ``timing.txt`` to its
folder: the edge of every engine step it took, and the accept clock and
length of every bus access. ``make longrun-replay`` runs the model alone on
the timing of the last ``make longrun-rtl`` and fails unless every row of
its ``blocks.txt`` equals the design's. Over the first four blocks of both
cases (``make longrun-rtl longrun-replay LOOP_FLAGS='--blocks 4'``) the model
gave the design's blocks, coefficients and kept windows bit for bit. Both
targets still fail there, because their criteria from block 21 on need more
blocks.

The harness option ``--blocks`` shortens a run but keeps the drift rate of
the case, so a short run is the start of the long one.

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

``make synth-unit SYNTH_UNIT=tmo_cnv`` (or ``tmo_bfg``) synthesizes one unit
as the top against the same constraints, into ``build/synth/unit_<name>/``.
Its ports then get the port budgets above, although in the design most of
them meet registers of the neighbouring units, so it is the stricter test of
the unit's own paths.

Timing
~~~~~~

``summary.txt`` gives two slacks. The unrepaired slack is timed with ideal
clocks and wires by fan-out alone, before synthesis adds any buffer, so a
register that drives many pins shows its whole load. The estimate after
layout counts wires, the clock tree and the buffers that layout will add.
The targets are the requirements' figures: the full build must show no
negative unrepaired slack at the slow corner and 2,034 ps, and tmo_cnv and
tmo_bfg synthesized alone must meet 2,034 ps. No timing exception and no
longer period is used to get there.

The paths were mended in the RTL, in two steps. The first rebuilt the
convolution and the basis products:

* tmo_bfg: every basis term registers its own sample and power at stage 16,
  and each of its two products its own copy of the power. The copies are
  equal, so their registers carry the ``keep`` attribute, without which
  synthesis joins them back into one register. The stage-17 products are
  radix-4 Booth products that recode the sample, so the sample's bits drive
  a few recoders and not every partial-product row. The third step below
  moved the recoders a stage earlier.
* tmo_cnv: the stage-19 products are Booth products that recode the basis
  and stop at two carry-save rows, with no carry-propagate add
  (``tmo_cnv_mul``). The rows go straight into the carry-save tree, and the
  only carry-propagate adds are the two 20-bit halves of stages 25 and 26
  and the increment of stage 27.
* tmo_cnv: the coefficient write address is decoded in two halves of three
  bits, so that no port bit drives the 94 write enables directly.

The second step took the same measures to the other units:

* tmo_bfg power tree: the top of W2 is registered at stage 13 once for each
  operand of the two stage-14 products, and the top of W4 at stage 14 once
  for each stage-15 product, all with ``keep``. W3 to W6 are Booth products
  that recode the envelope or one root copy. The stage-12 CORDIC gain is a
  Booth product that recodes the constant.
* tmo_bfg_mul ends in a Kogge-Stone adder (``tmo_bfg_add``) in place of a
  plain add, which synthesis had built as a partly rippled chain. Every
  product built on ``tmo_bfg_mul`` shares it.
* tmo_out: each of the four stage-29 gain products registers its own copy
  of the gain at stage 28 and recodes the sample.
* tmo_aln: each Farrow tap holds its coefficient twice, once for each
  product, and both stage-4 products recode the sample (or m during
  Horner). The twelve stage-9 correlator products recode the reference
  operand, which is the one behind the stream select.
* tmo_lms_mul: each unit of the multiplier array recodes its 18-bit operand.

No stage was added. The unit testbenches of tmo_aln and tmo_lms_core pass,
and so do the top-level tests latency, random, sat_bfg, sat_cnt and bypass
in the simulator, run against the bit-true model with the arithmetic of the
carry-save convolution.

============================ ========== ========== ========= ========= ==========
Run                          Unrepaired Estimate   Cells     Registers Area (um2)
============================ ========== ========== ========= ========= ==========
full build, at the start     -322.1 ps  +12 ps     636,317   103,153   110,076
full build, first step       -212.7 ps  +47 ps     736,044   121,206   126,011
full build, second step      -221.8 ps  +41 ps     785,350   121,799   131,457
full build, merged tree      -146.5 ps  +31 ps     793,065   123,699   132,711
tmo_cnv alone, at the start  -352.9 ps  -207 ps    270,158   31,472    39,934
tmo_cnv alone, first step    +95.1 ps   +156 ps    327,633   46,440    50,227
tmo_bfg alone, at the start  -175.3 ps  +24 ps     59,534    8,239     8,948
tmo_bfg alone, first step    -219.8 ps  -3 ps      81,174    10,379    11,390
tmo_bfg alone, second step   -134.8 ps  +1 ps      90,072    10,631    12,425
============================ ========== ========== ========= ========= ==========

The full-build rows come from ``make synth`` and the unit rows from ``make
synth-unit`` (``SYNTH_UNIT=tmo_cnv`` and ``SYNTH_UNIT=tmo_bfg``), each on the
tree after the step named. tmo_cnv alone was not synthesized again after the
second step, which does not touch it.

Neither target is met yet. tmo_bfg alone gained 85 ps, and its twenty worst
paths are now all stage-17 basis products, from the sample copy
``data_s16`` to the top bits of ``basis_re_s17`` (-134.8 ps). The power
tree and the gain multiply are no longer among them. In the full build the
power tree, the tmo_out gain products and the Farrow coefficient paths left
the twenty worst, but the correlator got worse. Its group-1 products, whose
reference operand is chosen by ``stream_mode``, now hold the worst path
(-221.8 ps). That one register drives the operand muxes of groups
0 and 1. With the units kept apart (the second build of ``make synth``) the
correlator is worse still, -333.5 ps on the group-0 products. The
correlator with its plain products gave -229.1 ps in the full build after
the second step, from ``w_re_prev`` to ``rr_c9`` of group 2, so the Booth
products were kept. Without the Kogge-Stone adder the full build gave
-209.4 ps, with the tmo_lms multiplier array on all of its twenty worst
paths, and tmo_bfg alone gave -143.8 ps. Synthesis sizes its adders for the estimate
after layout, so a path that the estimate calls met can still show a
negative unrepaired slack.

The ten worst paths of the full build, from ``build/synth/timing.rpt``, are
listed below, after the first step and after the second.

After the first step:

====== ======= ==================================================================
Slack  Unit    Path (start to end)
====== ======= ==================================================================
-212.7 tmo_aln Farrow tap 4: ``h[8]`` to ``prod_im_c4[32]``
-197.6 tmo_bfg lane 0, power tree: ``pow2_s13[21]`` to ``pow3_s14[33]``
-193.3 tmo_aln Farrow tap 6: ``h[2]`` to ``prod_im_c4[32]``
-186.0 tmo_aln correlator group 2: Farrow ``ref_pipe[169]`` to ``ir_c9[34]``
-179.0 tmo_aln Farrow tap 3: ``h[0]`` to ``prod_im_c4[32]``
-178.2 tmo_bfg lane 1, power tree: ``pow2_s13[21]`` to ``pow3_s14[32]``
-174.9 tmo_aln Farrow tap 0: ``h[8]`` to ``prod_im_c4[32]``
-174.6 tmo_bfg lane 1, power tree: ``pow2_s13[21]`` to ``pow3_s14[33]``
-172.1 tmo_aln correlator group 2: Farrow ``ref_pipe[169]`` to ``ir_c9[35]``
-171.3 tmo_aln correlator group 1: ``stream_mode`` to ``ir_c9[34]``
====== ======= ==================================================================

After the second step:

====== ======= ==================================================================
Slack  Unit    Path (start to end)
====== ======= ==================================================================
-221.8 tmo_aln correlator group 1: ``stream_mode`` to ``rr_c9[35]``
-190.5 tmo_aln correlator group 1: ``stream_mode`` to ``ir_c9[28]``
-190.2 tmo_aln correlator group 1: ``stream_mode`` to ``ir_c9[31]``
-173.7 tmo_aln correlator group 1: ``stream_mode`` to ``rr_c9[31]``
-165.6 tmo_aln correlator group 1: ``stream_mode`` to ``rr_c9[32]``
-160.4 tmo_aln correlator group 1: ``stream_mode`` to ``ir_c9[32]``
-150.5 tmo_bfg lane 1, cross term k=3 l=-1: ``data_s16[1]`` to
               ``basis_re_s17[16]``
-149.0 tmo_aln correlator group 1: ``stream_mode`` to ``rr_c9[30]``
-148.3 tmo_aln correlator group 1: ``stream_mode`` to ``ir_c9[34]``
-143.0 tmo_lms the one-lane tmo_bfg of its core, cross term k=3 l=+2:
               ``data_s16[5]`` to ``basis_re_s17[14]``
====== ======= ==================================================================

The next measures are a copy of ``stream_mode`` for each correlator group,
kept apart with ``keep``, and for the basis products a final add that
splits at the 17 bits that are dropped, so that the low half only forms a
carry. Further down the list are the Farrow paths from ``horner_run``
(-139.2 ps) and the digit select of ``tmo_aln_wmul`` (-138.8 ps).

The row "merged tree" is ``make synth`` on the tree that also holds the
full-precision write-back of tmo_lms_core and the new swap-queue rules. Its
ten worst paths all lie in the adaptation side:

====== ============ =============================================================
Slack  Unit         Path (start to end)
====== ============ =============================================================
-146.5 tmo_aln      coarse ``unload_left[0]`` to squarer ``im_hl_1[27]``
-127.4 tmo_aln      the same, to ``im_hl_1[26]``
-114.0 tmo_aln      the same, to ``im_hl_1[25]``
-97.5  tmo_aln      gain ``rn_re[23]`` to squarer ``re_hl_1[27]``
-94.3  tmo_lms_core one-lane basis, cross term k=1: ``data_s16[11]`` to
                    ``basis_re_s17[14]``
-93.0  tmo_aln      Farrow ``line_c3[113]`` to ``prod_im_c4[33]`` of tap 3
-89.9  tmo_lms_core MAC history ``lo_w1[16]`` to write-back ``q_j2[63]``
-89.8  tmo_aln      ``stream_mode`` to correlator group 1 ``ii_c9[32]``
-88.3  tmo_aln      the same, to ``ii_c9[33]``
-86.1  tmo_lms_core write-back ``hi_c1[58]`` to ``hi_c2[58]``
====== ============ =============================================================

The engine alone
~~~~~~~~~~~~~~~~

``make synth-unit SYNTH_UNIT=tmo_lms_core`` times the engine apart from the
rest of the adaptation side. On the tree above it missed by 96.8 ps, and its
worst paths outside the one-lane tmo_bfg were the multiply of the array, the
update lane after it and the adds of the coefficient change (tmo_lms_dc).
In the full build the path from a product register into the rounding carry
of the update lane had been the worst (-236.1 ps). Two steps were made,
the first on the update lane and the array and the second on tmo_lms_dc:

* The update lane (``tmo_lms_upd``) now takes three stages without adding a
  clock to the write of the state. U1 only shifts. It shifts the two
  products right by the step and lifts the bits below the step to the top of
  26 bits, so that the rounding carry is the carry out of a plain add. U2
  forms that carry, the low half of the new state without it and the high
  half without the low half's carry. U3 adds the carry to the low half, takes
  the high half for a carry of 0, 1 or 2 from three copies made beforehand,
  saturates, and writes both halves in the clock in which the old lane wrote
  the high half. Both halves of the state are read two clocks before their
  write.
* Each unit of the multiplier array (``tmo_lms_mul``) recodes its 18-bit
  operand ahead of the operand register, and registers each Booth select
  twice, one copy for each half of its row, with ``keep``.
* tmo_lms_dc ends the high word of its products and the three levels of
  its sums over the orders in prefix adders (``tmo_bfg_add``), after a
  carry-save level where a sum has more than two rows.

No clock was added to any phase, so the clocks per block stay as they
were, and the bit-true model is unchanged. On the tree after both steps the
unit testbench of tmo_lms_core passed against its bit-exact reference in
the simulator (with and without cross terms, and from a random start) and
in Verilator (with and without cross terms). The compiler of the
cross-term Verilator build was killed for lack of memory in ``make
test_unit_lms_core``, so that build and run were repeated alone with the
target's command. The top-level tests adp_passes,
adp_revert, adp_own, adp_abort and adp_norm passed in the simulator. The
closed loop of ``make adapt`` and the top-level tests in Verilator passed
later on the merged tree, in the run of ``make test`` in CI (``closed-loop``
and ``test_tb``), with the same adaptation figures as before.

============================ ========== ========= ======= ========= ==========
Run                          Unrepaired Estimate  Cells   Registers Area (um2)
============================ ========== ========= ======= ========= ==========
tmo_lms_core, at the start   -96.8 ps   +30 ps    281,823 47,661    40,892
after the update and array   -87.3 ps   +9 ps     285,476 52,017    42,755
after tmo_lms_dc             -50.9 ps   +21 ps    284,773 52,017    42,766
============================ ========== ========= ======= ========= ==========

The target is not met. After the second step the worst path, and 11 of the
twenty worst, are stage-17 basis products of the one-lane tmo_bfg, from
``data_s16`` to ``basis_im_s17`` or ``basis_re_s17`` (-50.9 ps). The worst
of the engine's own paths are the low word of tmo_lms_dc, from the rounding
constant ``half_p2`` to ``carry_j1`` (-35.4 ps, three of the twenty), and
the select of the high half in U3 of the update lane, from ``lo_u2`` to
``hi_t`` (-20.8 ps, six of the twenty). The multiplier array has left the
twenty worst paths there, but synthesized alone it misses by 55.6 ps
(``make synth-unit SYNTH_UNIT=tmo_lms_mul``, 79,597 cells), from the
operand ``y_q``, which feeds both multiples of all nine rows, to the top
bits of ``prod_q``. The next measures would be a copy of ``y_q`` for each
half of the rows, a prefix adder for the low word of tmo_lms_dc, and in U3
a carry of the low half decided from flags of its top values that U2 sets.
=======
Third step on tmo_bfg
~~~~~~~~~~~~~~~~~~~~~

On the release tree ``make synth-unit SYNTH_UNIT=tmo_bfg`` gave -174.4 ps,
and the basis products were not its only misses. W5 (-174.4 ps to
``pow5_s15[33]``), W4 (-170.7 ps), the cross and tap-0 basis products
(-170.4 to -132.8 ps) and W2 (-134.7 ps) all began at an operand register
that drove about 20 pins, through an inverter of as many, so some 700 ps
passed before the first compressor. A final add that splits at the dropped
bits would not have touched that, so we took the load off those registers:

* The sample of every basis term is recoded at stage 16, and the envelope
  and a root copy for W3, W5 and W6 at stages 13 and 14, each a stage ahead
  of its product (``tmo_bfg_recode``). The products take their digit selects
  from registers (``tmo_bfg_booth``). The recoders sit beside shorter logic
  in those stages, and no multiply moves.
* W2 and W4 are squares of pair products (``tmo_bfg_sq``). The pair
  x_(i-1) x_i is moved one column up, and x_i is put as x_i & ~x_(i-1), so
  W4 has 9 rows in place of 10. Odd and even columns read separate copies of
  the operand.
* Every select and every power word of a Booth product is registered twice.
  A select copy drives one half of its row and a word copy the rows of half
  the digits, so that no register drives more than about ten pins.

A first try with the early recoding and squares of 10 rows, but without the
moved pairs and the copies, gave -66.5 ps, with W4 and then the negate
selects of W6 and of the basis products on the worst paths. With all three
measures tmo_bfg alone meets the clock with an ideal clock, and its worst
path is the first CORDIC iteration. The copies cost 4,042 registers and 9% of area.

=============================== ========== ======== ========= ========= ==========
Run                             Unrepaired Estimate Cells     Registers Area (um2)
=============================== ========== ======== ========= ========= ==========
tmo_bfg alone, release tree     -174.4 ps  +13 ps   89,896    10,572    12,547
tmo_bfg alone, first try        -66.5 ps   +12 ps   89,059    11,326    12,415
tmo_bfg alone, third step       +21.5 ps   +97 ps   90,810    14,614    13,632
=============================== ========== ======== ========= ========= ==========

Each row is ``make synth-unit SYNTH_UNIT=tmo_bfg`` on the tree named. The
full build was not synthesized again after this step.

Aim of the layout estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis builds for the period only until its estimate after layout meets
it, and then trades what is left for area. With the estimate aimed at the
whole period, the merged tree of the three steps above (tmo_bfg, tmo_aln
and tmo_lms_core) missed by 251.0 ps with an ideal clock while its estimate
met the clock by 2 ps, so the paths that were mended handed their slack to
others. ``SYNTH_AIM`` in ``syn/asap7.mk`` now aims the estimate at 92% of the
period, for ``make synth``, ``make synth-unit``, ``make gls`` and the
synthesis of every ``make pnr`` unit. The period and the constraints are
unchanged.

==================================== ========== ======== ======= ========= ==========
Run                                  Unrepaired Estimate Cells   Registers Area (um2)
==================================== ========== ======== ======= ========= ==========
full build, aim 100%                 -251.0 ps  +2 ps    802,413 134,959   136,918
full build, aim 92%                  +1.2 ps    +190 ps  809,656 134,959   137,567
full build, aim 92%, present tree    -158.8 ps  +166 ps  808,289 134,959   137,412
tmo_bfg alone, aim 92%               +55.2 ps   +199 ps  90,430  14,614    13,615
tmo_cnv alone, aim 92%               -32.9 ps   +257 ps  327,117 46,440    50,469
tmo_aln alone, aim 92%               +47.9 ps   +168 ps  85,637  12,233    12,146
tmo_aln alone, aim 92%, present tree +16.0 ps   +137 ps  85,352  12,233    12,099
tmo_lms_core alone, aim 92%          +123.8 ps  +146 ps  290,865 54,044    43,909
==================================== ========== ======== ======= ========= ==========

The full build rows are ``make synth`` and the others ``make synth-unit
SYNTH_UNIT=<unit>``. The 92% rows are of the tree before the last RTL change,
and the rows marked present tree of the tree after it. That change touched
only tmo_aln_wmul, whose product-order table it wrote once as a function,
with the same logic, and tmo_bfg, tmo_cnv and tmo_lms_core alone were not
synthesized again after it. Yet the full build went from +1.2 ps to
-158.8 ps with an ideal clock, now on paths from the input port
``s_axis_tx_tvalid`` into the swap queue of tmo_in (see the README's known
issues), so the margin that the aim leaves is not stable. The 100% row is of
the tree before the 92% rows, whose alignment products had their own copy of the
Booth rows that they now take from tmo_bfg, with the same logic. The aim costs 0.9% of cells and
0.5% of area on the full build. tmo_cnv alone misses only on paths from its
input port ``bfg_terms_s18``, whose budget in a build of the unit alone is a
third of the period, while in the full build that port is a register of
tmo_bfg. Every layout of ``make pnr`` in the README was synthesized with
the aim set.

Gate-level simulation
---------------------

``make gls`` runs the flat netlist of synthesis (``build/synth/tmo_dpd.v``)
in the simulator with the platform's functional models of the ASAP7 RVT
cells, the five ``*_RVT_TT_*.v`` files of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. The runs are four-state and
start from X. The specify blocks and timing checks of the cells are left
out, so every cell switches in zero time and the runs check function, not
timing. Gate-level simulation is not part of CI.

The netlist is reused when it is newer than every file of ``rtl/``.
Otherwise the target first synthesizes the flat build alone into
``build/synth/``, without the unit build of ``make synth``, on
``SYNTH_THREADS`` threads (every core by default). ``GLS_BUILD``
names the build (``full`` by default). A netlist whose ``summary.txt`` gives
other parameters is refused, because the testbench learns the build from its
own parameters.

============== ==============================================================
Run            What it runs
============== ==============================================================
``compile``    the netlist alone, ended at time zero, for the compile time
               and memory
``xstart``     the start from X (Top-level test plan, Gate-level runs)
``xstart_rtl`` the same test on the RTL
``latency``    the top-level test ``latency`` on its seed of ``make test``
``random``     the top-level test ``random`` on its seed of ``make test``
============== ==============================================================

``GLS_JOBS`` runs (3) go at a time, each on ``SIM_GL_THREADS`` simulator
threads (2), into ``build/gls/<run>/``. Each folder holds ``run.log``, the
exit code and ``time.txt`` (seconds and peak memory in kB, from
``/usr/bin/time``). A run passes with exit code 0 and a summary line with
``result=PASS``, and a run stopped after ``GLS_TIMEOUT`` seconds (3,600)
fails. The target prints a table, keeps it in ``build/gls/results.txt`` and
fails unless every run passed. ``make gls-<run>`` makes one run.

The top-level tests run in ``tb_top``, which instantiates the netlist
without parameters when ``TB_GATE_LEVEL`` is defined.
``dv/gls/gls_tb.f`` leaves out the bound checkers and ``tb_adp_probe``,
which look at nets inside the RTL that the flat netlist no longer has. It
defines ``TB_GATE_LEVEL``, with which the model takes the engine's open
steps (capture arm, first coefficient write, push request) on its own clock
counts instead of following the probe. A test that runs the engine could
then differ from the design in those clocks without a fault in either.
``latency`` does not start the engine, and ``random``, which writes the
adaptation window now and then at random, passed.

The netlist holds four ``fakeram7_2048x39`` macros for the capture RAMs. The
platform's model of the macro ORs a write into the old word and drives X on
its read data in a clock without an access, so it does not behave as the
array of ``tmo_ram_sp`` that the RTL runs use. ``dv/gls/fakeram7_2048x39.v``
stands in for it with the behaviour of that array: a write replaces the
word, and the read data holds until the next read. The runs therefore
cannot show a read of RAM data in a clock where a real macro would no
longer hold it.

Measured by ``make gls`` on the netlist of the full build of this release
(808,289 cells, 134,959 registers, synthesized with the estimate aimed at
92% of the period, by ``make synth`` on a clean clone), three runs at a
time, on the 8-core machine beside a ``make pnr`` run:

============== ======= ====== ======= =======
Run            Clocks  Result Seconds Peak MB
============== ======= ====== ======= =======
``compile``    0       pass   4       946
``xstart``     570     pass   4       1,085
``xstart_rtl`` 570     pass   2       382
``latency``    2,418   pass   20      1,485
``random``     40,564  pass   67      1,634
============== ======= ====== ======= =======

The whole target took 70 seconds with the netlist in place. On the netlist
before the last change to tmo_aln_wmul (809,656 cells), beside a CI run,
random took 622 seconds.

On an earlier netlist (790,539 cells) the whole target took 233 seconds
with the netlist in place, and random 212. Synthesis of a missing netlist, made by ``make gls-netlist`` into a new
folder (``GLS_NETLIST``) with ``SYNTH_THREADS=3``, took 394 seconds and
2.8 GB and gave the same cell and register counts. ``make gls-compile`` on
its own took 7 seconds and 922 MB. Neither the simulator's Verilator-compatible mode nor the netlist
of the build without the adaptation side was needed. The seconds include the
compile of the netlist and, for the top-level tests, of the C++ model.

Formal proofs
-------------

``make formal`` runs the proofs listed in ``dv/formal/proofs.tsv``, three at a
time (``FORMAL_JOBS``), each in ``build/formal/<proof>`` with its log beside
it. ``PROOFS="lock bank"`` runs a subset. Each proof is one task of a
SymbiYosys file in ``dv/formal``, and its harness ``tmo_fv_<name>.sv``
instantiates the unit under proof by its ports, drives every input freely
and states the rules of the units around it as assumptions. A proof that
needs a smaller size sets a parameter that the RTL already has. No proof
changes the RTL or reads a copy of it, and only the latency proof leaves a
unit out (see below).

The run prints one line per proof with its name, engine, depth (``bounded N``
for a bounded model check of N clocks from reset, or ``unbounded``), the
verdict and the time, and ends with ``formal: N passed, N failed`` and the
time of the whole run. Only a
proof that SymbiYosys reports as ``PASS`` passes. A failed assertion, an
undecided induction, an error in any step, a missing tool and a run longer
than ``FORMAL_TIMEOUT`` (900 s) are failures, and the target then exits
non-zero. The engine and depth are read from the ``.sby`` file itself, so the
line always names what ran.

The harnesses keep to what Yosys proves: immediate assertions and
assumptions inside ``always`` blocks, with registers of the harness for any
history. Each property is written again as concurrent SVA in a bound checker
in ``dv/checkers``, where the simulator and Verilator check it in the tests
(see Top-level test plan, section Formal proofs). The queue and lock
harnesses keep the logic of ``tmo_swq`` and are read by Yosys' own Verilog
frontend. The others are read by ``read_slang``, which gives a function that
is called from several processes (``below`` in ``tmo_swq``) one set of
conflicting drivers. The latency proof therefore reads ``tmo_swq`` as a black
box, deletes the instance and leaves its outputs free in every clock. This is
sound because the free outputs take every value the queue can give, so a
proof that passes with them passes with the queue in place. The frontend also
marks some datapath registers ``keep``, and the latency script clears the
mark so that the datapath, which no property reads, leaves the model.

Each harness was checked by planting one fault in a copy of the RTL and
seeing its proof fail. Those faults are listed in the test plan and are not
kept as switches.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL with Verilator
and checks the cover points of the test plan. It builds the top-level
testbench of each build and the unit testbenches with ``--coverage-line`` and
``--coverage-user``, runs them, and reads every coverage file into
``dv/coverage/cov_report.py``. The runs and their seeds are those of
``make test``:

================== =========================================== ===============
Runs               Testbench and parameters                    Counted on
================== =========================================== ===============
top level          every test and ``rand_init``                full
top level          ``regs``, ``latency``, ``random``           nocross, noadp
lms, lms_core      ``tb_tmo_lms``, ``tb_tmo_lms_core``,        full
                   CROSS_EN=1
lms_nocross,       ``tb_tmo_lms_nocross``, ``tb_tmo_lms_core``  nocross
lms_core_nocross   with CROSS_EN=0
aln, cap           ``tb_tmo_aln``, ``tb_tmo_cap``              full, nocross
in                 ``tb_tmo_in``                               every build
csr_full,          ``tb_tmo_csr`` with the parameters of the   the same build
csr_nocross,       build
csr_noadp
csr_satcnt         ``tb_tmo_csr_satcnt``, a saturation counter  every build
                   four bits wide
================== =========================================== ===============

Verilator places a point on every statement block and on each outcome of a
decision. We key each point by file, line, column and kind, so the instances
of a module and the runs add to one point, and only files in ``rtl/`` count.
A build's points are those of its top-level testbench, and a unit run adds
its hits to the points with the same key. The overall figure takes every
point of the three builds and counts it as hit when any build hit it.

* A line is a source line inside the span of at least one point. It is hit
  when any point over it was hit.
* A branch is every point other than a plain block: the taken and the not
  taken side of each ``if`` (an ``if`` without ``else`` included), each arm
  of an ``else if`` chain, each ``case`` item including ``default``, and both
  sides of each ``?:``.

The requirements' figure is 90% of the lines and 90% of the branches, on
each build and overall. Points that cannot be reached are listed in
``dv/coverage/exclusions.txt``. A record there names the file, the builds,
the point kinds and a pattern in the source line, never a line number, so
that it follows the code as it moves, and it gives its reason. An excluded
point that is hit fails the target, and a record that matches nothing is
reported.

The target fails when a build or run fails, when a coverage file is missing
or holds a line that cannot be parsed, when a build has no top-level run,
when a figure is under its target, and when a cover point of the test plan
is not hit or not counted. The cover points are read from the table in the
test plan and counted from the full build's top-level runs.

The report is ``build/coverage/report.txt``, with the figures per build and
per file and the exclusions applied. ``uncovered.txt`` lists every point not
hit with its source line, and ``cover_points.txt`` the count of each cover
point.

A run that fails for a known issue can be left out with ``COV_KNOWN_FAIL``
(``full:regs`` for a top-level test, ``unit:lms_core`` for a unit run). The
target then prints the runs it left out at its start, and the figures
exclude them. The list is empty.

``make coverage-report`` writes the report again from the results of the
last run, for a change of the exclusions or of the test plan.

The coverage builds are separate from those of ``make test`` and are
compiled without C++ optimization. We measured the CPU time of the full
top-level build with three compile jobs:

=========================================== ==============
Build                                       CPU
=========================================== ==============
``make test`` flags                         3.4 min
``make test`` flags and ``--coverage-line``  9.3 min
``--coverage-line`` at ``-O0``               2.1 min
=========================================== ==============

Sharing the builds of ``make test`` would have added about 6 CPU minutes to
each of its three builds, about 18 in all. At ``-O0`` the top-level runs are
six to eight times slower (``random``, ``txon`` and ``adp_own`` took 38, 7.3
and 3.6 CPU seconds against 4.7, 1.0 and 0.6 at the flags of ``make test``
with line coverage), which we estimate at 5 to 6 CPU minutes for the full
build's runs and about one for each reduced build. The separate builds at
``-O0`` thus cost about 14 CPU minutes, leave ``make test`` as it was, and
let ``make coverage`` run on its own. The unit testbenches are built at
``-O0`` too. ``COV_JOBS`` targets run at a time, each compile with
``COV_TB_JOBS`` or ``COV_UNIT_JOBS`` jobs. The two ``tmo_lms_core`` runs,
the longest chains of a build and a run, start first, then the top-level
builds.

On the shared 8-core machine, with a load of 20 to 29 from other work,
``make coverage COV_JOBS=3`` took 36 minutes (26 CPU minutes) with the full
and nocross top-level builds already in place, 21 minutes (15.5 CPU minutes)
with every build but noadp in place, and 11 minutes (13.3 CPU minutes) with
every build in place, when only the runs and the report are left. The longest chain is the
``tmo_lms_core`` unit, whose build and run at ``-O0`` took 6 and 14 minutes
there. The time on an idle CI machine has not been measured.

Layout
------

The full build has 808,289 cells (``make synth``), far above the 40,000
cells at which the requirements allow layout unit by unit, so we lay it out
that way. ``make pnr`` runs, for each unit in ``PNR_UNITS``:

* synthesis of the unit alone at the slow corner, with the stage files that
  guide the equivalence proof;
* for a shell (see Shells below), the cut of the netlist and of the proof's
  reference at the pins of its sub-units;
* the stock OpenROAD flow on ASAP7, from the synthesized netlist to the final
  layout, with the router standing in for OpenROAD;
* a report script (``syn/pnr_report.tcl``) that loads the final layout,
  extracts the routed wires and times them at both corners;
* an equivalence proof of the routed netlist against the unit's RTL.

The flow's settings are in ``syn/config.mk`` under the flow's own variable
names, and the make rules in ``syn/pnr.mk``. The constraints are those of
``syn/tmo_dpd.sdc``, which every unit shares with the full build. Layout is
not part of CI. ``make pnr`` lays out the units one after another, and
``make -jN pnr`` lays out N at a time. The flow inside each runs its own steps
one at a time in both cases.

Units
~~~~~

``PNR_UNITS`` holds every unit that has a layout target by default
(``PNR_ALL_UNITS``), and ``pnr-<unit>`` lays out one of them:

* ``tmo_in``, ``tmo_out``, ``tmo_csr``, ``tmo_div`` and ``tmo_cap`` whole;
* ``tmo_cnv`` as ``tmo_cnv_slice`` with eight terms (the largest slice), the
  cross-slice tree ``tmo_cnv_tree`` (14 rows of 40 bits, stages 23 and 24)
  and ``tmo_cnv_bank`` with 28 of its 47 terms;
* ``tmo_bfg`` as ``tmo_bfg_lane``, one lane with cross terms;
* the sub-units of ``tmo_aln``: ``tmo_aln_sq``, ``tmo_aln_wmul``,
  ``tmo_aln_coarse``, ``tmo_aln_farrow``, ``tmo_aln_pow8``,
  ``tmo_aln_corr3``, ``tmo_aln_err``, ``tmo_aln_fine`` and ``tmo_aln_gain``;
* the sub-units of ``tmo_lms``: ``tmo_lms_regs``, ``tmo_lms_seq`` and
  ``tmo_lms_wb``;
* the sub-units of ``tmo_lms_core``: ``tmo_lms_pre``, ``tmo_lms_ldl``,
  ``tmo_lms_dc`` and ``tmo_lms_mul`` with 16 of its 64 units, and the parts
  of ``tmo_lms_mac``: ``tmo_lms_upd`` (three terms), ``tmo_lms_pred`` and
  ``tmo_lms_wsum`` (six products);
* the shells of ``tmo_dpd``, ``tmo_adp``, ``tmo_aln``, ``tmo_bfg`` (two
  lanes), ``tmo_cnv``, ``tmo_lms_core`` and ``tmo_lms_mac``, each named
  ``<unit>_shell``.

Each unit takes the parameters of its instance in the full build, or of its
largest instance where there are several. A unit is shrunk only where it is
above 40,000 cells, and only to a size that keeps every kind of path it has:

* ``tmo_cnv_bank`` has 47,292 cells with 47 terms
  (``make synth-unit SYNTH_UNIT=tmo_cnv_bank``) and grew to 62,273 in a
  layout of older RTL (``make pnr``). With 28 terms it keeps both lanes, both banks, both write ports,
  the split address decode (three full groups of eight and part of a
  fourth) and every per-term path. Only the read-back multiplexers are
  narrower, 56 entries in place of 94.
* ``tmo_lms_mul`` has 79,597 cells with 64 units
  (``make synth-unit SYNTH_UNIT=tmo_lms_mul``). Its units are alike, each
  its operand registers, a product and a register, and share nothing, so
  16 of them stand for the rest.

``tmo_lms_core`` (290,865 cells) and ``tmo_lms_mac`` (114,316 cells, both by
``make synth-unit``) have no parameter that shrinks them and keeps their
structure, so they are laid out as their parts and their shells. The
slice of eight terms stands for the twelve slices of ``tmo_cnv`` (six a lane,
of eight terms or fewer), the update of three terms and the weighted sum of
six products for the smaller instances of their modules, one lane of
``tmo_bfg`` for its three (two at the top, one in ``tmo_lms_core``), and the
shell of the two-lane ``tmo_bfg`` for that of the one-lane one. ``tmo_lms``
holds no cell of its own, only wires between its sub-units, so it has no
shell. Only the full build is laid out.

Shells
~~~~~~

A unit laid out as its parts also holds logic outside them: the reset
synchronizer of the top, the glue of ``tmo_adp``, the sequencing of
``tmo_aln``, the histories and cross-term operands of ``tmo_bfg``, the final
adds and rounding of ``tmo_cnv`` (stages 25 to 27), the operand FIFOs of
``tmo_lms_core`` and the operand steering of ``tmo_lms_mac``. Its shell is
that logic alone, laid out as a unit of its own:

* Synthesis reads the unit with the modules of ``PNR_BOXES_<unit>`` as black
  boxes, one box for each set of parameters, and the proof's reference is
  written with the same boxes.
* ``syn/pnr_cut.py``, run in Yosys, turns every pin of every box into a port
  of the shell, an input pin into an output and an output pin into an input,
  and drops the boxes' clock pins. A port whose every bit is a bit of an input
  or a constant is only a wire, such as a bus from one sub-unit to the next
  or a top-level port that goes straight to a sub-unit. It is left out of the
  layout, and an input that then feeds nothing goes too. An output that
  shares its net with an input or with another output gets a buffer, since
  neither the layout nor the proof reads an alias of two ports.
* The shell is laid out, timed and reported as any unit, and its ports get
  the same budgets, a third of the period on each side.
* Before the proof, ``syn/pnr_cut.py`` puts the ports that were left out back
  on the routed netlist as the same wires, and cuts the reference at the same
  pins. The proof then compares every pin of every box and every port of the
  unit. On the shell of ``tmo_aln``, a routed netlist with two of those wires
  swapped was shown not equal (exit 1).

A shell has few cells and many ports, because it sits between sub-units
with wide buses: 1,573 cells and 1,636 port bits in ``tmo_aln``, 21,697 and
21,684 in ``tmo_lms_mac`` (synthesis, and the cut's log). Its die is sized by
its edge, not by its cells, so the shells are placed at core utilizations of
1% to 10% (``PNR_UTILIZATION_<unit>``), those of ``tmo_bfg``,
``tmo_lms_core`` and ``tmo_lms_mac`` with a pin on every track, and that of
``tmo_lms_mac`` with its pins on M4 to M7 (``PNR_PIN_LAYERS_H_<unit>`` and
``PNR_PIN_LAYERS_V_<unit>``). On M4 and M5 alone (a first attempt, ``make
pnr-tmo_lms_mac_shell`` with the flow's own hold repair) its core was 378 um
on a side, its clock tree nine levels deep (228 ps at the fast corner), and the
hold buffers that its input bits then needed lay on the nets that also
carry its paths from input to output, which met setup by 0.7 ps and missed
hold by 71.4 ps at the fast corner. With four pin layers its core is 189 um
on a side. The shell of ``tmo_cnv`` with a pin on every track had 826 cut
spacing violations on V3 at its left edge, so its pins keep every second
track on a die of 1.5% utilization.

``tmo_cap`` holds the four capture RAMs, each a ``fakeram7_2048x39`` macro of
the platform, whose LEF and Liberty the flow reads only for that unit. The
macro's Liberty has one corner, so both corners read the same file.
``PNR_TOP_<unit>``, ``PNR_PARAMS_<unit>`` and ``PNR_MACROS_<unit>`` give a
unit's module, parameters and macros, and ``PNR_UTILIZATION_<unit>`` and
``PNR_DENSITY_<unit>`` its core utilization (40% by default) and placement
density (0.60). ``PNR_PINS_<unit>`` adds options to the pin placement.
``make pnr`` lays out one unit at a time, and each flow takes three threads
(``PNR_THREADS``). In the ``make pnr`` run of the README's table, beside a
CI run at a load of about 9 to 15, one unit's layout took 40 to 188
seconds, synthesis up to 12 seconds more and the proof up to 54, and the
whole run 3,735 seconds.

The pre-pass, the coefficient change and the prediction of ``tmo_lms_core``
sit between its sequencer and its multiplier array and have 7,261, 8,050 and
2,774 port bits (``make pnr``, the pin placement's log). At every second track the die edge of their size holds too
few of them, so their pins take every track, and ``tmo_lms_pre`` and
``tmo_lms_dc`` are placed at a core utilization of 18% and 25%. Their dies
are therefore sized by their ports, and their wires to the ports are longer
than they would be in the full build.

The product inputs of ``tmo_lms_pre`` and ``tmo_lms_pred`` (2,604 and 2,688
bits) need several hold buffers each, more than the flow's repair after the
clock tree may add. The repair stopped at 4,185 and 2,789 buffers with about
1,500 ends still missing, and both units then missed hold at both corners
(by up to 106 ps), ``tmo_lms_pre`` setup as well by 0.7 ps. For these two
units ``syn/pnr_hold.tcl`` repairs hold once more after the clock tree, with
a budget of 100% of the cells (``PNR_HOLD_BUFFERS_<unit>``). That added
4,850 and 5,953 buffers in an earlier run, which count in the table's cells,
although the full build would not need most of them (see the port delays
below). ``tmo_cap`` and the shells of ``tmo_bfg``, ``tmo_cnv`` and
``tmo_lms_mac`` take the same second repair. ``tmo_cap`` missed hold at the
fast corner by 17.4 ps without it, when its repair stopped at its limit of
1,593 buffers, and the shells of ``tmo_bfg`` and ``tmo_cnv`` by 90.2 and
57.0 ps.

Corners and constraints
~~~~~~~~~~~~~~~~~~~~~~~

Layout repairs timing against the slow corner (WC, SS cells) and times both
WC and the fast corner (BC, FF cells). Every data port has a maximum delay of
a third of the period (671 ps) and a minimum of 20 ps, in and out. The clock
of 2,034 ps carries 60 ps of setup and 20 ps of hold uncertainty.

Note that the port delays count from the ideal clock edge, while the unit's
registers see the clock after its own tree, up to 62 ps in ``tmo_div``,
161 ps in ``tmo_cnv_bank``, 224 ps in the shell of ``tmo_lms_core`` and
292 ps in ``tmo_cap`` at the slow corner (the paths of the setup and hold
reports of ``make pnr``).
At the top the neighbouring registers sit on the same tree. A unit laid out
alone therefore times its input paths about one tree latency too short, which is pessimistic
for hold and optimistic for setup, and its output paths the other way round.
In ``tmo_cap`` the input hold paths missed by up to 238 ps until the start
index and count were loaded straight from the ports into registers with no
logic in front, and its hold repair now needs a second pass with a larger
budget (see above), as do ``tmo_lms_pre``, ``tmo_lms_pred`` and the shells
of ``tmo_bfg``, ``tmo_cnv`` and ``tmo_lms_mac``, which need thousands of hold
buffers on their inputs that the full build would not. Against that, a third of the period is more than a neighbour
needs that drives the port straight from a register, as the multiplier array
does for the engine's sub-units. Which of the two wins on a given path is
not known until the units are laid out together, and the worst setup path at
the slow corner of 29 of the 35 units laid out starts or ends at a port.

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
``make pnr-table`` prints the table again from ``build/pnr/``, and with
``PNR_TABLE_ARGS=--rst`` as a reStructuredText table with grouped digits, as
the README holds it.

Files
~~~~~

Each unit writes into ``build/pnr/<unit>/``:

=================== ==========================================================
Folder or file      Contents
=================== ==========================================================
``synth/``          the unit's netlist, synthesis reports and stage files
``ref/``            the RTL written flat for the proof
``cut/``            a shell's netlist (``shell.v``), the ports left out
                    (``record.json``), its reference (``ref/``), its routed
                    netlist with those ports back (``routed.v``) and the log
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
that list once its own tests pass and every row of it is killed, proved
equivalent or waived. The list holds ``tmo_in``, ``tmo_bfg``, ``tmo_cnv``,
``tmo_csr``, ``tmo_aln``, ``tmo_lms`` and ``tmo_lms_core``, whose one survivor
(m27) is waived. ``tmo_out``, ``tmo_cap``, ``tmo_div`` and ``tmo_adp`` have
no row yet.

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
builds a pair of the mutated file's module, the original and the mutant on
the same inputs, and SymbiYosys proves that every output of the two agrees in
every clock. The proof reads only the files of the module's tree. It claims
that no port can tell the mutant from the design after a reset, from any
power-up state that the two copies share:

* both copies start in the state that an asserted reset gives, so every
  register with a reset holds its reset value;
* a register without a reset in either copy holds any value, the same in
  both, and the register whose reset the mutant drops holds a value of its
  own;
* from there every input, the reset included, is free in every clock.

The start state is written by the Yosys simulator with the reset asserted and
every input unknown, and each shared register is read through a multiplexer
that gives a common free value in the first clock. Undefined constants become
free values in every clock. Both only widen the claim.

The engine is ``abc scorr -F 3; pdr``. Signal correspondence over three clocks
merges the registers that the two copies hold alike, which settles m09 and
m11 on its own, and pdr proves whatever is left, so the proof stays
complete. ``run_mutants.py`` runs the proof in place of the row's test every
time, so an RTL change that makes the fault visible turns the row back into a
failure (``not-proved``). Proofs start first and have a wall-clock limit of
their own, ``MUTANT_PROOF_TIMEOUT`` (900 s), about six times the slowest
one-core run below, because a proof at a load far past the cores once took
three times its own time on the wall clock. A proof that runs out of it is a ``timeout`` and fails the run, as
does one that gives no answer, and every process below it is killed.

Each proof was run alone on one core twice (``taskset -c N python3
dv/mutants/prove_equivalent.py --id m09``), on this 8-core machine while its
load average stood between 20 and 68. The earlier
formulation started the copies apart from any power-up state, held the reset
in the first clock and ran ``abc pdr`` alone. It ran out of the test limit
once on CI. At a load average near 70 the wall clock of a proof was seen at
three times its process time, so the limit leaves less room on a machine
that busy.

======  ==============================  =================  ======================
Proof   Formulation                     Wall clock, s      SymbiYosys process, s
======  ==============================  =================  ======================
m09     earlier, ``abc pdr``            563, 420           442, 309
m11     earlier, ``abc pdr``            557, 385           437, 277
m09     reset state, ``scorr -F 3``     146, 152           103, 111
m11     reset state, ``scorr -F 3``     143, 159           107, 113
======  ==============================  =================  ======================

``make mutants MUTANT_UNITS=tmo_in MUTANT_JOBS=1``, the one-job run of a
2-core machine, took 317 s and 263 s in two runs for the seven rows of
``tmo_in`` on the same loaded machine, with the proofs of m09 and m11 first
(154 and 139 s, then 127 and 118 s). A
planted fault that is visible (m05, a dropped reset of ``chk_valid_c2``) was
run through the same proof as a check of the formulation and failed with a
trace in 328 s, since signal correspondence takes longer when its candidates
are refuted.

The results of the current table are in ``dv/mutants/results.tsv``. Every row
of ``tmo_in``, ``tmo_bfg``, ``tmo_cnv``, ``tmo_csr`` and ``tmo_aln`` is killed
by its test, except m09 and m11, which drop the reset of a register that is
always loaded before it is read and are proved equivalent.

Of the rows of ``tmo_lms`` and ``tmo_lms_core``, m19 and m25 were not killed
at first and are now:

* m19 (``tmo_lms_regs.v``) drops the reset of ``copy_peak_frac``, which drives
  ``lms_peak_frac`` from reset to the first arm. The unit testbench now checks
  that port after reset, where the flop starts unknown.
* m25 (``tmo_lms_seq.v``) holds ``go_run`` low after whitening, so the core
  is never started for the LMS passes. The unit testbenches of ``tmo_lms``
  and ``tmo_lms_core`` now stop as a failure once a block runs past the
  specification's 150,000 clocks, so the run ends in seconds.

One row is waived (``dv/mutants/waived.tsv``):

* m27 (``tmo_lms_ldl.v``) drops the reset of ``op_oj``, which is set from
  ``order_j`` before any operation reads it, and survives the random start.
  The proof above can be stated for this module, since the copies share the
  start of every register without a reset (3,793 bits each). The proof
  tool's own flow stops on undefined constants that the gate mapping of this
  module leaves, so for these tries the pair was mapped to gates in the
  script first and those constants were made free, a step that would add
  about 50 s to the proofs of m09 and m11 and is left out of the script. The
  miter then holds 7,586 flops and 283,452 AND nodes. It ran 22 minutes on
  one core without an answer (7 to build the miter, 15 in signal
  correspondence) and was stopped. A second try read the undefined constants
  as zero and ran latch correspondence first. That merged only 9 of 7,591
  latches, because an induction step may start where ``op_oj`` differs and
  every register that it reaches then differs too, and pdr ran out of the
  try's 25 minutes. The row is not listed as equivalent.

CI
--

``.ci/run`` installs NumPy and SciPy, checks that the tools are on ``PATH``
and then runs three phases:

* ``make -k lint test elab``, the test command of the README;
* ``make coverage``, with ``make formal`` beside it;
* ``make mutants``.

The proofs run three at a time, so beside coverage they take cores that
would otherwise sit idle while its last long runs finish. The script prints
the proof log once both are done, the test, coverage, proof and mutant
summaries and the time of each part. It fails when any part fails and when a
summary line is missing. Lint and synthesis lint were tried beside the tests
too, in a make of their own, but then CI would no longer run the test
command of the README as one call, so they run in it, ahead of and behind
the tests.

The job settings below are make variables, so CI on another machine can
set them on the command line.

================= ================ ============================================
Variable          Default          What runs at a time
================= ================ ============================================
``TEST_JOBS``     cores            test targets
``TB_JOBS``       cores            top-level runs, and the compile jobs of each
                                   top-level Verilator build
``HARNESS_JOBS``  cores            compile jobs of each harness build
``LMSC_JOBS``     2                ``tmo_lms_core`` unit runs
``COV_JOBS``      cores            coverage builds and runs
``COV_TB_JOBS``   3                compile jobs of a top-level coverage build
``COV_UNIT_JOBS`` 2                compile jobs of a unit coverage build
``FORMAL_JOBS``   3                proofs
``MUTANT_JOBS``   half the cores   mutants, each simulator run on two threads
================= ================ ============================================

On a 2-core machine the defaults give at least two jobs in every phase, so
we expect the wall time there to follow the CPU time. On 8 cores we expect
it to be set by the longest chains of work: the ``tmo_lms_core`` unit target
and the adaptation tests of the top-level testbench in ``make test``, and
the ``tmo_lms_core`` runs in ``make coverage``. Neither machine has been
measured.

Run time
~~~~~~~~

A clean run of ``.ci/run`` on this tree took 2,909 s on the 8-core machine,
beside a ``make pnr`` run: lint, test and elab 1,965 s, coverage 817 s with
formal (283 s) beside it, and mutants 127 s. An earlier tree took 5,056 s
beside synthesis, gate-level and long-run jobs, and 2,353 s on the idle
machine. A clean run took 68 minutes before the
parts were overlapped and the builds below were trimmed (lint, test and elab
38, coverage 12 to 15, formal 6, mutants 9 to 10). We then measured the
parts on the same machine, shared with other work at a load average of 15
to 78, with ``TEST_JOBS=2 TB_JOBS=2 HARNESS_JOBS=2`` (``TEST_JOBS=1`` for the
unit targets). At that load a job got between a tenth and a whole core,
so the table gives CPU seconds, which the load changes little, beside the
wall time. CPU seconds of a target are those of ``build/test/results.txt``
(``make test``), and those of a single run come from ``/usr/bin/time``.

================================ ========================= ====================
Target or run                    Before                    After
================================ ========================= ====================
``make lint``, ahead of the      8.5 min wall              not changed
tests
``test_unit_in``                 908 CPU s, 3,737 s        184 CPU s, 671 s
``test_unit_cap``                221 CPU s, 201 s          153 CPU s, 889 s
``test_unit_csr``                not measured              183 CPU s, 1,279 s
``model-test``                   44 CPU s, 296 s           not changed
start of a top-level simulator   10.5 CPU s                4.2 CPU s
run, before its first clock
top-level ``regs``, simulator    22.7 CPU s                17.0 CPU s
C++ model library, built once    none                      10.4 CPU s
in ``make test``
================================ ========================= ====================

The top-level testbench makes 56 simulator runs, so the library saves
about 6 CPU minutes in each ``make test``. Its runs gave the same logs as
before, line for line for ``adp_norm``, and ``rand_init`` and the ``noadp``
``latency`` passed. The unit targets built without optimization pass, and
their Verilator runs count the same checks as the simulator runs (34 for
``tmo_in``, 20 for ``tmo_cap``, 691 and 687 for the two ``tmo_csr``
builds). The ``tmo_lms_core`` target with its runs two at
a time was run with its three simulator runs alone (``LMSC_RUNS``). The runs
with and without cross terms went side by side and passed (407 and 302
checks). The run from a random start state and the two Verilator runs had
not finished when this was written.

We did not measure the whole of ``make test``, ``make elab``, ``make
coverage`` or ``.ci/run`` after the changes, because at this load a run of
``make test`` alone would have taken over two hours. Where the rest of the
time goes, from the same runs and from reading the make files:

* Every top-level simulator run compiles ``tb_top`` again, about 4 CPU
  seconds with the model as a library. The simulator shares no compile
  between runs of a design with C code.
* The C++ model is compiled again by ``model-test`` (twice), ``nmse`` (once
  in each of its two builds), ``closed-loop`` (twice) and each top-level
  Verilator build of ``make test`` and ``make coverage``, about 10 CPU
  seconds each. The mutant runs of the top-level testbench still compile it
  in every run.
* ``nmse`` builds the design in Verilator twice, one after the other, and
  ``closed-loop`` a third time with VPI, although its build with cross terms
  differs from that of ``nmse`` only in its harness.
* ``make test`` and ``make coverage`` each build the top-level testbench of
  every build and most unit testbenches in Verilator, with different flags
  (see Coverage above).
* The ``tmo_lms_core`` coverage run at ``-O0`` (14 minutes in the run above)
  is the longest chain of ``make coverage``. A build of that one testbench
  with more optimization was not tried.

Top-level test plan
===================

The top-level testbench drives ``tmo_dpd`` from its ports only and checks every
clock against the bit-true model in ``dv/model`` through the C interface of
``dv/model/tmo_model.h``. The same sources run in the simulator and in
Verilator. Expected values never come from the design. Where the design and
the model disagree, the specification decides, and the case goes back to the
owner of the side that is wrong.

Testbench
---------

The testbench is ``dv/tb/tb_top.sv`` with the package ``tb_pkg`` (classes in
``dv/tb/*.svh``). Each clock is handled in fixed phases, so the testbench
never races the design:

* at the falling edge the outputs after the last rising edge are compared;
* shortly after, the tests act and the drivers set the inputs for the next
  edge;
* shortly before the rising edge every port is sampled, which gives the
  handshakes of that edge.

At every edge outside reset the model is stepped in the order its header
gives: ``tmo_model_edge`` with the stream inputs of the edge (beats and
observation beats count only where their ready was high), then
``tmo_model_write`` and ``tmo_model_read`` for the AXI4-Lite transfers
accepted at the edge, then ``tmo_model_out``, ``tmo_model_push_resp`` and
``tmo_model_irq``. We call ``tmo_model_reset`` at every edge at which
``s_axis_tx_tready`` is low, which covers reset and the clocks of the
synchronized release, so the first model edge is the first edge at which the
block can accept a beat.

The comparisons are:

================ ==============================================================
What             Rule
================ ==============================================================
m_axis_tx        tvalid at every edge, tdata whenever valid
BRESP            every write, against the immediate response or the push verdict
RRESP, RDATA     every read; RDATA where the model marks the value exact, and
                 for live registers (STATUS, SWAP_STATUS, the counters) when
                 no beat came for 48 clocks and no write for 8 before the read
irq              whenever the model level has held for three edges, since irq
                 may follow a change by up to two clocks
latency          tvalid against the beats accepted 31 edges before, kept apart
                 from the model
reset            no output valid in reset, stream ready within four edges of
                 the release and never falling outside reset
================ ==============================================================

The model marks a read of STATUS, SWAP_STATUS or a saturation counter as not
exact when it is accepted within two clocks of an event that changes the
register, because the register may follow the event by up to two clocks. For
SWAP_STATUS the events are pushes, verdicts, firings, the start and end of a
sync check, restarts, flushes and any other change of a field (the drain
ending, for one).

A mismatch is an ``$error`` with the test, cycle, expected and seen values
(for a beat also the input beat). A test that expects a particular outcome
from the specification, such as SLVERR for a push at n+1, checks it on its own
as well, so that an error shared by the model and the design still shows.
Such a check of STATUS, SWAP_STATUS or a counter waits three clocks before
its read. A
run ends with the cover table and one ``TB_SUMMARY`` line, and exits non-zero
on any error or failed assertion. A watchdog ends a run that passes its clock
limit, and an AXI4-Lite transfer that hangs for 3,000 clocks is an error.

Stimulus comes from a seeded generator of our own, so one seed gives the same
clocks in both simulators. The stream driver makes random gaps and long
bursts of gaps, random, Gaussian-like, small and corner samples, sync pulses
(in beat clocks, in gap clocks, aimed at the beat of a given index, or
random), and tx_on runs. The AXI4-Lite master delays AWVALID, WVALID and
ARVALID at random (also apart from each other), drops BREADY and RREADY at
random, and drives junk on every payload that is not valid. Reset drops every
transfer the master holds, as a master in the same reset would. The ingress
tracker in the testbench follows the running count, sync events (rising
edges), the SYNC_LOAD timing and the host swap entries from the
specification. It only aims stimulus and
tells the cover points which case was reached.

Tests
-----

Each test is selected by ``+TEST=name`` and runs on a fixed seed. Review
cases refer to ``doc/design_review.rst``.

============= ==================================================================== ==========
Test          What it shows                                                        Review
============= ==================================================================== ==========
regs          reset value of every register, a read of every address against       --
              the model, read and write of every read-write register with
              random byte strobes, read-only registers and reserved
              addresses ignore writes, coefficient read-back sign-extended
              and zero above the built terms, SLVERR for the active bank,
              W1C with strobes, irq from STATUS and IRQ_EN, counter clear
              with any strobe
rw_same       a read and a write to one address accepted in one clock return       --
              the value before the write (CTRL, OUT_GAIN, SHIFT, TXON_DLY,
              SYNC_LOAD, a coefficient, STATUS, SAT_OUT)
swap_odd      swaps on lane 1 and lane 0, to either bank, with the count even      --
              and odd (odd SYNC_LOAD), with and without gaps, and a swap to
              the active bank
swap_wrap     swaps at 2^64-1 and 1 in consecutive beats, LEAD at 58 and           R1
              acceptance at exactly 64 ahead across the wrap, ORDER across it
push_order    n and n+1 (ORDER, SWAP_REJECTED), n and n+2 on each lane parity      R1
              firing in consecutive beats, LEAD at 63 and behind, LEAD
              before ORDER, FULL and FULL before LEAD, four entries firing in
              consecutive beats, and a verdict at the edge where the head
              fires (the queue stays full)
sync_jump     forward jump dropping entries at distances 62 and behind and         R2
              keeping 64 (SWAP_LATE, SYNC_MOVED), backward jump keeping both
              entries, a jump from a gap clock, a jump on the beat of a due
              swap (nothing fires, the entry fires later), FLUSH accepted at
              t+2 so that it removes at the edge that ends the check
              (SWAP_LATE set) and at t+1 (nothing left to drop, SWAP_LATE
              clear), and a second jump two edges later restarting the check
              with its own value
sync_reload   periodic sync that reloads the count, with swaps on the sync         R2
              beat and on the next beat, with and without gaps, and no
              SYNC_MOVED or SWAP_LATE
sync_in_check a sync moving the count 0 to 3 edges after a push is accepted,       S2
              forward (LEAD for 0 to 2, accepted at 3 and then dropped by
              the sync rule) and backward (a push late against the old count
              is accepted for 0 to 2 and refused at 3)
flush_far     a backward sync strands a host entry far ahead, a push near the      S1
              new count is refused ORDER, FLUSH removes the entry and pushes
              near the new count are accepted; with entries in consecutive
              beats, FLUSH accepted one edge before the head fires lets the
              head take effect and removes the next one, and FLUSH accepted
              at the edge where the head fires lets both take effect, since
              the second fires at the flush edge
order_rule    entries A at L + 2^63 - 10 and B 121 after it, then a                S2
              backward sync to L that drops B at t+3; a push at L + 100
              accepted at t, t+1, t+2 or t+3 is refused ORDER against A, the
              tail that the rule leaves, also when the rule acts at its
              verdict edge
sync_gap      a pulse in a gap clock applies to the next beat (COUNT_LO and        S4
              COUNT_HI), two pulses before one beat take the SYNC_LOAD value
              of the beat, a held pulse and a beat pulse apply once, a level
              held high for 12 clocks over gaps and beats is one sync, a
              reloading pulse in a gap clock sets no SYNC_MOVED, and a swap
              after a jump from a gap clock fires at its index
shadow_write  host write to the shadow bank while a swap to it is pending          --
              (SLVERR, COEF_REFUSED, bank unchanged, swap fires with the old
              contents), writes to the bank that stopped being active
              accepted 18 to 23 edges after the swap (refused up to 20),
              writes to the active bank refused
sat_bfg       full-scale peaks at shift 15 saturate the powers and count in        --
              SAT_BFG, no count at shift 0, the sixth power alone at shift
              15, clears in mid-traffic, random shifts
worst_sum     every coefficient and basis at the extreme of the real part          S5
              gives I at positive full scale (and negative for the opposite
              signs, and for the opposite corner), never a wrap of the tree
sat_cnt       SAT_CNV with a coefficient near two, SAT_OUT at gain near four,      R6
              lanes zeroed by tx_on and TX_EN still counted, counter clears
              meeting counted lanes
bypass        bypass toggled every few clocks in traffic, TX_EN, gain and          --
              shift changed with it
latency       32 clocks in bank 0, bank 1 and bypass, with no gaps, single         --
              gaps and long gaps, and the bypassed output equal to the input
              at unit gain
txon          tx_on runs and fast toggles with TXON_DLY changed among 0 to 3,      --
              254, 255 and random values
reset_mid     six resets in mid-traffic with a push, a coefficient write and       --
              a read in flight, then a write and a read posted in the first
              clock after the release; the read must be accepted at the edge
              where the readies rise and the write within two clocks of it
random        40,000 clocks: random host traffic (settings, coefficients to        --
              both banks, pushes that are valid, near the lead, late, out of
              order or five at once, flushes, syncs that move or reload,
              W1C, counter clears, reads of any address, a read and a write
              together), stream settings changed every few thousand clocks,
              and two resets
adp_own       single-block start at a far CAP_START, then a coefficient write to   --
              the shadow bank (SLVERR, COEF_REFUSED) and a push (SLVERR, reason
              BUSY, queue empty), abort by clearing ENABLE, a start refused
              (SLVERR, ADP_REFUSED) with a host swap pending and again while
              the old bank drains, both banks unchanged
adp_txon      tx_on falls in the middle of a single-block capture, rejected with   --
              reason TXON (ADP_STATUS, REJ_TXON, BLK_REJECTED), no ADP_DONE,
              both banks unchanged
adp_bypass    BYPASS set for 20 clocks inside the capture, rejected with reason    --
              BYPASS, both banks unchanged
adp_gap       one clock without a beat inside the capture, rejected with reason    --
              TX_GAP, both banks unchanged
adp_sync      a sync pulse with the capture armed, rejected with reason SYNC,      --
              both banks unchanged
adp_zero      an all-zero downlink block, rejected with reason POWER, both banks   --
              unchanged
adp_low       a constant downlink block with I and Q of 73 (10,658 LSB^2, just     --
              under -50 dBFS), rejected with reason POWER, both banks unchanged
rand_init     the random test for 8,000 clocks, started from a random state        --
              of ``tmo_dpd``
============= ==================================================================== ==========

Every test runs on the full build (CROSS_EN=1, ADP_EN=1). ``regs``,
``latency`` and ``random`` also run on CROSS_EN=0 and on ADP_EN=0. The
model's adaptation side is enabled wherever ADP_EN is set. The ``adp_`` tests
keep the stream free of gaps and the observation beat valid in every clock,
so that only the fault they place can reject the block.

Checkers
--------

``dv/checkers/tmo_dpd_chk.sv`` is bound to ``tmo_dpd`` and sees only its
ports.

========================= ========================================================
Assertion                 Rule
========================= ========================================================
a_latency                 m_axis_tx_tvalid at edge t+32 equals a beat accepted at t;
                          reset empties the history
a_out_known               tvalid known, and tdata known while valid
a_ready_low_in_reset      every ready low from the second edge in reset
a_valid_low_in_reset      m_axis_tx_tvalid, BVALID and RVALID low in reset
a_ready_holds             s_axis_tx_tready never falls outside reset
a_ready_pair              the two stream readies are equal
a_irq_known               irq known outside reset
a_write_ready_pair        AWREADY equals WREADY
a_write_ready_needs_both  AWREADY only with AWVALID and WVALID
a_one_write, a_one_read   no accept while a response is outstanding
a_bvalid_after_write      BVALID only after an accepted write, RVALID likewise
a_bresp_stable            BVALID and BRESP hold until BREADY, RDATA and RRESP
                          likewise
a_bresp_legal             only OKAY and SLVERR, on both channels
========================= ========================================================

The reset assertions wait for a second edge in reset. A register behind the
reset synchronizer that starts low sees no falling edge in simulation, so it
clears only at the first clock, which a random start state shows. The
testbench holds ``rst_n`` low from time zero for the first five edges, so
every checker sees reset before the first release.

The unit checkers ``tmo_in_chk.sv``, ``tmo_bfg_chk.sv``, ``tmo_cnv_chk.sv``,
``tmo_out_chk.sv`` and ``tmo_axil_chk.sv`` are listed by name in
``dv/tb/tb.f``, so every top-level run binds them and a missing one fails the
build.

Cover points
------------

The points are counted by name in every run and printed in its cover table.
The covergroups of ``dv/tb/tb_coverage.svh`` sample the same events, and
Verilator reports them (``--coverage-user``). ``make coverage`` reads the
names from the table below, sums their counts over the full build's
Verilator runs, and fails if any point is not hit or not counted.

========================== =====================================================
Point                      Event
========================== =====================================================
swap.lane0, swap.lane1     a swap fired on lane 0 or lane 1
swap.odd_count             a swap fired on a beat with an odd lane-0 index
swap.next_beat             swaps fired in consecutive beats
swap.wrap                  a swap fired on the beat at 2^64-2 or 0
swap.late_drop             a moving sync dropped an entry
reject.full, reject.lead,  SWAP_STATUS showed the reason after a rejected push
reject.order
sync.moved_beat,           a sync moved the count, pulsed with the beat or in a
sync.moved_gap             gap
sync.reload_beat,          a sync reloaded the running count, pulsed with the
sync.reload_gap            beat or in a gap
sync.multi_pulse           several pulses before one beat
sync.move_in_push_check    a sync moved the count while a push was in its check
sat.bfg, sat.cnv, sat.out  a saturation counter or STATUS bit was seen set
mode.bypass                beats in bypass
mode.bypass_toggle         bypass changed between beats
mode.tx_en_off             beats with TX_EN clear
mode.gain_above_one        beats with OUT_GAIN above 16384
mode.txon_delayed          beats with TXON_DLY not zero
gap.none, gap.one,         clocks without a beat before a beat: 0, 1, 2-3, 4-15
gap.short, gap.medium,     and 16 or more
gap.long
flush.entries              FLUSH removed host entries
axi.slverr                 a write answered SLVERR
axi.b_backpressure,        BVALID or RVALID held against a low ready
axi.r_backpressure
axi.read_write_same_edge   a read and a write to one address in one clock
axi.first_after_reset      a transfer accepted at the edge where the readies rose
reset.mid_traffic          reset asserted with beats flowing
========================== =====================================================

Line and branch coverage
------------------------

``make coverage`` measures line and branch coverage of ``rtl/`` from the
Verilator runs of this testbench and of the unit testbenches, and checks the
cover points above. Which runs count on which build, and how lines and
branches are counted, is given in the build flow notes (Build flow,
Coverage). The requirements' figure is 90% of the lines and 90% of the
branches on each build and overall. Measured by ``make coverage``:

========= =================== =================== =========
Build     Lines               Branches            Excluded
========= =================== =================== =========
full      99.9% (3280/3282)   99.2% (1451/1463)   44
nocross   99.9% (3253/3255)   99.0% (1425/1439)   52
noadp     100% (657/657)      100% (264/264)      5
overall   99.9% (3291/3293)   99.2% (1453/1465)   44
========= =================== =================== =========

All 35 cover points were hit. The exclusions are a default that a full case
makes unreachable (read group 0 of ``tmo_csr``), the defaults of the
``tmo_lms_seq`` and ``tmo_lms_wb`` state machines, whose unused codes are
never loaded, the constant function of the Farrow table, which runs only at
elaboration, and points that the parameters of one build tie off (the cross
matrix of ``tmo_lms_ldl`` and ``tmo_lms_dc`` without cross terms, the engine
inputs of ``tmo_cnv_bank`` and ``tmo_csr`` without the adaptation side).

These branches were not hit on the full build:

* ``tmo_cnv_bank``: an engine coefficient write. No top-level test takes a
  block through alignment and LMS, since the testbench model cannot follow
  the engine's write clocks from the ports, and the ``tmo_lms`` unit
  testbench holds a model of the banks in its place.
* ``tmo_lms_regs``: a rejection counter stopping at 2^32 - 1, which is not
  reached in simulation time.
* ``tmo_aln_fine``: the refined delay clamped at its maximum and minimum,
  and a wait for the divider. ``tmo_aln_gain``: the shift above S_BASE and
  a wait for the divider.
* ``tmo_lms_seq``: a count-moving sync in the clock where the lead is added
  to the sampled count, which restarts the forming, and a saturated LMS
  pass. ``tmo_lms_wsum``: a round up at the top of the range, which keeps
  the truncated value.

Without cross terms the same points are missed, together with the ``over``
limit of ``tmo_aln_far_sum`` and the right shift of ``tmo_aln_gain``.

The ``tmo_in`` unit testbench has no build parameters, so it counts on every
build. It drives engine pushes, so on the noadp build it hits points of
``tmo_swq`` whose inputs that build ties low.

Running
-------

``make test_tb`` runs every test in both simulators and every listed build,
in parallel, into ``build/tb/``. Each run prints ``PASS`` or ``FAIL`` with
its clock count, and the target ends with the cover points hit on the full
build, the merged covergroup figure from Verilator and a line
``N passed, N failed``. A run counts as passed only with exit code 0 and a
``result=PASS`` summary, so a run that crashed or never started counts as
failed. One test alone:

.. code-block:: text

   make -f dv/tb/tb.mk tb-vl-full-push_order

Not covered here
----------------

* Of the adaptation side, only host ownership and blocks rejected by the
  capture or the power check are tested at the top. A block that reaches
  LMS, engine pushes, revert entries, halts and continuous mode are not, so
  none of review cases R3, R4, R5, R7 and S3 is tested at the top yet.
* The NMSE target against the double-precision model runs in the C++ harness,
  not here.
* A saturation counter reaching 2^32 - 1 is not reached in simulation time.
* The reset of one clock domain alone does not apply, because the block has
  one clock and one reset.

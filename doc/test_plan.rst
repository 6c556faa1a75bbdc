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

The model leaves open the clocks of three engine steps: the capture arm, the
first coefficient write and the rise of the push request. ``tb_adp_probe`` is
bound to ``tmo_lms`` and copies ``lms_cap_arm``, ``eng_cf_we`` and
``eng_push_req`` from its ports into the package, they are sampled with the
other ports, and ``tmo_model_adp_step`` hands each step to the model after
``tmo_model_edge``. A step that the model does not expect is an error. The
other engine phases run on the model's nominal clock counts, so the model
marks ADP_STATUS, the result registers and STATUS as not exact while the
engine is busy, and a test that waits for a halt reads on until the design
is idle and the model has settled.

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
random), and tx_on runs. For a block that reaches the LMS, the observation can follow
the transmit input: each observation beat repeats the beat accepted
32 + ``obs_delay`` edges before (three by default), scaled by 3/4 and
compressed by ``x |x|^2 / 2^33``, which lines up only on a stream without
gaps. The AXI4-Lite master delays AWVALID, WVALID and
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
order_rule    entries A at L + 2^62 - 10 and B 121 after it, then a                S2
              backward sync to L that drops B at t+3 as beyond the FAR limit
              (SWAP_LATE); a push at L + 100 accepted at t, t+1, t+2 or t+3
              is refused ORDER against A, the last host entry that the rule
              keeps, also when the rule acts at its verdict edge
far_push      pushes exactly 2^62 ahead (accepted) and 2^62 + 1 ahead (SLVERR,     S1
              FAR, also ahead of ORDER) at a count near zero, with the lower
              half about to carry and across the counter wrap; FAR at
              2^62 + 2^32 - 1 and 2^63 - 1 ahead, LEAD at 2^63; FULL ahead of
              FAR; a backward sync that leaves an entry exactly 2^62 ahead of
              the load value (kept) or one more (dropped, SWAP_LATE)
far_order     the pushes of the case in which the queue lost its order (A at       S1
              L + 2^63 - 10 and B 121 after it) are refused FAR, and pushes
              near the count after a backward sync to L join and fire; a
              tail just below the limit refuses a push one after it (ORDER),
              and the same push joins when a FLUSH is the last write before
              it
push_syncs    a second sync that moves the count two edges after the one           S2
              that restarted a host push ends it with SLVERR and reason SYNC,
              with the first sync one and two edges after the accept edge;
              one sync alone restarts the push, which joins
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
              signs, and for the opposite corner), never a wrap of the sum
sat_cnt       zero coefficients and an input I of 32767 saturate at the output     R6, C4
              (SAT_OUT counts both lanes of every beat, no SAT_CNV), SAT_CNV
              with a coefficient near two, SAT_OUT at gain near four, lanes
              zeroed by tx_on and TX_EN still counted, counter clears meeting
              counted lanes
cnv_cancel    constant corner inputs with every power saturated, and the           C1
              output checked against the specification's arithmetic computed
              in the test as well as against the model: a = b = c = d = -2^17
              on two terms (k1 = k3 = 2^33) with the other rows of about
              2^32 to 2^33 cancelling; ties with q even and odd, positive and
              negative, after rows that cancel exactly; pairs whose product
              floors leave -1 each, so that Q falls below its tie while I
              rounds up to 16384 and saturates at the output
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
adp_err_first ERR_BOUND 0 and a continuous start: the first block halts with       R5
              reason ERROR after the pre-pass (ADP_STATUS state, halt reason, no
              revert, no previous set, ENABLE clear, BLK_ERR not zero),
              ADP_HALTED and irq, no swap, queue empty, banks unchanged
adp_revert    a continuous run whose first block passes and swaps to bank 1,       R5, R7
              with ERR_BOUND written to 0 during its capture so that the second
              block copies it: the second block halts with ERROR after a revert
              push (revert pushed, previous set), the revert fires on the beat
              of index C + 66 that the model gives it and bank 0 is active
              again, bank 1 keeps the first candidate
adp_norm      NORM_BOUND 0 and a single-block run: the candidate is formed and     R7
              dropped, halt reason NORM, COEF_NORM not zero, BLOCKS 0, no
              ADP_DONE, banks unchanged
adp_abort     a continuous run with SWAP_LEAD 8192: in the capture, the            R5
              alignment and the LMS pass a coefficient write to the shadow bank
              is refused (SLVERR, COEF_REFUSED) and a push is refused (SLVERR,
              reason BUSY), and again with the engine's entry queued; then an
              abort flushes that entry, which never fires, and bank 0 stays
              active
adp_fire_edge two continuous runs with the stream held in front of the engine's    R5
              swap index: the beat that carries it is accepted three edges after
              the accept edge of the abort write (the swap is flushed), and then
              two edges after it, the edge at which the engine answers the abort
              (the swap takes effect and bank 1 is active)
adp_gain_wr   an OUT_GAIN write 1,000 clocks into a continuous capture: the        S6
              block is rejected with GAIN_WR (counter, last reason,
              BLK_REJECTED), the engine arms again, and the next block is
              written and swapped with no halt; also run on CROSS_EN=0, where
              the engine writes 35 terms
adp_restart   ENABLE cleared in the capture, in the alignment and in the LMS       R5
              pass, each time with a new start posted at once and accepted,
              banks unchanged, then a full block to its swap with no rejection
              and no halt
adp_reset     rst_n asserted during a capture and during an LMS pass, each with    --
              a window write in flight (abandoned); after each release a read
              accepted at the edge where the readies rise, a write within two
              clocks of it and a beat accepted at that edge; reset values of the
              window, STATUS, queue and bank 1, then a full block to its swap
reset_sat     rst_n asserted for 1, 2, 5 and 8 clocks with every lane of a full    --
              pipeline saturating at the power shift (SHIFT 15 for every order),
              the convolution (a coefficient near two) and the output; after each
              release SAT_BFG, SAT_CNV and STATUS bits 4 and 5 read zero, and
              SAT_OUT counts exactly the two lanes of each beat accepted after the
              release, zero when no beat comes and both lanes of every beat of
              32767 when the same input comes again at once
adp_sync_push a continuous run with a train of 180 syncs that move the count,      A2, A3, A4, S1
              three at each spacing from 4 to 15 clocks, from the write-back of
              the first block on: syncs fall in the clocks of the engine's push
              request, between an accepted verdict and the arm, and after the arm
              with the engine's entry queued (each counted from tb_adp_probe, and
              each required), no abandoned entry fires, no push is rejected, no
              halt, the swap pushed after the train fires, and the next block is
              written and pushed
adp_peak      a single block whose observation is full-scale noise unrelated to    R4
              the downlink: rejected with PEAK (counter, last reason,
              BLK_REJECTED), PWR above the floor, no POWER or GAIN rejection,
              DELAY, GINV_RE and GINV_IM still zero since no division ran, no
              halt, banks unchanged
adp_arm_sync  starts with CAP_START behind the count and a sync pulse from one     R2, A13
              clock before to five clocks after the accept edge of the start,
              moving the count forward or back: CAP_ERROR alone, no rejection
              counted, ENABLE clear; single-block starts with a sync after the arm
              that jumps forward, jumps back and leaves the start ahead, or jumps
              on the beat two samples before the start (SYNC each time), and one
              that reloads the count on that beat (no SYNC, the block of zeros
              ends with POWER); a continuous start with a sync after the arm
              (SYNC, armed again, the next capture taken and rejected with POWER,
              no halt)
adp_rev_sync  a continuous run whose second block halts with ERROR after the first S3, T1, T2
              has swapped: syncs that move the count on every other clock from its
              pre-pass on hold the revert push in its check (state REVERT, push in
              check), an abort is accepted there and the engine stays busy, the
              stream stops with the last sync, and the revert joins, the run ends
              not halted with the revert pushed; host pushes at L + 64, L + 66 and
              L + 300 queue behind the revert entry, a sync to L moves it to
              L + 64 and drops L + 64 (SWAP_LATE, three entries left), and the
              revert and both host entries fire in turn
adp_passes    a single block with three main passes (LMS_CFG 0x703): both banks,   A7
              BLK_ERR and COEF_NORM compared with the model bit for bit, one block
              written, no rejection
adp_reason    the last rejection reason (POWER) reads back after the rejection and   --
              is cleared by the next accepted start, while that run is armed,
              after its abort and after a start that ends with CAP_ERROR
adp_sync_end  single-block starts on lane 0 and lane 1, each with one sync that     A12, R2
              moves the count on the beat that carries S + 4094, S + 4095,
              S + 4096 or S + 4097: SYNC (counter, last reason, BLK_REJECTED,
              banks unchanged) for every beat up to the one that carries
              S + 4095, which on a lane-1 start also carries S + 4096, and on
              the next beat a block written, with its results and banks
              compared with the model
adp_vsat      a single block of beats spread around zero at about a tenth of       --
              full scale, with one beat of I = 32767 and Q = 0 in the window:
              V_SAT set, the block written and compared with the model
adp_csat      a single block on a bank whose coefficients all sit at the S18       --
              limits with alternating signs, with LEAK_SHIFT 31 and NORM_BOUND
              at its maximum: C_SAT set, the saturated candidate written and
              compared with the model; also run on CROSS_EN=0
adp_gain_q47  a constant observation of -16384 (1 + j) against a window whose      A10
              sum is exactly 2^23, so that Q = 2^47: COARSE_LAG -256, DELAY
              -255.5 samples, PWR, GINV_RE and GINV_IM checked against the
              specification's arithmetic, and the block written and compared
              with the model (PEAK_FRAC 8, ERR_BOUND and NORM_BOUND at their
              maximum)
rand_init     the random test for 8,000 clocks, started from a random state        --
              of ``tmo_dpd``
============= ==================================================================== ==========

Every test runs on the full build (CROSS_EN=1, ADP_EN=1). ``regs``,
``latency`` and ``random`` also run on CROSS_EN=0 and on ADP_EN=0, and
``adp_gain_wr``, ``reset_sat``, ``adp_passes`` and ``adp_csat`` also on CROSS_EN=0. The model's adaptation side is enabled
wherever ADP_EN is set. The ``adp_`` tests keep the stream free of gaps and
the observation beat valid in every clock, so that only the fault they place
can reject the block. The tests whose blocks reach the LMS drive Gaussian-like
samples with SHIFT 0xB98542, take the observation from the loop above, and
set REFINE 0, one main pass, CAP_LEAD 64 and SWAP_LEAD 128 unless the row
says otherwise, so that a block takes about 76,000 clocks. ``adp_vsat`` and
``adp_gain_q47`` choose the sample of every beat instead, so both lanes of a
beat carry the same sample, and ``adp_gain_q47`` holds the observation at a
constant in place of the loop.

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
a_read_ready_at_release   ARREADY high in the clock where the stream readies rise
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
``tmo_out_chk.sv``, ``tmo_axil_chk.sv``, ``tmo_lms_chk.sv`` and
``tmo_adp_chk.sv`` are listed by name in ``dv/tb/tb.f``, so every top-level
run binds them and a missing one fails the build. The last two bind to
``tmo_lms`` and ``tmo_adp``, which the ADP_EN=0 build does not contain. The
assertions below on the engine's banks and queue use the ports of those
units only.

========================= ========================================================
Assertion                 Rule
========================= ========================================================
a_wr_not_locked           an engine write meets a locked bank only in the clock
                          in which the lock rises during the writes
a_wr_lock_halts           after such a write, no write and no push request until
                          the halt
a_abort_flush             a write that clears ENABLE while busy is answered with
                          eng_flush and a capture disarm in the next clock
a_abort_idle,             in that clock the engine is idle and its push request
a_abort_drops_push        low, unless a revert push waits for its verdict
a_wr_not_active           an engine write never goes to the active bank, taken
                          from the lane-1 bank tag of the latest stage-1 beat
a_wr_owned                an engine write only while the engine is busy
a_revert_one              at most one revert entry is held
a_flush_empties           after eng_flush the queue holds only revert entries
a_no_fire_after_flush     no engine entry fires after eng_flush until a new
                          engine entry joins (one clock allowed for an entry
                          that fired at the flush edge)
a_flush_drops_push        eng_push_req is low after an eng_flush that does not
                          belong to a revert push
========================= ========================================================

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
``N passed, N failed, N known failures``. A test named in ``TB_KNOWN_FAIL``
in ``dv/tb/tb.mk`` fails on a fault that has gone back to the owner of the
design. Its failed runs are listed as known failures and do not fail the
target, and a run of it that passes is listed as well.

Known failures
--------------

No test is listed in ``TB_KNOWN_FAIL`` now. ``adp_revert`` was, because
tmo_swq started the check of an engine push in the clock of its request,
against the count one beat before the accept edge, and gave the revert
entry the index C + 64 where the specification gives C + 66. The check now
starts in the clock after the accept edge, and the test passes in both
simulators.

``adp_sync_push`` was listed too. The model let a sync that moves the count
at the verdict edge of an engine push cancel an accepted verdict, and so
expected no arm pulse. The specification leaves that verdict alone, and the
engine sees the sync in the clock of its arm pulse, then disarms and pushes
again, which is what the design does. The model now follows the
specification, and the test passes in both simulators.

``adp_reason`` was listed as well. The design cleared the last rejection
reason of ADP_STATUS at an accepted start and the model kept it, because
the specification had a start clear only "the halt state and the flags".
The specification now names every field that a start clears, the last
rejection reason among them, so that ADP_STATUS describes the run in
progress while the rejection counters keep the history. The model and the
test follow it.

A run counts as passed only with exit code 0 and a
``result=PASS`` summary, so a run that crashed or never started counts as
failed. One test alone:

.. code-block:: text

   make -f dv/tb/tb.mk tb-vl-full-push_order

Gate-level runs
---------------

``make gls`` runs the synthesized netlist of the full build in the simulator,
four-state and with zero-delay cells (Build flow, Gate-level simulation). The
top-level tests ``latency`` and ``random`` run there as they are, on their
seeds of ``make test``, and are compared with the bit-true model at the
ports. The bound checkers and ``tb_adp_probe`` are left out, because they
look at nets inside the RTL. The port assertions of ``tmo_dpd_chk`` are
therefore not run on the netlist, since their file also binds a checker to
internal nets.

One further test, ``dv/gls/tb_gls_xstart.sv``, starts the netlist from X and
checks the reset of the specification (Specification, Reset):

* For three clocks every input is X, and so is every register of the
  netlist and every word of the RAM models.
* ``rst_n`` is then low for five clocks, with every valid and ready input,
  ``sync`` and ``tx_on`` low and the data inputs X. From the second clock in
  reset on, the five ready outputs and ``m_axis_tx_tvalid`` must be low.
* After the release we watch 500 clocks without transfers, with the data
  inputs still X, then send eight beats and read ID and CTRL.
* In every clock after the release no control output may be X or Z:
  ``m_axis_tx_tvalid``, both stream readies, AWREADY, WREADY, ARREADY,
  BVALID, BRESP, RVALID, RRESP and ``irq``. The stream readies must be high
  within four edges of the release and never fall, and ARREADY must be high
  whenever no read is pending.
* ``m_axis_tx_tvalid`` must equal the beat accepted 32 clocks before, so it
  stays low until the first beat comes through. The beats carry even samples,
  which the reset values pass unchanged (Specification, Convolution), and
  each output beat must equal its input beat.
* ID must read 0x544D4F01 and CTRL 0x1, both with OKAY.

``GLS_TESTS`` names the top-level tests of a run, ``latency`` and ``random``
by default. The other 22 tests listed under Tests, all but the ``adp_``
tests and ``rand_init``, each passed once on the netlist, run by ``make gls``
with their names in ``GLS_TESTS``. The ``adp_`` tests and ``rand_init`` were
not run on the netlist. Without the probe the model cannot follow the
engine's open steps, and ``rand_init`` draws a random start state for the
module ``tmo_dpd`` of the RTL.

A run of the start from X passes with exit code 0 and a ``GLS_XSTART`` line
with ``result=PASS``. The run ``xstart_rtl`` of ``make gls`` runs the same
test on the RTL. A copy of the test that never takes ``rst_n`` low failed on the
netlist from the first clock after the release, on unknown readies, valids
and responses.

Formal proofs
-------------

The proofs complement the testbench on the rules that random stimulus can
miss. swq_count and swq_watch found one such case: once the check of an
engine push started in the clock after its accept edge, a request that met
an abort in its own clock, or that the engine had already dropped, still
started a check on a withdrawn payload. tmo_swq now takes no request that
meets a flush of the engine's entries in its own clock, and starts a check
only while the request is held.

Each proof is a SymbiYosys task with its own harness in ``dv/formal``, and
``make formal`` runs them all (see Build flow, section Formal proofs). A
bounded proof checks every input sequence of the given number of clocks from
reset, and an unbounded one every reachable state. The times were
measured by ``make formal`` on the 8-core machine with three proofs at a time,
while other builds kept it at a load of about 20. The whole run took 502 s,
which is over the 8 minutes that CI allows it. An earlier run on a quieter
machine took 296 s.

================= ============= =========== ======= ===========================================
Proof             Engine        Depth       Time    Property
================= ============= =========== ======= ===========================================
swq_count         abc pdr       unbounded   36 s    Queue entries change only by a join, a
                                                    firing, a flush or the sync rule, a firing
                                                    removes exactly one, and every push gets its
                                                    verdict at the third edge after its accept
                                                    edge or its last restart. A host push that a
                                                    second moving sync meets ends in that clock
                                                    with SYNC, and no other verdict is SYNC.
swq_watch         smtbmc yices  10 clocks   69 s    A watched host or engine entry: every later
                                                    entry joins at least two samples behind it, a
                                                    revert joins only an empty queue, it lies 0
                                                    to 2^62 ahead of the count outside a sync
                                                    check, and SWAP_LATE rises when the sync rule
                                                    drops it, late or beyond 2^62.
swq_fire          smtbmc yices  37 clocks   382 s   A watched host entry fires on the beat that
                                                    carries its index, on either lane, with its
                                                    bank on the right lanes, every entry that
                                                    fires before it lies before it, and a firing
                                                    removes exactly one entry.
lock              abc pdr       unbounded   49 s    An unlocked bank is not active and is named
                                                    by no beat in stages 1 to 17.
bank              smtbmc yices  20 clocks   4 s     Every term of a stage-18 sample holds the
                                                    parts and sums of the bank its lane's tag
                                                    names, as the write rules leave that bank.
latency_full,     abc pdr       unbounded   316 s,  A beat accepted at edge t is presented after
latency_nocross,                            237 s,  edge t+31 and no other valid leaves, in each
latency_noadp                               180 s   build, bypass and every setting included.
axil_adp,         abc pdr       unbounded   2 s,    No ready while reset is low, at most one
axil_noadp                                  1 s     write and one read open, no response without
                                                    a request, and every response within 6 clocks.
cap_addr3,        abc pdr       unbounded   3 s,    Each address of both RAMs of a stream is
cap_addr4                                   6 s     written at most once per block, and exactly
                                                    once when a kept block is complete.
lms_seq           smtbmc yices  unbounded   2 s     A block that reached the alignment ends in a
                  (induction)                       write-back, a rejection or a halt within
                                                    127,216 clocks, under the 150,000 of the
                                                    specification.
================= ============= =========== ======= ===========================================

What each proof assumes:

* swq_count, swq_watch and swq_fire drive ``tmo_in`` whole, 64-bit counter
  included. The host and engine requests hold their fields until the
  verdict, the host never pushes within two clocks of an engine request,
  and the engine withdraws a push after a moving sync (flushing in the next
  clock) or after its own flush, as ``tmo_csr`` and ``tmo_lms_seq`` do.
  Loads and push indices lie within 256 samples below 2^8, 2^32, 2^63 or
  2^64, because with 64 free bits the solver stalls after eight clocks.
  swq_fire also has no sync, no engine push and a beat in every clock.
* lock drives ``tmo_in`` with every input free.
* bank drives ``tmo_cnv_bank`` with one term per bank and assumes what lock
  proves: a bank named by a beat in stages 1 to 17 is locked. Stages 2 to 17
  are a plain delay of the stage-1 tags, as in ``tmo_bfg``, and start with
  any beats in them.
* latency drives ``tmo_dpd`` with every input free after one clock of reset.
  Only ``m_axis_tx_tvalid`` is observed, so synthesis in the proof removes
  the datapath. ``tmo_swq`` is cut out and its outputs are free in every
  clock, which covers every value the queue can give.
* axil drives ``tmo_csr`` as an AXI4-Lite master that holds valid and its
  payload until the handshake. The swap queue gives a push verdict within
  TMO_PUSH_CLK clocks, the banks answer a read in two clocks and the engine
  window in one.
* cap drives ``tmo_cap_wr`` (its ADDR_W of 3 and 4, so 16 and 32 samples a
  block) as ``tmo_cap`` does: an arm stops the block in its own clock, the
  lane order is fixed by the first beat, a stopped or complete block takes
  no more beats, and every load inside a block is a beat.
* lms_seq drives ``tmo_lms_seq`` and assumes that each phase answers within
  its row of the table in Tomelloso-DPD adaptation side, section Clocks per
  block (alignment 46,621, pre-pass 3,204, whitening 3,042, three main passes
  73,944, write-back 400, and a revert's push verdict 5), and that no abort
  arrives during the block.

Each property is written again as concurrent SVA in a bound checker, so the
tests check it with the real neighbours in place of the assumptions:

================= ============================================================
Proof             Checker module (file)
================= ============================================================
swq_*             ``tmo_in_fv_chk`` (``tmo_in_chk.sv``), all entries watched in
                  turn; the verdict ages are skipped after host and engine
                  wait together
lock              ``tmo_dpd_lock_fv_chk`` (``tmo_dpd_chk.sv``)
bank              ``tmo_cnv_bank_fv_chk`` (``tmo_cnv_chk.sv``), all 47 terms
latency_*         the latency assertion of ``tmo_dpd_chk``
axil_*            ``tmo_csr_fv_chk`` (``tmo_axil_chk.sv``) and the reset and
                  one-at-a-time assertions of ``tmo_axil_chk``; a transfer
                  that waited on a slower answer is not timed
cap_*             ``tmo_cap_wr_fv_chk`` (``tmo_cap_chk.sv``), at 4,096 samples
lms_seq           ``tmo_lms_seq_fv_chk`` (``tmo_lms_chk.sv``), against 150,000
                  clocks
================= ============================================================

One proof of each harness was seen to fail on a fault planted in a copy of
the RTL:

=============== ==============================================================
Proof           Fault
=============== ==============================================================
swq_count       the verdict comes one clock early (``tmo_swq``); a push that
                overwrites the head instead of joining behind the tail failed
                the same properties checked to 30 clocks by smtbmc in 7 s, but
                pdr had not found it when it was stopped after four minutes
swq_watch       the sync rule drops no host entry (``tmo_swq``)
swq_fire        the lane-1 match of the head is removed, and separately a fired
                entry stays in the queue (``tmo_swq``)
lock            the active bank is left out of the lock (``tmo_in``)
bank            a host write ignores the lock (``tmo_cnv_bank``)
latency_full    the valid pipeline of ``tmo_out`` is one stage short
axil_adp        the write channel stays open while a write is in flight, and
                separately ``rd_open_q`` leaves reset high (``tmo_csr_axil``)
lms_seq         the write-back waits for ``wb_done`` only in continuous mode
                (``tmo_lms_seq``); the induction fails, with no trace from reset
cap_addr3       an even block ends one beat early (``tmo_cap_wr``)
=============== ==============================================================

Not proved:

* Firing with syncs, engine entries or gaps in the stream, and any firing
  more than three clocks after the earliest possible one, are not proved. A
  push must lead the count by 64 samples, so no entry is due before clock
  34, and the 64-bit queue solves to 10 clocks with the watched entry and to
  37 with the firing checks alone.
* The queue harness takes the count width (``IDX_W``), and at 16 bits every
  load and push index is free. pdr on the swq_watch properties at that width
  had reached frame 10 and not closed when it was stopped after nine and a
  half minutes, so the table keeps the 64-bit proofs. swq_fire was not tried
  at 16 bits.
* swq_watch and swq_fire are bounded. pdr on either harness had not
  finished after seven minutes, and k-induction was not tried, because the
  watched entry's place in the queue is internal state that it would need
  as an invariant.
* bank holds one term per bank and 20 clocks. The solver stalls at 21.
* The capture proofs count writes per address. They do not check which
  sample lands at which address, and a fault that shifts every odd-block
  address by one, wrapping the last, passes them.
* lms_seq accepts a revert that ends in IDLE, which happens only for a revert
  held through an abort. Without it the induction fails on a state with the
  abort flag set, which the proof's own rules never reach. The fault planted
  for lms_seq shows as a failed induction step, not as a trace from reset,
  because a trace would need more than 400 clocks.
* The lock fault that shortens the drain to 15 clocks needs about 40 clocks
  to show, and pdr had not found it when it was stopped after four minutes.
  The fault that leaves the active bank unlocked fails at once.
* Only one task of each harness had a fault planted: latency_nocross,
  latency_noadp, axil_noadp and cap_addr4 share the harness and the fault
  class of their neighbours.

Not covered here
----------------

* Of the adaptation side, the LOCK and PUSH halts and a rejected revert
  (REV_FAIL) are not tested at the top, because the ports cannot bring them
  about within the specification. A start is accepted only with the queue
  empty, no host push in check and no bank draining, and while the engine
  is busy the host can neither push nor write a coefficient, so every entry
  of a run is the engine's own. After a written block the engine arms the
  next capture at the index of its swap, so that swap fires on the start
  beat, or a sync that moves the count drops it and the engine pushes it
  again before it arms. When the engine writes back, the queue is therefore
  empty and no push is in check, and the bank it writes has not been active
  since the start beat of the block, more than 2,048 clocks before, so the
  bank is not locked. When it pushes, the queue is empty and the index lies
  at least 120 samples ahead of the count, so no test of the queue can
  refuse it, and a sync cancels it without a verdict. A revert is pushed
  only on an ERROR halt, after the capture of a block, with the queue
  empty, and only a queue that is not empty refuses a revert. The three
  outcomes are driven through the ports of ``tmo_lms`` in its unit
  testbench (test_unit_lms).
* A block that reaches the LMS is checked bit for bit where the model and the
  design meet: output samples, coefficient reads, and the window and STATUS
  once the engine and the model are both idle. The clocks of the alignment,
  pre-pass, whitening and LMS phases are not compared, because the
  specification leaves them open.
* The NMSE target against the double-precision model runs in the C++ harness,
  not here.
* A flush inside a host push check cannot be made at the top level, because
  the slave accepts one write at a time and the response of a push waits for
  its verdict. ``far_order`` puts the flush on the last write before the push.
  The flush inside the check is run only in the model's self-test
  (``make model-test``).
* A saturation counter reaching 2^32 - 1 is not reached in simulation time.
* The reset of one clock domain alone does not apply, because the block has
  one clock and one reset.

Cases without a top-level test
------------------------------

We read the test code behind every case of ``doc/design_review.rst`` and asked
whether a test of ``dv/tb`` or a harness run of the whole block exercises it.
The cases below have none, because none of them can be shown at the ports.
The last column gives what covers them instead. The ``random`` test writes
the adaptation window now and then at random, but no cover point records
whether it reaches any of these cases, so it is not counted here.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Case
     - Why there is no top-level test
     - Covered meanwhile by
   * - R8
     - Not a port behaviour. The cell count and the split into slices and
       lanes belong to the netlist.
     - ``make synth``, ``make pnr``
   * - T3
     - Not a port behaviour. The adder widths belong to the netlist.
       ``worst_sum`` shows at the ports that the sum does not wrap.
     - ``make synth``
   * - C2
     - The case is that the saturation of ``b_k`` for k >= 1 can never act,
       which no test can show acting. ``worst_sum`` drives the extreme
       bases, but no coverage exclusion or proof of the claim exists.
     - worst_sum only
   * - C3
     - Not a port behaviour. Compressor levels and adds per stage belong to
       the netlist.
     - ``make synth`` (stage timing)
   * - A5
     - Internal. The division takes clocks that the ports do not show,
       because the specification leaves the alignment clocks open.
     - test_unit_aln, ``make synth``
   * - A8
     - Internal. The use of the multiplier slots is not visible at the
       ports. Blocks that reach the LMS are compared bit for bit at the top.
     - test_unit_lms_core

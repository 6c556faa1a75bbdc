Design review
=============

The architecture was reviewed before design work by readers who had only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show with a failing case. A second reading of the plan
against the requirements added cases S1 to S6. The table keeps each case, its
severity, the fix that the specification now carries, and the test or run
that covers it. A case whose unit is not built yet says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Swaps at n and n+1 are both accepted. The first fires on lane 0 and
       the second is never compared against a beat that holds it, so the
       queue jams and both banks stay locked.
     - high
     - A push must be at least two samples after the tail entry. The next
       entry is at the head in the clock after a pop. A checker asserts that
       the head is never behind the next sample.
     - push_order, swap_wrap (``make test_tb``), test_unit_in, checker
       ``tmo_in_chk`` (order, head never behind)
   * - R2
     - A sync that moves the count strands queue entries and an armed
       capture, and the engine waits for an index it has passed.
     - high
     - A count-moving sync drops every entry less than the minimum lead
       ahead of the loaded value, all four compared together. An armed
       capture, or a running one up to the beat that carries S + 4095 (see
       A12), is abandoned with a reason code. A sync that reloads the running
       count changes nothing.
     - sync_jump, sync_reload, adp_sync, adp_arm_sync (``make test_tb``:
       syncs that move the count between the arm and the start beat, in
       single-block and continuous runs), test_unit_in, test_unit_cap
   * - R3
     - A bypass toggle or a one-clock transmit gap inside a capture block is
       accepted and corrupts the LMS update.
     - high
     - The capture word carries the bypass tag and tmo_in flags gaps. Either
       rejects the block with a reason code.
     - adp_bypass, adp_gap (``make test_tb``), test_unit_cap
   * - R4
     - An all-zero or very weak block reaches the gain estimate as 0/0 and
       gives a false halt.
     - medium
     - Blocks below a power floor, or with a weak correlation peak, are
       rejected before any division. The divider's zero-divisor result is
       specified.
     - adp_zero, adp_low, adp_peak (``make test_tb``: an observation of
       full-scale noise gives PEAK and no division), test_unit_aln
   * - R5
     - After an abort the engine's swap can still put a candidate on air,
       and enabling with a host swap pending breaks the engine's bank
       bookkeeping.
     - medium
     - Entries record their source. An abort flushes the engine's entries (a
       swap firing in that clock wins) and disarms the capture. Enabling is
       refused unless the queue is empty and no bank drains.
     - adp_own (``make test_tb``: refusal with a host swap pending and while a
       bank drains), adp_abort, adp_fire_edge, adp_restart (``make test_tb``:
       host writes and pushes refused in each busy phase, an abort with the
       engine's swap queued, an abort answered at the edge where the swap
       fires and one a clock earlier, aborts mid capture, alignment and LMS
       pass with a new start at once), adp_err_first, adp_revert (``make
       test_tb``: ERROR halt with no previous set and with a revert),
       test_unit_lms (aborts), checkers
       ``tmo_adp_chk`` and ``tmo_lms_chk`` (flush and abort)
   * - R6
     - With peaks at -1 dBFS, 2 dB of peak expansion and a gain of 0.7, the
       16-bit saturation in tmo_cnv clips the expanded peaks before the gain
       backs them off.
     - medium
     - tmo_cnv rounds to 16 bits with its LSB at two input LSBs (6 dB of
       headroom). tmo_out widens to 17 bits at input scale, applies the gain
       and saturates once. An 18-bit tmo_cnv output was not taken because the
       requirements fix it at 16 bits.
     - nmse_r6 (``make nmse``), sat_cnt (``make test_tb``)
   * - R7
     - Adjacent orders correlate at 0.94 to 0.98 for OFDM, so plain LMS
       leaves the weak directions unconverged after 20 blocks.
     - high
     - The pre-pass accumulates the order-moment matrix, which is factored
       LDL^T, and the LMS adapts in the whitened basis. The plan's 13
       envelope moments were replaced by the full matrix (A1 below).
     - ``make adapt`` (below -40 dB NMSE and 25 dB better ACPR within 20
       blocks, RTL in the loop), test_unit_lms_core, adp_norm, adp_gain_wr,
       adp_restart, adp_reset (``make test_tb``: whitened LMS blocks checked
       bit for bit against the model at the top, on CROSS_EN=0 as well for
       adp_gain_wr)
   * - R8
     - tmo_cnv alone is far above the 40,000 cells at which layout may take
       reduced sizes.
     - medium
     - tmo_cnv is built from term slices and tmo_bfg from lane modules, so
       layout can take one slice and one lane. The whole design is
       synthesized and timed, and the slice, the cross-slice tree, the bank
       (28 of 47 terms) and one lane are laid out and proved.
     - ``make synth`` (whole design), ``make pnr`` (slice, tree, bank, lane)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A sync that moves the count backwards leaves an entry far ahead. The
       engine's next push is refused as out of order, which halts it, and a
       host entry keeps its bank locked until the count catches up.
     - high
     - A count-moving sync drops every engine entry, since the engine
       restarts its block anyway. SWAP_CTRL.FLUSH removes the host's
       entries.
     - flush_far, far_push, far_order (``make test_tb``), adp_sync_push
       (``make test_tb``: syncs with the engine's entry queued, a known
       failure), test_unit_in, test_unit_lms
   * - S2
     - A push whose distance check is running when a sync moves the count
       passes against the old count and enters already late. Firing needs
       equality, so it blocks the queue until the counter wraps.
     - high
     - A count-moving sync restarts any push check against the new count.
     - sync_in_check, order_rule, push_syncs (``make test_tb``), nmse_sync
       (``make nmse``), test_unit_in
   * - S3
     - Clearing the adaptation enable after a halt flushes the revert swap,
       so the set that broke the error bound stays on air.
     - high
     - A revert entry survives the flush. A sync that would make it late
       moves it to the new count plus the minimum lead.
     - test_unit_in (revert entry kept by a flush and moved by a sync),
       test_unit_lms (abort while a revert push is in check), adp_rev_sync
       (``make test_tb``: an abort in the check of a revert push, which then
       joins and fires)
   * - S4
     - A sync pulse in a clock without a beat is lost, and every later index
       is wrong with no status.
     - medium
     - A sync without a beat is held and applied to the next accepted beat.
     - sync_gap (``make test_tb``), nmse_sync (``make nmse``)
   * - S5
     - With 18-bit basis values and coefficients, 32 extreme products wrap
       the 40-bit sum to near zero, so a full-scale output comes out small
       with no saturation count.
     - high
     - Two LSBs of each product are dropped, so the worst sum of 47 terms
       and the identity, below 2^39, fits the 40-bit accumulator (see
       Convolution review). A first fix dropped ten LSBs into a 32-bit tree,
       and was replaced.
     - worst_sum, cnv_cancel (``make test_tb``), checkers ``tmo_cnv_chk``
       (exact sum) and ``tmo_cnv_slice_chk`` (product range)
   * - S6
     - An output gain change inside a capture block makes the observation
       look like amplifier error, so the engine halts a good set.
     - medium
     - A write to OUT_GAIN while a block's samples are in the pipeline
       rejects the block with its own reason code.
     - test_unit_cap (OUT_GAIN write inside the block), adp_gain_wr (``make
       test_tb``: the block rejected with GAIN_WR and the next one swapped
       with no halt)

Specification review
--------------------

The written specification of the transmit path was read against the
requirements by a reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A host entry queued ahead of a revert entry survives a sync that
       moves the revert to L + 64, so the revert sits behind the count and
       the queue jams.
     - high
     - A revert push is accepted only into an empty queue, so a revert entry
       is always at the head. Host entries within 66 of L are dropped when a
       revert moves.
     - test_unit_in, adp_rev_sync (``make test_tb``: host entries behind a
       revert entry and a sync that moves it, dropping the host entry at
       L + 64)
   * - T2
     - A revert push in check is rejected LEAD by a sync, or cancelled by an
       abort, one clock before it would have survived as an entry.
     - high
     - A revert push restarts with a new index on a sync and survives an
       abort. tmo_in gives it its index, C + 66.
     - test_unit_in, adp_rev_sync (``make test_tb``: syncs on every other
       clock and an abort in the check of a revert push)
   * - T3
     - The recombination and tree adds are 37 to 40 bits wide, against the
       one-32-bit-add rule.
     - high
     - The products and the identity are reduced in carry-save rows with no
       carry-propagate add, and the 40-bit sum is resolved in two halves of
       20 bits over stages 25 and 26. A first fix, a 32-bit tree with ten
       LSBs dropped, was replaced (see Convolution review).
     - worst_sum, cnv_cancel (``make test_tb``), ``make synth``
   * - T4
     - A sync held high over several beats reloads the count on each of them
       and keeps restarting checks.
     - medium
     - sync is taken on its rising edge.
     - sync_gap (``make test_tb``), nmse_sync (``make nmse``)
   * - T5
     - Fires, verdicts and flushes at the edge that ends a sync check have
       no defined outcome.
     - low
     - The rule acts on the entries held before that edge, an entry joining
       then stays, and SWAP_LATE is set for an entry that the rule drops.
     - sync_jump, order_rule (``make test_tb``), test_unit_in
   * - T6
     - The timing of a host push that waits for an engine push in check is
       undefined.
     - low
     - The engine stays busy while its push is in check, and host pushes are
       refused while it is busy.
     - test_unit_csr (BUSY refusal), adp_own, adp_abort (``make test_tb``: host
       pushes refused with BUSY in every busy phase and with the engine's
       entry queued, not aimed at the clocks of its push check)
   * - T7
     - The counter type RC means clear-on-read to a register model.
     - low
     - The type is WC, cleared by any write.
     - regs (``make test_tb``)
   * - T8
     - The clock at which a read samples its register is open.
     - low
     - A read returns the value held in the clock after its accept edge,
       and live status may lag its events by two clocks.
     - rw_same, random (``make test_tb``)
   * - T9
     - The NMSE target has no signal level, and at 20 dB back-off the
       2-LSB rounding alone exceeds -65 dB.
     - low
     - The target is measured with peaks at -1 dBFS and the floor is stated.
     - ``make nmse``
   * - T10
     - A SHIFT change can give the cross terms either the old or the new
       shift.
     - low
     - The power history keeps the shift of each sample's own beat.
     - bypass (``make test_tb``), nmse_sat (``make nmse``)

Adaptation review
-----------------

The adaptation specification was reviewed the same way, and its bit-true
model was run in a closed loop before any RTL of the engine existed.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - Orders 5 and 6 come from the coarse R4 of the power tree, so a matrix
       rebuilt from 13 moments is indefinite and every block is rejected
       with WHITEN.
     - high
     - The pre-pass accumulates all 28 order-pair sums, a Gram matrix.
     - test_adp_model (``make model-test``), test_unit_lms_core, ``make adapt``
   * - A2
     - A push index formed from a count two clocks old is stale after a
       sync, so a revert is rejected or parked far ahead.
     - high
     - tmo_in gives a revert its own index. The engine restarts its push on
       a sync seen from the forming of its index until the arm.
     - test_unit_in (revert index, and engine_accept_edge: LEAD and the
       revert index C + 66 from the count C after the accept edge),
       test_unit_lms (sync at the request, at the accept edge, in the check,
       at the verdict and at the arm), adp_revert (``make test_tb``, both
       simulators: the revert fires at C + 66), adp_sync_push (``make
       test_tb``: syncs swept over the engine's push from its request to
       after the arm)
   * - A3
     - An engine push cancelled by a sync gets no verdict, and an engine
       that waits for one hangs.
     - high
     - The engine drops its request on the sync and pushes again.
     - test_unit_lms, adp_sync_push (``make test_tb``: syncs in the clocks
       of the push request)
   * - A4
     - A sync between an accepted engine push and the arm of the next
       capture drops the entry unseen, and the engine captures on the wrong
       bank.
     - high
     - The engine watches for a sync until the capture is armed.
     - test_unit_lms, adp_sync_push (``make test_tb``: syncs between the
       verdict and the arm)
   * - A5
     - A restoring divider with one quotient bit a clock needs a 49-bit
       subtract in one stage.
     - high
     - Two clocks a bit, the subtract split in halves, 98 clocks a division.
     - test_unit_aln, ``make synth``
   * - A6
     - With an amplifier with memory in the loop, the delay estimate holds
       the amplifier's group delay and misses 1/32 sample.
     - medium
     - The target is measured on a linear observation path.
     - ``make delay``
   * - A7
     - Four main passes exceed 150,000 clocks per block.
     - low
     - At most three passes.
     - test_unit_lms, test_unit_lms_core, adp_passes (``make test_tb``: a
       block of three passes compared bit for bit with the model)
   * - A8
     - The whitening needs 33 products in 32 multiplier slots.
     - low
     - A complex multiplier forms two real-by-complex products a clock.
     - test_unit_lms_core
   * - A9
     - A four-deep history of whitened vectors cannot serve taps 3 and 4 of
       the update.
     - low
     - The history holds samples f - 6 to f.
     - test_unit_lms_core, ``make adapt``
   * - A10
     - The gain estimate's Q can reach 2^47 and wrap in 47 bits.
     - low
     - Q is U48.
     - test_adp_model (a case with Q = 2^47), adp_gain_q47 (``make
       test_tb``: a block whose Q is exactly 2^47, with COARSE_LAG, DELAY,
       PWR, GINV_RE and GINV_IM checked against the specification's
       arithmetic and every result against the model)
   * - A11
     - The rejection counters were typed RC.
     - low
     - WC.
     - test_adp_model, adp_gain_wr (``make test_tb``: the GAIN_WR counter
       reads one and is cleared by a write)
   * - A12
     - The scope of the SYNC rejection after the last beat is open.
     - low
     - Beats from the arm up to the one that carries S + 4095. A later sync
       leaves the block as it is, because the observation is timed in clocks
       from the start beat and neither stream stops at a sync, so the block
       runs on to its last observation sample.
     - test_unit_cap (syncs before and inside the block, on the beats that
       carry S + 4094 to S + 4097 of lane-0 and lane-1 blocks, at S + 4100,
       and in the clocks of the last observation beat and of the done
       decision), with the assertions a_sync_ends and a_sync_reason of
       ``tmo_cap_chk`` in that testbench, adp_sync_end (``make test_tb``:
       syncs on the beats that carry S + 4094 to S + 4097 of lane-0 and
       lane-1 starts, SYNC up to the beat of S + 4095 and a written block
       after it)
   * - A13
     - CAP_ERROR and a SYNC rejection can both fire for one start.
     - low
     - CAP_ERROR alone.
     - test_unit_cap (starts behind the count, with no sync), test_adp_model
       (a start behind the count with syncs around the arm), adp_arm_sync
       (``make test_tb``: the same at the top, CAP_ERROR alone)

Convolution review
------------------

The 40-bit carry-save convolution replaced the 32-bit tree of T3. Before its
RTL was changed, the revised section was read against the requirements by a
reader who had not worked on tmo_cnv. The reader worked worst-case sums,
cancelling terms, sign handling, rounding ties, the saturation boundaries and
a swap on lane 1 through it in exact integer arithmetic, and found the cases
below. The worst sum, cancellation, the carry-save reduction modulo 2^40 with
the final add split in two, the rounding ties and the lane-1 swap showed no
fault.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The stated reason for ``|p| <= 2^33`` was wrong. ``ad + bc`` reaches
       2^35 exactly for ``a = b = c = d = -2^17``, and the two roundings of
       ``p_im`` can move it by up to two (a = 1, b = 2, c = 1, d = 4 gives
       1.5 exactly and ``p_im = 0``).
     - low
     - The bound holds and its reason is restated.
     - worst_sum, cnv_cancel (``make test_tb``)
   * - C2
     - Dropping two LSBs is the least only for a full-scale S18 basis, which
       stage 18 never gives for k >= 1.
     - low
     - The path is sized for an S18 basis on purpose, and the specification
       says that the saturation of ``b_k`` cannot act for k >= 1.
     - worst_sum (``make test_tb``), and no coverage exclusion list exists
   * - C3
     - 95 rows a part need eleven levels of 3:2 compressors in five stages,
       so a stage holds three levels. Read literally, that is more than one
       add a stage.
     - medium
     - A compressor level holds no carry chain and is not counted as an
       add. A stage holds at most three 3:2 levels or two 4:2 levels in
       place of its add. Carry-propagate adds stay at one a stage and at
       most 32 bits.
     - ``make synth`` (stage timing)
   * - C4
     - With all coefficients zero an input of 32767 gives ``y = 16384`` and
       saturates in stage 31, which counts in SAT_OUT at a gain of one.
     - low
     - The specification states it.
     - sat_cnt (``make test_tb``)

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
     - TBD
   * - R2
     - A sync that moves the count strands queue entries and an armed
       capture, and the engine waits for an index it has passed.
     - high
     - A count-moving sync drops every entry less than the minimum lead
       ahead of the loaded value, all four compared together. An armed or
       running capture is abandoned with a reason code. A sync that reloads
       the running count changes nothing.
     - TBD (queue part); capture part not built yet
   * - R3
     - A bypass toggle or a one-clock transmit gap inside a capture block is
       accepted and corrupts the LMS update.
     - high
     - The capture word carries the bypass tag and tmo_in flags gaps. Either
       rejects the block with a reason code.
     - not built yet
   * - R4
     - An all-zero or very weak block reaches the gain estimate as 0/0 and
       gives a false halt.
     - medium
     - Blocks below a power floor, or with a weak correlation peak, are
       rejected before any division. The divider's zero-divisor result is
       specified.
     - not built yet
   * - R5
     - After an abort the engine's swap can still put a candidate on air,
       and enabling with a host swap pending breaks the engine's bank
       bookkeeping.
     - medium
     - Entries record their source. An abort flushes the engine's entries (a
       swap firing in that clock wins) and disarms the capture. Enabling is
       refused unless the queue is empty and no bank drains.
     - not built yet
   * - R6
     - With peaks at -1 dBFS, 2 dB of peak expansion and a gain of 0.7, the
       16-bit saturation in tmo_cnv clips the expanded peaks before the gain
       backs them off.
     - medium
     - tmo_cnv rounds to 16 bits with its LSB at two input LSBs (6 dB of
       headroom). tmo_out widens to 17 bits at input scale, applies the gain
       and saturates once. An 18-bit tmo_cnv output was not taken because the
       requirements fix it at 16 bits.
     - TBD
   * - R7
     - Adjacent orders correlate at 0.94 to 0.98 for OFDM, so plain LMS
       leaves the weak directions unconverged after 20 blocks.
     - high
     - The pre-pass accumulates 13 envelope moments, the order-moment matrix
       is factored LDL^T, and the LMS adapts in the whitened basis.
     - not built yet
   * - R8
     - tmo_cnv alone is far above the 40,000 cells at which layout may take
       reduced sizes.
     - medium
     - tmo_cnv is built from term slices and tmo_bfg from lane modules, so
       layout can take one slice and one lane. The whole design is
       synthesized and timed.
     - TBD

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
     - TBD (host part); engine part not built yet
   * - S2
     - A push whose distance check is running when a sync moves the count
       passes against the old count and enters already late. Firing needs
       equality, so it blocks the queue until the counter wraps.
     - high
     - A count-moving sync restarts any push check against the new count.
     - TBD
   * - S3
     - Clearing the adaptation enable after a halt flushes the revert swap,
       so the set that broke the error bound stays on air.
     - high
     - A revert entry survives the flush. A sync that would make it late
       moves it to the new count plus the minimum lead.
     - not built yet (queue rule built, engine not)
   * - S4
     - A sync pulse in a clock without a beat is lost, and every later index
       is wrong with no status.
     - medium
     - A sync without a beat is held and applied to the next accepted beat.
     - TBD
   * - S5
     - With 18-bit basis values and coefficients, 32 extreme products wrap
       the 40-bit sum to near zero, so a full-scale output comes out small
       with no saturation count.
     - high
     - Ten LSBs of each of the three products are dropped at the multiply
       stage, so the worst sum of 47 terms, below 2^31, fits a 32-bit tree
       and no add is wider than 32 bits.
     - TBD
   * - S6
     - An output gain change inside a capture block makes the observation
       look like amplifier error, so the engine halts a good set.
     - medium
     - A write to OUT_GAIN while a block's samples are in the pipeline
       rejects the block with its own reason code.
     - not built yet

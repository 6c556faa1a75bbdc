Tomelloso-DPD specification
===========================

Tomelloso-DPD predistorts one transmit path of a 5G NR radio unit. It takes
983.04 Msps complex baseband from the channel filters as two samples per
clock at 491.52 MHz, applies a generalized memory polynomial with 47 complex
coefficients, and hands the result to the JESD204 transport exactly 32 clocks
later. A queue of bank swaps, each tagged with a sample index, changes the
coefficients at an exact sample. The adaptation side captures the transmit
reference and the observation receiver's output, aligns them and runs a
complex LMS that writes the shadow coefficient bank.

Ports, registers and the outcome of colliding requests are in
``doc/interface.rst``. This document gives the arithmetic and the rules that a
bit-true model follows. Every width and constant named here has the same name
in ``rtl/include/tmo_defs.vh`` and ``rtl/include/tmo_regs.vh``.

Units
-----

.. code-block:: text

                  +--------+   +---------+   +---------+   +---------+
   s_axis_tx ---->| tmo_in |-->| tmo_bfg |-->| tmo_cnv |-->| tmo_out |----> m_axis_tx
   sync, tx_on -->| stage 1|   | 2 .. 18 |   | 19 .. 27|   | 28 .. 32|
                  +--------+   +---------+   +---------+   +---------+
                   |  ^ swap queue, bank tags    ^ banks       ^ bypass, gain
                   |  |                          |             |  (delayed from stage 1)
   s_axis_obs --> tmo_cap --> tmo_aln --> tmo_lms -----------+
                   ^                              |
   s_axil <-----> tmo_csr <-----------------------+

======== =====================================================================
Unit     Job
======== =====================================================================
tmo_in   input register, 64-bit sample counter, tx_on alignment, swap queue,
         per-lane bank and bypass tags, bank lock
tmo_bfg  CORDIC envelope, power tree, per-order shifts, basis multiplies, tap
         and envelope histories, cross terms
tmo_cnv  two coefficient banks, per-lane coefficient registers, three-multiply
         complex products, adder trees, convergent rounding
tmo_out  bypass select, real output gain, saturation, tx_on zeroing
tmo_csr  AXI4-Lite registers, status, interrupt, host access rules
tmo_cap  capture of 4,096 reference and observation samples
tmo_aln  coarse and fine delay, Farrow interpolator, gain and phase
tmo_lms  adaptation sequencer, whitened complex LMS, write-back
======== =====================================================================

Samples and lanes
-----------------

A beat carries two samples. Lane 0 (bits 31:0) is the earlier sample and lane 1
(bits 63:32) the later one. Within a lane, bits 15:0 hold I and bits 31:16 hold
Q, both two's complement S16. We write ``x`` for the complex input sample in
integer units and ``r = |x| / 2^15`` for its normalized magnitude, which can
reach sqrt(2) for a corner input.

Every stage register advances on every clock and carries a valid bit. The
histories (memory taps, envelopes, tx_on) advance only when a valid beat
passes the stage that holds them, so a gap in the input is invisible to the
polynomial.

Transmit path
-------------

Stage budget
~~~~~~~~~~~~

The stage number counts registers from the input register (stage 1) to the
output register (stage 32). A beat accepted at edge t is presented on
``m_axis_tx`` after edge t+31 and sampled by the transport at edge t+32. Every
multiply has a stage of its own and no stage holds more than one
carry-propagate add, none of them wider than 32 bits. Wider quantities (the
sample counter, the queue distances and the 40-bit convolution sum) are
split into halves of at most 32 bits over two stages. A level of carry-save
compressors holds no carry chain and is not counted as an add. A stage
holds at most three levels of 3:2 compressors (or two of 4:2) in place of
its add. The convolution's carry-save reduction in stages 20 to 24 uses
this. A multiplier operand may be Booth-recoded in the stage before its
product and registered as digit selects. The recoding has no carry chain,
so it counts as neither a multiply nor an add of that stage.

====== ======== =========================================================
Stage  Unit     Work
====== ======== =========================================================
1      tmo_in   input register, indices, bank and bypass tags, settings
2      tmo_bfg  rotation into the right half plane
3-11   tmo_bfg  nine CORDIC vectoring iterations
12     tmo_bfg  CORDIC gain multiply, ``A = |x|`` as U16
13     tmo_bfg  ``|x|^2``
14     tmo_bfg  ``|x|^3`` and ``|x|^4``
15     tmo_bfg  ``|x|^5`` and ``|x|^6``
16     tmo_bfg  per-order shift and saturation to U18
17     tmo_bfg  basis multiplies (tap 0 and cross terms)
18     tmo_bfg  basis saturation to S18 and data-side sum ``a+b``
19     tmo_cnv  three real multiplies per complex term, two LSBs dropped
20-24  tmo_cnv  carry-save reduction of the products and the identity term
25     tmo_cnv  carry-propagate add of the lower half of the 40-bit sum
26     tmo_cnv  carry-propagate add of the upper half
27     tmo_cnv  convergent rounding and saturation to S16 at two input LSBs
28     tmo_out  bypass select into S17 at input scale
29     tmo_out  output gain multiply
30     tmo_out  rounding add
31     tmo_out  saturation to S16, tx_on and TX_EN zeroing
32     tmo_out  output register
====== ======== =========================================================

Envelope
~~~~~~~~

Stage 2 reflects the sample into the right half plane, ``X0 = |I| << 3`` and
``Y0 = Q << 3``, as signed 22-bit words (three guard bits). Stages 3 to 11
run the iterations ``i = 0 .. 8``::

    if Y >= 0:  X' = X + (Y >>> i);  Y' = Y - (X >>> i)
    else:       X' = X - (Y >>> i);  Y' = Y + (X >>> i)

``>>>`` is an arithmetic shift (floor). Stage 12 removes the CORDIC gain
K9 = 1.6467560702 with one multiply and a bit select::

    A = (X9 * 39797) >> 19            U16, A = r * 2^15

The powers are formed from ``E1 = A << 2`` (U18, ``r * 2^17``). Each order k
has a wide value ``W_k`` (U34, ``r^k * 2^(33 - h_k)``) with the headroom
``h = 0, 1, 1, 2, 2, 3`` for k = 1 to 6, and the tree multiplies only 18-bit
operands ``R_k = W_k >> 16``::

    W1 = E1 << 16
    W2 = (E1 * E1) >> 2               stage 13
    W3 = (R2 * E1) >> 1               stage 14
    W4 = (R2 * R2) >> 1               stage 14
    W5 = (R4 * E1) >> 1               stage 15
    W6 = (R4 * R2) >> 1               stage 15

``E1`` and ``R2`` are delayed to line up with the later products. Every shift
is a bit select, so the tree holds no add.

Stage 16 applies the per-order shift ``s_k`` (0 to 15, register SHIFT)::

    P_k = sat_U18( W_k >> (16 - s_k) )        P_k ~ r^k * 2^(17 - h_k + s_k)

A lane counts as saturated in a clock when any of its six orders saturates.
Saturated lanes of valid beats are counted in SAT_BFG.

Basis
~~~~~

The polynomial order is k = 0 to 6 and the memory tap m = 0 to 4. With
``x(n)`` the sample of index n:

* aligned terms, 35 of them: ``x(n-m) |x(n-m)|^k``;
* cross terms, 12 of them: ``x(n-2) |x(n-2-l)|^k`` for k = 1 to 3 and
  l = -2, -1, +1, +2. The signal comes from the centre tap, so the leading
  envelopes (l < 0) are those of samples n and n-1.

Stage 17 forms the tap-0 products ``x(n) * P_k(n)`` (I and Q separately,
S16 x U18) and the cross products ``x(n-2) * P_k(n-2-l)`` from the sample and
envelope histories. Stage 18 saturates::

    b_k = sat_S18( (x * P_k) >>> 17 )      k >= 1, each component
    b_0 = x << 2

and forms the data-side sum ``g = b_re + b_im`` (S19). An aligned term at tap
m is the tap-0 term of sample n-m, taken from a history of basis values that
advances with valid beats, so each aligned term costs two real multiplies per
sample. The cross products take ``P_k`` from a history of the shifted powers,
so every sample keeps the shifts of its own beat. Histories reset to zero.

Note that the saturation of ``b_k`` for k >= 1 cannot act, because
``|x * P_k| < 2^33`` gives ``|b_k| <= 2^16``. It is kept, and the rest of the
path is sized for an S18 basis at full scale.

Coefficient order
~~~~~~~~~~~~~~~~~

================= ================================================ =====
Index             Term                                             Count
================= ================================================ =====
7m + k            aligned, tap m = 0..4, order k = 0..6            35
35 + 4(k-1) + j   cross, order k = 1..3, l = (-2, -1, +1, +2)[j]   12
================= ================================================ =====

Without cross terms (CROSS_EN = 0) the basis has indices 0 to 34. The
coefficient addresses 35 to 46 then read as zero and ignore writes.

Convolution
~~~~~~~~~~~

A coefficient is S18 with 16 fractional bits, ``c + jd``. The bank stores
``c``, ``d``, ``c + d`` and ``d - c`` (S19), the sums being formed when the
coefficient is written. For basis ``a + jb`` with ``g = a + b``, stage 19
forms the three products and drops their two LSBs::

    k1 = (c * g) >>> 2      k2 = (a * (d - c)) >>> 2      k3 = (b * (c + d)) >>> 2

``>>>`` is the arithmetic shift, so each product is rounded toward minus
infinity. Every full product is at most 2^35 in magnitude, so each of k1, k2
and k3 is S35. The term contributes::

    p_re = k1 - k3          p_im = k1 + k2

and ``|p_re|, |p_im| <= 2^33``. The exact values satisfy ``|ac - bd| < 2^35``
and ``|ad + bc| <= 2^35`` (equal for ``a = b = c = d = -2^17``). The two
roundings move ``p_re`` by less than one either way and ``p_im`` by less than
two, downward only, which keeps both within the bound.
The identity term is ``x << 16``. The accumulator is S40::

    acc = (x << 16) + sum_i p_i                          S40

The worst case, 47 terms at 2^33 and the identity at 2^31, is
``189 * 2^31 < 2^39``, so acc never leaves S40 for any coefficients and any
input. The accumulator is sized for any S18 basis on purpose, although
stage 18 never gives more than 2^16 in magnitude for k >= 1, so that a later
change of the basis scaling cannot wrap it. With an S18 basis at full scale,
dropping one LSB fewer would need 2^39.6, which does not fit. The dropped bits
cost a bias below 2^-10 output LSB.

Stages 20 to 24 reduce the rows ``k1``, ``-k3`` (real part), ``k1``, ``k2``
(imaginary part) of every term and the identity term to two 40-bit rows with
carry-save compressors. A product may enter the reduction as the two rows of
its multiplier, before any carry-propagate add, provided the rows add up to
exactly the k above. No carry-propagate add is made before stage 25, and
the recombination of ``p_re`` and ``p_im`` happens inside the reduction, so
the order of the additions is free. The reduction works modulo 2^40, because
acc is exact and fits S40. Stage 25 adds the lower halves of the two rows and
keeps the carry, and stage 26 adds the upper halves with that carry, so
neither add is wider than 32 bits. Stage 27 rounds to two input LSBs with
round-half-to-even and saturates::

    q   = acc >>> 17, rem = acc[16:0]
    q   = q + 1  if rem > 2^16, or rem == 2^16 and q is odd
    y   = sat_S16(q)                                    LSB = 2 input LSBs

A lane counts as saturated when I or Q saturates. Saturated lanes of valid
beats are counted in SAT_CNV.

With all coefficients zero, ``y = x / 2`` rounded to even, so the output
loses the input LSB (an error below -90 dBFS). An input of 32767 then gives
``y = 16384`` and ``w = 32768``, which saturates in stage 31 and counts in
SAT_OUT at a gain of one. Bypass passes the input exactly.

Each lane has a coefficient register in front of its multipliers. It loads
the whole bank named by the lane's bank tag one stage ahead of the multiply,
so every output sample uses exactly one bank.

Output
~~~~~~

Stage 28 widens to S17 at input scale, ``w = y << 1``, or takes the delayed
input sign-extended, ``w = x``, when the lane's bypass tag is set. Stage 29
multiplies by the gain ``G`` (OUT_GAIN, U2.14, 16384 is one). Stages 30 and
31 round half up and saturate::

    o = sat_S16( (w * G + 2^13) >>> 14 )

The output sample is zero when the lane's aligned tx_on is low or the beat's
TX_EN was clear. A lane counts as saturated when I or Q saturates, whether or
not it is then zeroed. Saturated lanes of valid beats are counted in SAT_OUT.
``m_axis_tx_tvalid`` is the valid bit of stage 32, so gaps in the input come
out as gaps 32 clocks later.

Settings sampled with the beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

TX_EN, BYPASS, OUT_GAIN, SHIFT and TXON_DLY are sampled by tmo_in with each
accepted beat and travel with it, so a change never splits a beat and the
model applies each setting per beat. A beat accepted at edge t uses the
values written at edges up to t-1. SYNC_LOAD is taken one clock later: a beat
at edge t uses the value written at edges up to t-2.

Double-precision model
~~~~~~~~~~~~~~~~~~~~~~

The reference for the NMSE target uses the same integer coefficients and
settings and no quantization::

    B_k(n) = x(n) r(n)^k 2^(s_k - h_k - 2)      k >= 1,   B_0(n) = x(n)
    u(n)   = x(n) + sum_i (c_i / 2^16) B_i(n)
    o(n)   = u(n) G / 2^14

with the taps and cross terms built from ``B`` as above. The target is an
NMSE of the RTL output against ``o(n)`` of -65 dB or better, for OFDM clipped
to 8 dB PAPR, with the shifts chosen so that no order saturates and no output
saturates. We measure it with peaks at -1 dBFS. The floor is the 2-LSB
rounding of stage 27, so the NMSE rises by 1 dB for every dB that the input
is backed off, and it crosses -65 dB for peaks near -19 dBFS.

Ingress and timing
------------------

Sample counter
~~~~~~~~~~~~~~

The running count C is the index of the next sample to enter. It is zero
after reset. A beat accepted at edge t gets lane indices ``i0`` and
``i0 + 1`` and advances the count::

    i0 = L if a sync applies to this beat, else C
    C  = i0 + 2                                   modulo 2^64

L is the SYNC_LOAD value. A sync event is an edge at which ``sync`` is high
and was low at the previous edge, so a sync held high for several clocks is
one event. A sync applies to the beat accepted at the edge of its event, or,
when no beat is accepted there, to the next accepted beat. Events before one
beat count as one. A sync moves the count when L differs from C.
The counter is split in halves so that no stage holds a 64-bit add.

tx_on alignment
~~~~~~~~~~~~~~~

``tx_on`` is sampled with each accepted beat and belongs to both of its
samples. The aligned tx_on of sample n is the raw tx_on of sample n - D, where
D is TXON_DLY (0 to 255 samples). Samples before the first one after reset
count as tx_on low, so the output is zero until the history fills.

Gap flag
~~~~~~~~

A beat accepted at edge t carries a gap flag when no beat was accepted at
edge t-1. The first beat after reset carries it. tmo_cap uses it to reject a
block with a transmit gap.

Bank swaps
----------

Queue
~~~~~

The swap queue holds up to four entries, each a target bank, a 64-bit sample
index and a source (host, engine or revert). The host pushes through
SWAP_PUSH and tmo_lms through its own port. Only one push is checked at a
time. The host's pushes are refused while the engine is busy, and the engine
stays busy while its own push is in check, so the two never wait together.
If they did, the host push would go first.

A host push is accepted at the edge that accepts its write to SWAP_PUSH. An
engine push is accepted at the first edge that samples ``eng_push_req`` high.
The engine must hold the request, with its bank, index and revert flag
unchanged, up to and including the clock of its verdict
(``in_eng_push_done``), unless it withdraws the push after a sync or an abort
(see Sync rule and Flushes). tmo_in checks an engine request only while it is
held. One that is low again in the clock after its accept edge starts no
check, and neither does one that meets ``eng_flush`` in its own clock, unless
it is a revert push.

A push accepted at edge e is checked against the count C after edge e and
gets its verdict at edge e+3 (TMO_PUSH_CLK), when an accepted entry becomes
part of the queue. The distance ``d(a, b)`` is the 64-bit difference
``a - b`` modulo 2^64 read as signed, so the counter wrap needs no special
case. A push is rejected, in this order of precedence:

1. FULL, when the queue holds four entries in the clock before the verdict
   edge (an entry that fires at the verdict edge does not make room);
2. LEAD, when ``d(idx, C) < 64`` (TMO_MIN_LEAD);
3. FAR, when ``d(idx, C) > 2^62`` (TMO_MAX_LEAD);
4. ORDER, when ``d(idx, T) < 2`` (TMO_MIN_GAP) for the tail T defined
   below, or when a revert push finds the queue not empty after edge e.

A push is therefore accepted only when ``64 <= d(idx, C) <= 2^62``, which is
the same as ``idx - C`` modulo 2^64, read as unsigned, lying between 64 and
2^62. At 983.04 Msps, 2^62 samples are about 149 years, so the limit costs
nothing in use. It keeps every queued entry within a quarter of the index
range of the count, which the order of the queue relies on (see Index range).

The tail T that a push is compared against depends on whether a sync check
(see Sync rule) is running at edge e, that is, whether a sync moved the
count at edge e, e-1 or e-2:

* with no sync check running, T is the last entry held after edge e;
* with one running, its rule acts at edge e+1, e+2 or e+3, and T is the last
  host entry that the rule keeps. The entries held after edge e were checked
  against the count before the sync and are not compared. A revert entry
  that the rule moves is not compared either, since a push that passes LEAD
  is at least two samples past ``L + 64``.

When there is no such entry, ORDER applies only to a revert push. Two
entries therefore never fall in one beat, and a revert entry is always at
the head. A revert push carries no index of its own. tmo_in gives it
``C + 66``, where C is the count its check starts, or restarts, against, so
it passes LEAD and FAR by construction. The engine pushes a revert only when
it halts, and then the queue holds none of its entries and the host cannot
push. An engine push lies SWAP_LEAD samples (at most 65,535) ahead of a
count two clocks old, so FAR never applies to it.

Firing
~~~~~~

The entry at the head fires on a beat accepted at edge t, with no sync moving
the count and no sync check pending, when its index equals ``i0`` (lane 0) or
``i0 + 1`` (lane 1). On a lane-0 match both lanes carry the new bank. On a
lane-1 match lane 0 carries the old bank and lane 1 the new one. The entry
leaves the queue at edge t and the next entry is at the head for the beat at
edge t+1. A swap to the bank already active is legal and changes only the
queue. The bank tags of a beat always name the active bank after any swap in
it, and every later beat carries the new bank until the next swap.

Sync rule
~~~~~~~~~

A sync that moves the count to L at edge t starts a check that ends at edge
t+3 (TMO_SYNC_CLK). No entry fires on beats accepted at edges t to t+3. At
edge t+3, the rule acts on the entries that were in the queue before that
edge:

* every engine entry is dropped, since the engine abandons its block anyway;
* a revert entry (always at the head) is moved to ``L + 64``;
* every host entry with ``d(idx, L) < 64`` or ``d(idx, L) > 2^62`` is
  dropped, and so is every host entry with ``d(idx, L) < 66`` when a revert
  entry was moved.

A host entry is kept, in other words, only when it could be pushed against
the count L. A sync that moves the count back can leave an entry more than
2^62 ahead, and the rule drops it as it drops a late one, so the queue never
holds an entry that it could not have accepted. Each dropped entry sets
SWAP_LATE, also when a flush at the same edge removes it. An entry that
joins the queue at edge t+3 was checked against the new count and is left
alone. A second sync that moves the count at edge t+1 or t+2 restarts the
check with its own L. One at edge t+3 starts a new check after the first has
acted. A sync that reloads the running count changes nothing.

A push in check reacts to a sync that moves the count at edge s, where the
push was accepted at e and e < s < e+3:

* a host push starts its check again against the count after edge s and gets
  its verdict at s+3, so it cannot join the queue already late. It does so
  once. A second sync that moves the count at edge s2, with s < s2 < s+3,
  ends the check with the rejection SYNC at edge s2+1, so a host push always
  has its verdict by edge e+5;
* an engine push is cancelled without a verdict, since the engine abandons
  its block and withdraws the request when it sees the sync;
* a revert push starts its check again at s with a new index, at every such
  sync, so the safety revert still happens once the syncs stop. The engine
  stays busy meanwhile and host pushes are refused at once.

A restarted check counts as accepted at s for the tail T and for the
revert's empty-queue test, so its T is the last host entry kept by the rule
of the sync at s. A sync at the accept edge itself is part of the count that
the push is checked against, and one at the verdict edge leaves the verdict
alone. SYNC is not subject to the order of precedence above, since the
check ends before the other tests decide.

The engine learns of a sync that moves the count at edge s from
``in_ev_sync_moved`` in the clock after s, and withdraws its push from there.
An engine push whose verdict edge is s therefore keeps an accepted verdict,
its entry joins the queue and the engine arms its capture in the clock after
s. The engine then sees the sync in the clock of that arm pulse, so it
disarms the capture, flushes its entry and pushes the swap again. The sync
rule would drop that entry in any case.

Flushes
~~~~~~~

A write of SWAP_CTRL.FLUSH accepted at edge e removes every host entry at
edge e+1, and an entry joining at e+1 stays. Clearing the adaptation enable
removes every engine entry and cancels an engine push in check. A revert
entry, and a revert push in check, stay. An entry that fires at the edge of
a flush takes effect. A flush during a push check leaves T as defined above,
even when it removes that entry, so the push can be refused ORDER against an
entry that is gone. Every entry that stays is T or lies ahead of it.

Index range
~~~~~~~~~~~

The queue compares indices only through d, which gives the true order of
two indices when they lie less than 2^63 apart. The FAR limit keeps every
distance that decides the order well inside that range. Whenever no sync
check is running, the queue holds two invariants:

* every entry lies 0 to 2^62 samples ahead of the count,
  ``0 <= d(idx, C) <= 2^62``;
* every entry lies at least two samples after the entry ahead of it.

They hold for these reasons:

* a push joins only with ``64 <= d(idx, C) <= 2^62`` against a count that is
  at most six samples older than the count at the verdict edge;
* between syncs the count only advances, and the head fires on the beat that
  holds its index, so a lead only shrinks and never goes below zero;
* the rule keeps only host entries with ``64 <= d(idx, L) <= 2^62`` and puts
  a revert entry at ``L + 64``. The count after edge t+3 is L+2 to L+8, so
  every kept entry lies 56 to 2^62 - 2 ahead of it. A push that joins at edge
  t+3 was accepted at t and checked against ``L + 2``;
* two kept entries x and y, x ahead of y, had ``2 <= y - x <= 2^62`` before
  the sync. Their leads from L both lie in [64, 2^62] and differ by y - x
  modulo 2^64. A difference of two such leads lies within ``+-2^62``, so it
  equals y - x and the kept entries stay in order.

The ORDER test then compares a push with the true last entry, and its
distance is always below 2^63 in magnitude:

* with no sync check running at e, the push and T both lie 0 to 2^62 ahead of
  C, so ``|d(idx, T)| <= 2^62``;
* with one running, T lies 64 to 2^62 ahead of L and the push 64 to 2^62
  ahead of a count that is L+2 to L+6, so ``d(idx, T)`` lies between
  ``66 - 2^62`` and ``2^62 - 58``. The push lies at least two samples after a
  revert entry moved to ``L + 64`` for the same reason.

The entries that stay until the verdict are T and the entries ahead of it,
less those that fire or are flushed or dropped, so a push that passes ORDER
joins behind all of them. The LEAD, FAR and rule tests classify the distance
of any index from C or L and need no range, and firing compares indices for
equality. Without the limit an accepted entry could lie up to 2^63 - 1
ahead, and after a sync that moves the count back two entries of the queue
could lie more than 2^63 apart, where d reads their order the wrong way.

Bank lock
~~~~~~~~~

A bank is locked while it is active at ingress, for TMO_DRAIN_CLK = 20 clocks
after it stops being active (its samples are still upstream of the
coefficient registers), while a queue entry targets it, and while a push that
targets it is in check. A host write to a locked bank is refused with SLVERR
and sets COEF_REFUSED. tmo_cnv drops any write to a locked bank as well. A
host write to the shadow bank while a swap to it is pending is therefore
refused, and the swap fires with the contents the bank had when it was queued.

Reset
-----

There is one clock and one reset. ``rst_n`` is asserted asynchronously and
released through a two-flop synchronizer. Reset clears all control state,
both coefficient banks, the queue, the histories and the counters, and loads
the register reset values, so the block leaves reset as a pass-through
(TX_EN set, zero coefficients, gain one) with an empty queue and count zero.
Until the synchronized release no port accepts a transfer:
``s_axis_tx_tready``, ``s_axis_obs_tready``, ``s_axil_awready``,
``s_axil_wready`` and ``s_axil_arready`` are low. The ready outputs are
first high after the third rising edge of clk at which ``rst_n`` is high
(AWREADY and WREADY also wait for both valids). Beats in the pipeline when
reset is asserted are lost and ``m_axis_tx_tvalid`` is low until new beats
come through. An AXI4-Lite transaction in flight is abandoned. Clearing the
adaptation enable acts as the engine's own reset and leaves the transmit path
and the banks alone.

Build options
-------------

========== ======= ==========================================================
Parameter  Default Effect when 0
========== ======= ==========================================================
CROSS_EN   1       35 terms, cross products and their banks not built
ADP_EN     1       tmo_cap, tmo_aln, tmo_lms and their RAMs not built
========== ======= ==========================================================

The latency is 32 clocks in every build. FEATURES reports what is built.

Adaptation side
---------------

The adaptation engine works one capture block at a time and owns the shadow
bank and the swap queue while it is busy. The rules that the transmit path
already enforces for it are above (engine pushes, revert entries, flushes and
the lock). The capture, alignment and LMS arithmetic is specified with those
units.

Tomelloso-DPD adaptation side
=============================

The adaptation side learns the predistortion coefficients from the transmit
path's own traffic. It captures 4,096 samples of the DPD input and 4,096
samples of the observation receiver, finds the loop delay and gain, and runs a
complex LMS in a whitened basis against the normalized error. The result is
written to the bank that is not on air, and in continuous mode a swap puts it
on air at a known sample. The engine works one capture block at a time, so
all of its arithmetic is sequential and reuses a small set of multipliers.

We use direct learning. The error of a block is ``e0 = x - y_norm``, where
``x`` is the DPD input and ``y_norm`` the observation aligned in time and
divided by the complex loop gain. The LMS fits a coefficient change ``dc``
whose predicted effect on the output cancels ``e0``. This assumes that the
amplifier behaves like its linear gain for small changes, which holds for the
compression levels we target, and the next block measures what is left.

Widths and constants named here are in ``rtl/include/tmo_adp_defs.vh``. The
datapath basis, the coefficient order and the swap queue are those of
``doc/spec.rst``.

Notation
--------

* ``>>>`` is an arithmetic shift (floor), as in ``doc/spec.rst``.
* ``rnd_s(v, s)`` is ``(v + 2^(s-1)) >>> s`` for s > 0 and ``v << -s`` for
  s <= 0, which rounds half up.
* ``sat_Sn`` saturates to an n-bit two's complement value.
* ``lead(v1, v2, ...)`` is the position of the leading one of the OR of the
  one's-complement magnitudes of its arguments (``v`` when ``v >= 0``, ``~v``
  otherwise), or -1 when that OR is zero. It needs no adder.
* Q2 means two fractional bits. Complex products and sums are exact unless a
  rounding is shown.
* ``in_count + lead`` uses the value of ``in_count`` two clocks before the
  pulse or request that carries the sum, so the 64-bit add can take two
  stages.

Units and sequence
------------------

.. code-block:: text

                    +---------+  ref, obs  +---------+  x, e0   +-----------------+
   in_*_s1 -------->| tmo_cap |----------->| tmo_aln |--------->| tmo_lms         |--> eng_cf_*
   s_axis_obs ----->| 4 RAMs  |            |         |          | sequencer, regs |--> eng_push_*
   csr_gain_wr ---->|         |            |         |          | bfg (1 lane)    |<-> csr_adp_*
                    +---------+            +---------+          | 16 complex MACs |
                         ^                      ^               +-----------------+
                         |                      |                  |      |
                         |                      +---- tmo_div <----+      |
                         +----------- arm, disarm -----------------------+

========== ================================================================
Unit       Job
========== ================================================================
tmo_cap    arming, start match, capture into four RAMs, validity checks,
           8-bit normalization shifts
tmo_aln    coarse, fine and refined delay, Farrow interpolation, loop gain,
           stream of ``x`` and ``e0`` for the usable range
tmo_lms    sequencer and window registers, one-lane ``tmo_bfg``, pre-pass,
           whitening, LMS, write-back, pushes
tmo_div    sequential divider shared by tmo_aln and tmo_lms
tmo_ram_sp single-port RAM wrapper, 2,048 x 39
tmo_adp    wrapper that connects the above to the top level
========== ================================================================

A block runs these phases in order. Each phase starts when the previous one
ends, so the RAMs, the divider and the MAC array each have one user at a
time.

#. Arm. The capture waits for the start index S.
#. Capture. Reference and observation are written to the RAMs and checked.
#. Alignment. Coarse search, fine estimate, refinement passes, gain pass.
#. Pre-pass. Moments, reference power and error power over the usable range.
   The error check may halt the engine here.
#. Whitening. LDL^T of the moment matrices and the transform.
#. Main passes. The LMS, one or more passes over the usable range.
#. Write-back. Candidate, norm check, writes to the other bank.
#. Push. In continuous mode, a swap to the other bank, and the next capture
   is armed at its index.

A rejected block (any reason code) skips the remaining phases.

Capture
-------

Start
~~~~~

Arming loads the start index S (64 bits) and compares it with C, the value
of ``in_count`` in the clock of the arm pulse (Start and abort gives that
clock for a single-block start). When ``d(S, C) < 0`` (the distance of
``doc/spec.rst``) the start is already behind, and the run ends with
CAP_ERROR. The comparison may take a few clocks. A match in that time
is only possible when S is ahead, so the outcome does not depend on it. A
start found behind gives CAP_ERROR alone, even when a validity condition is
seen while it is compared.

The capture waits for the beat in stage 1 that carries S, that is a valid
beat with ``in_idx_s1 = S`` (S is lane 0) or ``in_idx_s1 = S - 1`` (S is lane
1). The lane-1 match is tested as ``in_idx_s1 + 1 = S`` bit by bit, without
an adder. S and C are loaded straight from the ports in the clock of the arm
pulse, and both the match and the sign of ``S - C`` use these registers.

The beat that carries S is accepted at edge t and is in stage 1 in the clock
that follows t. We call that clock the start clock.

Reference
~~~~~~~~~

Reference sample j (j = 0 to 4095) is the DPD input of index S + j, taken from
``in_data_s1`` with its lane's tags. It is written to RAM REF(j mod 2) at
address ``j >> 1``. Beats after the start beat carry the next samples in
order, so a start on lane 1 writes lane 1 of the first beat to REF0 and, for
the following beats, lane 0 to REF1 and lane 1 to REF0. The capture takes
2,048 beats when S is on lane 0 and 2,049 when it is on lane 1.

=========== ===========================================================
Bits        Reference word
=========== ===========================================================
15:0        I
31:16       Q
32          aligned tx_on of the lane
33          bypass tag of the lane
34          bank tag of the lane
35          TX_EN of the beat
36          gap flag of the beat
38:37       zero
=========== ===========================================================

Observation
~~~~~~~~~~~

Observation sample 0 is the sample of lane ``S - i0`` of the observation beat
accepted at edge t + 32 (TMO_ADP_OBS_EDGES), where i0 is the lane-0 index of
the start beat. That is the edge at which the transport samples output
sample S, so a loop with no delay aligns index for index. Observation sample
j follows in stream order, one sample per lane, and is written to RAM OBS(j
mod 2) at address ``j >> 1`` with bits 38:32 zero. The capture needs an
observation beat at every edge from t + 32 until sample 4095 is in, which is
2,048 or 2,049 consecutive edges.

The capture is done in the clock after the last observation sample is
written. ``s_axis_obs_tready`` is high in every clock outside reset, and
observation beats outside a capture are dropped.

Normalization shifts
~~~~~~~~~~~~~~~~~~~~

While it writes, tmo_cap forms ``lead`` of every I and Q of a stream over
all 4,096 samples. The 8-bit shift of the stream is ``e = max(0, lead - 6)``. We keep ``e_x`` for
the reference and ``e_y`` for the observation. The shift depends only on the
block, so a block at any level uses the full 8 bits.

Validity
~~~~~~~~

A block is rejected when any of the conditions below is seen. The capture
stops in the first clock in which a condition is seen, and when several are
seen in that clock the lowest code is reported. tmo_lms counts every
rejection in the counter of its reason, records the reason in ADP_STATUS and
raises BLK_REJECTED. Codes 9 to 12 are found later, by alignment and
whitening.

==== ========== ==================================================================
Code Name       Condition
==== ========== ==================================================================
1    TXON       a reference sample had its aligned tx_on low, or its beat had
                TX_EN clear
2    BYPASS     a reference sample had its bypass tag set
3    BANK       a reference sample had a bank tag other than that of sample S
4    TX_GAP     a beat after the start beat, up to the beat that carries
                S + 4095, had ``in_gap_s1`` set
5    OBS_GAP    no observation beat was accepted at an edge from t + 32 to the
                edge of observation sample 4095
6    SYNC       a stage-1 beat from the arm up to the beat that carries S + 4095
                had ``in_sync_s1`` set
7    GAIN_WR    ``csr_gain_wr`` was high in a clock from the start clock to 32
                clocks after the stage-1 clock of the beat that carries S + 4095
8    SHIFT      a beat of the block had ``in_shift_s1`` other than that of the
                start beat
9    POWER      the reference power of the correlation window is below
                POWER_FLOOR
10   PEAK       the coarse peak is below PEAK_FRAC of the power product
11   GAIN       the loop gain is out of range or zero
12   WHITEN     a moment matrix is not positive definite, or an LDL^T value
                saturates
==== ========== ==================================================================

Only samples of the block are checked. When S is on lane 1, lane 0 of the
start beat is not part of the block, and the same holds for lane 1 of the last
beat when S + 4095 is on lane 0.

Code 7 catches an OUT_GAIN write whose value splits the block. OUT_GAIN is
sampled with each beat, so a write at the accept edge of the start beat or
later changes part of the block, and the step would look like amplifier
error. The window is extended to the observation of the last sample to keep
the rule simple. tmo_csr raises ``csr_gain_wr`` for one clock in the clock
after the accept edge of any write to OUT_GAIN, whatever WSTRB holds.

Code 6 ends at the beat that carries S + 4095, because a later sync cannot
change the block. The reference is complete, and the tags of every reference
sample were set in stage 1. The observation is timed in clocks from the start
beat, and neither the observation stream nor the output stream stops at a
sync, so observation sample k is still the sample that arrives k samples
after sample 0. The index of the start is not used after the start match.
The block therefore runs on to its last observation sample.

Code 8 protects the one-lane basis, which is built with the shift of the start
beat. A SHIFT change between blocks is legal, but it changes the meaning of
the coefficients in use, so the host should restart the engine after one.

Alignment
---------

Every correlation uses the reference window W of samples 1024 to 3071
(TMO_ADP_CORR_START, TMO_ADP_CORR_LEN). A correlation at lag l is::

    R(l) = sum over n in W of  y(n + l) * conj(x(n))

so a positive lag means that the observation is late. Lags up to 258 with
the interpolator taps read observation samples 763 to 3358 only, so every lag
uses the same 2,048 products.

The three-point correlations of the fine estimate and the refinement are the
exception. There the correlation at offset -1 uses the window moved up by one
sample (1025 to 3072). Both neighbours then pair the same samples, and for a
delayed copy ``|R(-1)| = |R(+1)|`` holds exactly at the true delay. With one
window for all three, the samples at the window edges leave up to 0.04 sample
of error for one 100 MHz carrier, whose correlation peak is broad.

Power floor
~~~~~~~~~~~

The coarse pass also forms ``Px = sum over W of (I^2 + Q^2)`` (U43) from the
16-bit reference. The mean power is ``PWR = Px >> 11``, which is reported.
The block is rejected with POWER when ``PWR < POWER_FLOOR``.

Coarse search
~~~~~~~~~~~~~

The 8-bit values are::

    q(v) = sat_S8( (v + 2^(e-1)) >>> e )      e >= 1
    q(v) = sat_S8(v)                          e = 0

for I and Q of the reference with ``e_x`` and of the observation with
``e_y``. The search computes ``R8(l)`` from the 8-bit values for every lag
from -256 to 256 (S28 per component), with 32 correlators that share
one reference sample per clock. Round r (r = 0 to 16) gives correlator k the
lag ``-256 + 32r + k``, and lags above 256 in the last round are ignored.
Before a round the correlators' observation shift register is loaded with
the 31 samples ahead of the first product.

The peak is the lag with the largest ``M(l) = Re(R8)^2 + Im(R8)^2`` (U56).
Lags are compared in increasing order and a lag replaces the peak only when
its M is strictly larger, so among equal values the lowest lag wins. The
coarse lag p is reported in COARSE_LAG.

Peak test
~~~~~~~~~

The fine pass (below) also forms ``Px8 = sum over W of |q(x)|^2`` and
``Py8 = sum over W of |q(y(n + p))|^2``. The block is rejected with PEAK
when::

    M(p) * 2^8 < PEAK_FRAC * Px8 * Py8

PEAK_FRAC is U0.8. The test needs no division, and a block with no usable
correlation stops here.

Fine estimate
~~~~~~~~~~~~~

The fine pass computes ``R(p - 1)``, ``R(p)`` and ``R(p + 1)`` at full
precision from ``y = obs << 2`` (Q2, to share the format of interpolated
data) and the 16-bit reference. Each component is S48.

The parabola through the three values works on normalized squares. With
``k = max(0, lead - 21)`` over the six components, each component is shifted
``>>> k`` into S23, and::

    A = |R(p-1)|^2, B = |R(p)|^2, C = |R(p+1)|^2        U46 each
    den = 2 * (2B - A - C)
    if den <= 0:  delta = 0
    else:         delta = sign(C - A) * min( floor(|C - A| * 2^12 / den), 2048 )

``delta`` is in units of 2^-12 sample and the quotient comes from the
divider. The delay estimate is ``D = p * 2^12 + delta`` (S22 with 12
fractional bits).

Farrow interpolator
~~~~~~~~~~~~~~~~~~~

The interpolator is an 8-tap Farrow structure with a fourth-order polynomial
in the centred fraction. For a position ``n + D`` with integer part
``P = D >>> 12`` and fraction ``mu = D - (P << 12)`` (U0.12), the taps are::

    m    = mu - 2048                               S13, 12 fractional bits
    h_i  = C(4, i)
    h_i  = ((h_i * m + 2^11) >>> 12) + C(p, i)     for p = 3, 2, 1, 0
    yi(n) = sat_S20( (sum over i = 0..7 of h_i * obs(n + P + i - 3) + 2^13) >>> 14 )

``C(p, i)`` is S18 with 16 fractional bits and ``yi`` is S20 in Q2. Because
the delay is constant over a pass, we evaluate the polynomial on the
coefficients once per pass (32 multiplies) and run an 8-tap filter. This is
the same filter as the textbook Farrow form, with a fifth of its multiplies.

The table ``rtl/include/tmo_farrow_tab.vh`` is generated by
``python3 dv/py/adp_proto.py table > rtl/include/tmo_farrow_tab.vh``. It is a least-squares design over the
occupied band ``|f| <= 200 MHz`` at 983.04 Msps, made symmetric
(``C(p, i) = (-1)^p C(p, 7 - i)``) and rounded. The centre taps of the even
rows then absorb the rounding, so the gain at DC is one for every
fraction. Its worst complex error over the band, at 4,096 fractions, is
-74.4 dB with the integer evaluation above (-75.5 dB in double). A four-tap
cubic Lagrange interpolator reaches about -26 dB there.

= ======= ======= ======= ======= ======= ======= ======= =======
p i = 0   1       2       3       4       5       6       7
= ======= ======= ======= ======= ======= ======= ======= =======
0 -315    2197    -8835   39721   39721   -8835   2197    -315
1 80      -817    5711    -79145  79145   -5711   817     -80
2 1466    -10044  37915   -29337  -29337  37915   -10044  1466
3 -326    3321    -23034  54770   -54770  23034   -3321   326
4 -817    5033    -10312  6096    6096    -10312  5033    -817
= ======= ======= ======= ======= ======= ======= ======= =======

Refinement
~~~~~~~~~~

Each refinement pass (REFINE passes, 0 to 3) interpolates the observation at
``n + j + D`` for j = -1, 0, +1, correlates each with the reference over W
(S48 components), and applies the parabola above to the three results::

    D = clamp( D + delta, -TMO_ADP_DLY_MAX, TMO_ADP_DLY_MAX )

``TMO_ADP_DLY_MAX`` is 257 samples. The parabola is biased away from the
peak, and each pass removes most of what is left. The final D is reported in
DELAY.

Gain
~~~~

A gain pass interpolates at the final D and forms ``R0 = sum over W of yi(n)
* conj(x(n))``. The loop gain is ``G = R0 / (4 Px)`` and we apply its
reciprocal ``Ginv = 4 Px conj(R0) / |R0|^2`` (S24 with 18 fractional bits per
component). With ``k = max(0, lead(Re(R0), Im(R0)) - 22)``::

    Rn   = R0 >>> k                                    S24 per component
    Q    = Re(Rn)^2 + Im(Rn)^2                          U48
    s    = 20 - k
    Nre  = (|Re(Rn)| * Px) << s     or  >> -s when s < 0
    Nim  = (|Im(Rn)| * Px) << s     or  >> -s when s < 0
    Ginv_re =  sign(Re(Rn)) * floor(Nre / Q)
    Ginv_im = -sign(Im(Rn)) * floor(Nim / Q)

The block is rejected with GAIN when Q is zero or when either quotient is
2^23 or more, that is when the observation is more than about 30 dB below the
reference. GINV_RE and GINV_IM report the result.

Error stream
~~~~~~~~~~~~

For the pre-pass and every main pass tmo_aln streams samples n = 508 to
3583, four warm-up samples ahead of the usable range U (512 to 3583,
TMO_ADP_USE_START and TMO_ADP_USE_LEN). For each it reads x(n), interpolates
``yi(n)`` at the final D and forms::

    yn(n) = sat_S20( (yi(n) * Ginv + 2^17) >>> 18 )      complex, Q2
    e0(n) = sat_S20( (x(n) << 2) - yn(n) )                Q2

The stream runs at one sample per clock or slower, as tmo_lms takes it.

Divider
-------

tmo_div is a restoring divider with a 96-bit numerator N, a 48-bit
denominator D and a 48-bit quotient. It takes two clocks per quotient bit,
because the 49-bit trial subtract is split into halves so that no stage holds
an add wider than 32 bits. It returns::

    Q = floor(N / D)        when D != 0 and floor(N / D) < 2^48
    Q = 2^48 - 1, sat = 1   otherwise

The result is ready TMO_ADP_DIV_CLK = 98 clocks after the start. Every caller
shifts its operands to get the fractional bits it needs and applies signs
itself, so the divider sees magnitudes only. tmo_adp instantiates one divider
and ORs the two clients' requests. The sequencer never starts both, and a
bound checker asserts that no start arrives while the divider is busy.

=========================== =========================== ===================
Use                         N and D                     Result on sat
=========================== =========================== ===================
parabola                    ``|C - A| << 12``, den      clamped to 2048
loop gain (twice)           Nre or Nim, Q               GAIN rejection
LDL^T (24 per block)        ``|u| << 40``, D_j           WHITEN rejection
block error                 ``Pe << 20``, Px_U           BLK_ERR saturates
=========================== =========================== ===================

Pre-pass and error check
------------------------

tmo_lms feeds the stream through its one-lane ``tmo_bfg`` (LANES = 1, the
block's shift), which gives the datapath basis ``b_i`` of each sample, bit
for bit as the transmit path forms it. The outputs of the four warm-up samples
only fill the histories and are dropped. Over U the pre-pass accumulates:

* ``Px_U = sum |x|^2`` (U43)
* ``Pe = sum |e0|^2`` in Q4 (U51)
* the 28 order-pair sums ``m_jk = sum Re(b_j conj(b_k))`` for
  0 <= j <= k <= 6, of the tap-0 basis of orders j and k (S50 each), two
  real products per pair and sample.

The pre-pass takes one sample a clock, since the 56 real products of the
pairs and the two powers fit the 64 real multipliers of the array. The matrix is
accumulated in full, not rebuilt from 13 moments of the envelope, because the
basis is quantized. Orders 5 and 6 are formed from ``R4 = W4 >> 16``, which is
only a few tens of LSB at RMS level, so a matrix rebuilt from moments differs
from the true one by up to 0.3% in the order-5 entries and is not positive
definite, while the smallest eigenvalue of the true matrix is near 3e-7 of
the largest. ``m_kk`` is the power of order k.

The block error is::

    BLK_ERR = min( floor(Pe * 2^20 / Px_U), 2^32 - 1 )        U8.24

which is ``sum |e0|^2 / sum |x|^2``. When ``BLK_ERR > ERR_BOUND`` the engine
halts with reason ERROR. In continuous mode, when a previous set exists, it
first pushes a revert swap (see Sequencing). The candidate is not formed.

Whitening
---------

Matrix
~~~~~~

For the aligned terms the orders are j, k = 0 to 6. For the cross terms we
use orders 1 to 3 and the same sums, which treats ``x(n-2)`` and its
neighbours' envelopes as one sample. Their whitening is then only
approximate (whitened powers from 0.6 to 2.8 times the target in the
prototype), which the LMS tolerates.

For each order k the scale is ``q_k = (t + 1) >> 1``, where t is the position
of the leading one of ``m_kk``. The normalized matrix (S48, 40 fractional
bits, symmetric, ``M'kj = M'jk``) is::

    z    = 40 - q_j - q_k
    M'jk = rnd_s(m_jk, -z)                                j <= k

so its diagonal lies in [0.5, 2).

LDL^T
~~~~~

All values are S48 with 40 fractional bits and every product is rounded as
``rnd(a*b) = rnd_s(a*b, 40)``. The factorization runs row by row::

    for i = 0 .. n-1:
        for j = 0 .. i-1:
            u_ij = M'ij - sum for k = 0 .. j-1 of rnd(u_ik * L_jk)
            L_ij = sign(u_ij) * floor( (|u_ij| << 40) / D_j )
        D_i = M'ii - sum for k = 0 .. i-1 of rnd(u_ik * L_ik)

Sums run in increasing k without rounding and are saturated to S48 when
stored. The products may be formed by a small multiplier in several steps,
since only the results are specified. A
``D_i <= 0``, a divider saturation or a saturated value rejects the block
with WHITEN. The aligned matrix (n = 7) takes 21 divisions and the cross
matrix (n = 3, orders 1 to 3) takes 3.

Transform
~~~~~~~~~

The inverse ``W = L^-1`` is formed without division::

    W_jj = 1
    W_ij = - sum for k = j .. i-1 of rnd(L_ik * W_kj)        i > j, increasing k

The transform that is applied per sample is, for j <= k::

    Wt_kj = sat_S24( rnd_s(W_kj, 24 - q_k + q_j) )      16 fractional bits
    h_k   = max( (d_k + 1) >>> 1, H )                    H = -4
    g_k   = max( q_k - 18 + h_k, -13 )                   S6

where ``d_k`` is the position of the leading one of ``D_k`` relative to its
binary point (``D_k`` lies in ``[2^d_k, 2^(d_k+1))``, so ``d_k`` runs from
-40 to 7 and ``(d_k + 1) >>> 1`` from -20 to 4). A saturated ``Wt_kj``
rejects the block with WHITEN. The whitened basis of one sample is::

    v_k = sat_S18( rnd_s(sum for j = 0..k of Wt_kj * b_j, 16 + g_k) )

for I and Q separately, with ``b_j`` the tap-0 basis of order j. Its mean
power is about 2^24 per sample for every order whose pivot ``D_k`` is at
least ``2^-9``, so a power-of-two step means the same thing in those orders.

The limit H (TMO_ADP_G_HALF_MIN) acts on orders with ``D_k`` below ``2^-9``
(``d_k <= -10``). Such an order keeps a mean power of about ``D_k * 2^8``
times 2^24, less than half of it, and with it a smaller effective step.
These are the nearly collinear directions that the drifting amplifier pulls
on, and the leakage then holds them nearer zero (see Norm under drift). The
lower limit of -13 on ``g_k`` keeps the weakest orders from being amplified
into noise. Both limits apply to the aligned matrix and to the cross matrix
alike. The cross terms use ``Wt^c`` and ``g^c`` of the 3 x 3 matrix on the
cross basis of each lag, orders 1 to 3. A saturated ``v`` sets the V_SAT
flag of the block.

In the RTL, ``h_k`` is formed in the first clock of the g stage. It selects
H when the leading one of ``D_k`` lies below bit 31 (``d_k <= -10``), a
compare of six bits against a constant beside the subtraction that forms
``d_k + 1``. The second clock holds the one add of ``g_k`` and the third
the limit of -13.

In the LMS, the aligned term ``7m + k`` uses ``v_k`` of sample n - m, kept in
a history of the whitened vectors of samples f - 6 to f, and the cross term ``35 + 4(k-1) +
j`` uses the whitened cross value of order k and lag j of sample n.

LMS
---

Recursion
~~~~~~~~~

The state ``a_i`` (i over the 47 terms, or 35 without cross terms) is complex
S40 with 20 fractional bits, in units of input LSB per unit of whitened
basis. It is zero at the start of the first main pass and carries over
between passes. For each sample n of U, in increasing order::

    A_i  = a_i >>> 16                                     S24, a as after the
                                                          updates of samples up to n - 3
    p    = sum over i of v_i(n) * A_i                     complex, exact
    e(n) = sat_S20( e0(n) - ((p + 2^13) >>> 14) )         Q2
    d_i  = conj(v_i(n)) * e(n)                            complex, exact
    a_i  = sat_S40( a_i + ((d_i + 2^(S_k - 7)) >>> (S_k - 6)) )   S_k > 6
    a_i  = sat_S40( a_i + d_i )                                   S_k = 6

``S_k`` is STEP_SHIFT of the order k of term i (the cross terms use the step
of their order), taken as 6 when the field holds less. The step is therefore
``2^-S_k`` on a basis of unit power. ``e(n)`` is the error of sample n minus
the predicted effect of the update made so far in this block.

Update delay
~~~~~~~~~~~~

The prediction of sample n sees the updates of samples up to n - 3
(TMO_ADP_UPD_DLY = 2 samples are missing). At the start of a pass every update
of the previous pass is applied. The delay comes from the schedule below and
a bit-true model must follow it.

Schedule
~~~~~~~~

The MAC array has 16 complex multipliers of 18 x 24 bits and works in frames
of 8 clocks, one frame per sample. In frame f:

* clocks 0 to 2 multiply ``v(f)`` by ``A`` for the prediction of sample f
* clocks 3 to 5 multiply ``conj(v(f-2))`` by ``e(f-2)`` and update ``a``
* clocks 6 and 7 form the whitened values of sample f + 2 (21 aligned and 12
  cross real-by-complex products, the diagonal of Wt being a shift). A
  complex multiplier forms two real-by-complex products in a clock, so the
  two clocks offer 64 slots for the 33 products.

The adder tree, the rounding and ``e(f)`` settle in the rest of frame f and in
frame f + 1, so every register path holds at most one multiply or one
carry-propagate add. A main pass takes ``8 x 3,076 + 40 = 24,648`` clocks
(the warm-up samples pass through the pipeline too).

Write-back
----------

Candidate
~~~~~~~~~

The change in datapath units is formed from the whole state ``a`` after the
last pass, all 40 bits of each component, and keeps 8 fractional bits of the
coefficient LSB (TMO_ADP_DC_FRAC). For tap m and order j::

    dc(7m + j) = sum for k = j .. 6 of rnd_s( Wt_kj * a(7m + k), 22 + g_k )

and for the cross terms of lag j and order k' (k' = 1 to 3)::

    dc(35 + 4(k'-1) + j) = sum for k = k' .. 3 of rnd_s( Wt^c_kk' * a(35 + 4(k-1) + j), 22 + g^c_k )

The product ``Wt_kj * a`` is S64, because the corner ``(-2^23) * (-2^39) =
+2^62`` needs the 64th bit. The shift ``22 + g_k`` (TMO_ADP_WB_SHR) is at
least 9, so each rounded product fits S55 (the same corner gives ``+2^53``)
and the sum of at most seven is exact in S57 (TMO_ADP_WB_DC_W). With ``c`` the
coefficient of the block's bank (the bank tag of sample S) and ``L =
max(LEAK_SHIFT, 7)``::

    cand = sat_S18( c - ((c + 2^(L-1)) >>> L) + rnd_s(dc, 8) )        re and im separately

A saturated candidate component sets the C_SAT flag. Without cross terms only
terms 0 to 34 are formed and written.

Each product ``Wt_kj * a`` is S24 by S40 and takes three passes through an
18 x 24 multiplier of the array (TMO_ADP_WB_PASSES), with ``Wt`` on the
24-bit input and ``a`` on the 18-bit input in three pieces:

========= ============================ ==========
Pass      18-bit operand               Weight
========= ============================ ==========
0         ``{1'b0, a[16:0]}``          1
1         ``{1'b0, a[33:17]}``         2^17
2         ``a[39:34]``, sign-extended  2^34
========= ============================ ==========

The three partial products are S42 and their weighted sum is the exact S64
product. Joining them, adding the rounding constant and accumulating over k
are adds wider than 32 bits, so each is split at bit 32 into two stages with
the carry registered between them. The variable
shift by ``22 + g_k`` is a multiplexer and needs no stage of its own. No stage
holds more than one multiply or one carry-propagate add of at most 32 bits.

The aligned terms take 140 complex-by-real products and the cross terms 24,
which are 328 real products of three passes each (984 multiplier passes). On
the 64 real multipliers of the array that is 16 clocks of multiplies. The write-back
keeps its order: the 47 reads, the mapping, the norm and the 47 writes. We
budget 600 clocks for it, against 400 with the former two-pass products of
``a >>> 16``.

We form the change from every bit of the state because the weak orders hold
very few of them. With ``a >>> 16`` orders 5 and 6 were one or two LSB, the
floor of that shift biased every term by half an LSB per block, and the large
entries of ``Wt`` for nearly collinear orders turned that bias into a steady
rise of COEF_NORM in continuous mode (see Convergence budget). Dropping even
the two lowest bits of ``a`` leaves order 6 at -20 dB against the tolerance
below in the self-test's blocks with a -30 dB residual.

Precision of the change
~~~~~~~~~~~~~~~~~~~~~~~

For every order, the change of its terms (taps 0 to 4 and its cross terms)
must lie within -40 dB of the change that a double-precision map of the same
state and the same ``Wt`` and ``g`` gives, measured as the power of the
difference over the power of the double-precision change. The model's
self-test measures it on four blocks of a clipped multitone through a Wiener
amplifier (one and four carriers, a first block and a block with a -30 dB
residual). The worst order is at -82.7 dB, while the former change from ``a
>>> 16`` was off by -2 dB to +66 dB in orders 3 to 6 (``make model-test``).

The same test prints, without a check, the change of a double-precision LMS
on the same whitened values, error stream, steps and update delay. For the
first blocks it lies within -25 to -65 dB per order. For the blocks with a
-30 dB residual the orders 3 to 6 differ by -11 dB to +3 dB, because the
state of a weak order is then only tens of LSB. A double-precision LMS that
floors its prediction as ``a >>> 16`` does comes closer for the first blocks,
so that floor is part of the difference. The rest comes from the rounding of
``e(n)`` and of each update, which we have not separated. This is a limit of
the LMS state, not of the write-back.

Norm
~~~~

``COEF_NORM = (sum over the terms of re^2 + im^2) >> 9`` (U32, LSB 2^-23 in
coefficient units squared). When ``COEF_NORM > NORM_BOUND`` the engine halts
with reason NORM and writes nothing.

Writes
~~~~~~

The candidate goes to the other bank, ``1 - bank(S)``. tmo_lms reads ``c``
through ``eng_cf_rd_*`` (one request at a time, term 0 first), computes every
candidate and the norm, and then writes terms 0 to 46 in increasing order, one
per clock, through ``eng_cf_we``. The other bank must be unlocked
(``in_bank_lock``) in the clock before the first write and in every clock of
the writes. Otherwise the engine halts with reason LOCK. tmo_cnv drops a
write to a locked bank anyway, so a lock that rises during the writes leaves
that bank partly written but never on air.

Push
~~~~

In continuous mode tmo_lms then requests ``eng_push_bank = 1 - bank(S)``,
``eng_push_revert = 0`` and ``eng_push_idx = I``, where ``I = in_count +
max(SWAP_LEAD, 128)`` is held with the request. The request is held until
``in_eng_push_done``. When the push is accepted the engine arms the next
capture with S = I, so the next block starts where the new bank does, and
raises ADP_DONE if it is the candidate's first accepted push. A rejection
halts the engine with reason PUSH.

A count-moving sync makes I meaningless, and tmo_in cancels an engine push
in check without a verdict when one arrives. ``in_ev_sync_moved`` is high in
the clock after the edge at which a sync moves the count. The engine watches
it from the clock in which it starts forming I up to and including the clock
of the arm pulse. When the pulse comes in that window, the engine drops
``eng_push_req`` in the next clock, pulses ``eng_flush`` to remove its entry
if it has already joined the queue, disarms the capture, waits until
``in_sync_busy`` is low, and pushes the same swap again at a fresh I. No
rejection is counted. From the clock after the arm pulse on, the capture's
SYNC rule covers the block.

The timing follows from a request that is first high in the clock ending at
edge r. tmo_in accepts it at r and gives the verdict at r + 3 in
``in_eng_push_done``, and an accepted push arms the capture in the clock
ending at r + 4.

* A sync at r - 1 or r makes the engine drop the request at r or r + 1 and
  push again, because I was formed from a count that the sync replaced.
  tmo_in starts no check for the first and cancels the second through
  ``eng_flush``.
* A sync at r + 1 or r + 2 cancels the check, so no verdict comes, and the
  engine drops the request at r + 2 or r + 3.
* A sync at r + 3 leaves the verdict alone. The entry joins, ADP_DONE is
  raised and the capture is armed, and the pulse in the clock of the arm
  pulse then disarms the capture and flushes the entry.
* A sync while I is formed makes the engine form it again before it raises
  the request.

In single-block mode there is no push. The engine raises ADP_DONE and stops,
and the host pushes the swap.

Sequencing and ownership
------------------------

Start and abort
~~~~~~~~~~~~~~~

A write to ADP_CTRL that sets ENABLE while the engine is idle or halted is a
start. The start is refused, with SLVERR and ADP_REFUSED and no change to any
register, unless ``in_swq_count = 0``, ``in_push_busy = 0`` and
``in_draining = 0``. A start whose ADP_CTRL write is accepted at edge e is
decided on the queue, the push check and the drain after edge e, and a
single-block start arms in the clock after edge e+2 and compares CAP_START
with the count after that edge. A window read accepted at e or e-1 goes first
and delays both by up to two clocks. An accepted start clears the halt state
and reason, every flag of ADP_STATUS (bits 9 to 11, V_SAT and C_SAT) and the
last rejection reason, so that ADP_STATUS describes the new run alone. The
rejection counters keep counting. The start also copies CONT, and sets
``adp_busy`` from the clock in which ``adp_ack`` answers the write. The engine copies every other setting when it arms a
capture, so a setting written while it is busy applies from the next block.

A write that clears ENABLE while the engine is busy is an abort. In the clock
of its ``adp_ack`` the engine pulses ``eng_flush``, drops
``eng_push_req``, disarms the capture and returns to idle. A swap that fires
at that edge still takes effect. The one exception is a revert push in check,
which is held until its verdict so that the revert still happens. ENABLE
reads as ``adp_busy`` and clears by itself when a single-block run ends, on a
CAP_ERROR and on a halt.

While ``adp_busy`` is high the engine owns the shadow bank and the queue, and
tmo_csr refuses host coefficient writes and swap pushes.

Continuous mode
~~~~~~~~~~~~~~~

The first capture is armed at ``in_count + max(CAP_LEAD, 64)``. After each
block the next capture is armed at the index of the engine's swap, so every
block after the first is captured with the newest candidate.

After a rejection the engine arms a new capture. If it has pushed a swap that
has not fired (a sync dropped it), it waits until ``in_sync_busy`` is low, pushes the
same swap again at ``in_count + max(SWAP_LEAD, 128)`` and arms at that index.
Otherwise it arms at ``in_count + max(CAP_LEAD, 64)``. The sync rule of
``doc/spec.rst`` has already dropped the old engine entry, so nothing else is
needed.

Single-block mode
~~~~~~~~~~~~~~~~~

The capture is armed at CAP_START. After the write-back the engine raises
ADP_DONE and becomes idle. A rejection also ends the run, with BLK_REJECTED
and no candidate. A start index behind the count ends it with CAP_ERROR.

Halt and revert
~~~~~~~~~~~~~~~

A halt raises ADP_HALTED, records the reason in ADP_STATUS, and leaves the
engine halted and not busy until the next start. The reasons are ERROR (1),
NORM (2), LOCK (3) and PUSH (4).

A previous set exists once a swap of this run's engine has fired
(``in_ev_fire`` with source engine). On an ERROR halt in continuous mode with
a previous set, the engine first pushes a revert swap, ``eng_push_revert =
1``, to ``1 - bank(S)``. tmo_in gives a revert push its index itself, the
count its check starts against plus 66, so ``eng_push_idx`` is not used and
no stale count can make the revert late. That bank still
holds the previous set, because the engine writes a bank only after the checks
of a block pass. ``adp_busy`` stays high until the verdict. A rejected revert
push sets REV_FAIL. No revert is pushed in the first block of a run or in
single-block mode.

A revert entry belongs to neither owner. It survives an abort and
``eng_flush``, and when a sync would make it late, tmo_in moves it to the new
count plus TMO_MIN_LEAD.

Events
~~~~~~

========= ======== =========================================================
Event     Bit      Raised for one clock when
========= ======== =========================================================
DONE      0        a candidate is written (single) or its first push is
                   accepted
REFUSED   1        a start is refused
HALTED    2        the engine halts
REJECTED  3        a block is rejected
CAP_ERROR 4        a start index was behind the count
========= ======== =========================================================

Pushing the same swap again after a sync raises no second DONE.

Targets and prototype
---------------------

Measurement
~~~~~~~~~~~

The targets are NMSE below -40 dB and at least 15 dB better ACPR within 20
capture blocks from zero coefficients, for one and for four 100 MHz carriers.

* NMSE is measured on 32,768 samples of amplifier output y after the last
  swap, against the DPD input x, with 64 samples dropped at each end. It is
  ``min over g, tau of sum |y - g x(n - tau)|^2 / sum |g x(n - tau)|^2``, with
  g complex and the delay tau searched within one sample (x delayed in the
  frequency domain). The delay is fitted because the loop defines time by the
  delay it estimates.
* ACPR is measured on the same samples with a Welch spectrum (Hann window of
  4,096, half overlap). It is the power in a 98.28 MHz channel centred 100 MHz
  beyond the outermost carrier, over the mean power of one carrier, taking
  the worse side.

Continuous adaptation must also hold for hours. The long run adapts from zero
coefficients for 500 blocks while the amplifier drifts: its knee falls by
0.5 dB and its AM/PM at saturation grows by 3 degrees, linearly over the
run, and the observation gain steps by 2 dB once, halfway. In every block
after the 20th, NMSE must be below -40 dB and ACPR at least 15 dB better than
without predistortion, and the engine must not halt. Because the amplifier
drifts, the ACPR without predistortion is measured in the same window on a
second copy of the amplifier, with the same drift, driven by the output of
zero coefficients. COEF_NORM must settle, which we take as a least-squares
slope over blocks 251 to 500 of no more than twice its standard error. The
same run over 100 blocks, with the drift and the step scaled to it, runs the
design in lockstep with the bit-true model.

Prototype
~~~~~~~~~

``dv/py/adp_proto.py`` runs the loop at block level in double precision. It
follows the structure above (8-bit coarse search, parabola, the generated
Farrow table, the moment matrix with its power-of-two scales, power-of-two
steps, the update delay and the leakage), but it is not a bit-true model.

* Source: NR OFDM at 30 kHz, 3,276 subcarriers per carrier, 16-QAM, eight
  rounds of clipping at 8 dB and filtering, at -16 dBFS RMS. Peaks are at
  -8 dBFS, so SHIFT is s = (2, 4, 5, 8, 9, 11) for orders 1 to 6.
* Amplifier: FIR ``[1, -0.10+0.05j, 0.02]``, Rapp AM/AM with p = 2 and unit
  saturation, AM/PM of ``30 deg * a^2 / (1 + a^2)``, FIR ``[1, 0.06-0.04j,
  -0.015]``. The input RMS is 9 dB below the knee. Uncorrected ACPR is
  -33.8 dBc for one carrier and -30.3 dBc for four.
* Observation: delay 255.5 samples, gain -3 dB, phase 70 degrees, white noise
  50 dB below the signal, 16-bit rounding.
* Settings: STEP_SHIFT (11, 11, 11, 13, 16, 19, 22) for orders 0 to 6,
  LEAK_SHIFT 7, one main pass, REFINE 3, update delay 2 samples.

=====  ========  =========  ========  =========
Block  1 carrier            4 carriers
-----  -------------------  -------------------
n      NMSE dB   ACPR dBc   NMSE dB   ACPR dBc
=====  ========  =========  ========  =========
0      -26.13    -33.81     -25.76    -30.32
1      -39.77    -46.03     -38.02    -44.19
2      -44.03    -50.77     -42.71    -49.90
3      -45.76    -52.14     -45.04    -52.62
4      -47.31    -53.33     -46.34    -53.47
5      -48.51    -54.64     -47.04    -54.28
6      -48.76    -56.08     -47.48    -54.63
7      -48.88    -55.54     -47.97    -55.11
8      -50.40    -56.49     -48.16    -54.98
9      -51.38    -58.91     -48.27    -55.77
10     -51.54    -59.46     -48.35    -55.43
11     -50.96    -60.27     -48.48    -55.86
12     -52.04    -59.72     -48.71    -55.39
13     -52.59    -60.88     -48.67    -55.64
14     -52.46    -59.63     -48.97    -55.13
15     -53.47    -61.34     -49.12    -55.77
16     -53.13    -60.03     -49.03    -55.73
17     -53.20    -60.68     -49.02    -55.64
18     -54.10    -61.67     -49.17    -56.51
19     -53.91    -62.55     -49.28    -56.15
20     -54.32    -62.16     -49.34    -56.60
=====  ========  =========  ========  =========

Both signals are below -40 dB NMSE and 15 dB better in ACPR from block 2. The
largest coefficient component grows to 1.26 and 1.28, inside the S18 range of
``[-2, 2)``, none saturates, and the squared norm is 6.1 and 4.7 after block
20. In a 60-block run the largest component creeps up to 1.46 and 1.65,
which the norm bound watches. Seeds 2 and 3 of the same command also pass,
with NMSE below -40 dB from block 1 or 2 and ACPR 15 dB better from block 2
to 4.

The delay estimate of a linear path (noise, gain and phase) is within 0.001
sample of the truth for both signals, over delays from 0 to 255.5 samples.
The 1/32-sample target is measured on such a path. With the amplifier in the
loop the estimate also holds the amplifier's own group delay, -0.020 to
-0.055 sample for one carrier and -0.029 to -0.034 for four, which the
coefficients absorb, so the estimate is not compared with the observation
delay alone there.

Convergence budget
~~~~~~~~~~~~~~~~~~

Seen from the whitened basis, a block moves each mode of the step-weighted
correlation ``diag(mu)^1/2 E[v v^H] diag(mu)^1/2`` (eigenvalue kappa) by the
gain ``K = 1 - exp(-P * 3072 * kappa)`` for P passes. The prototype's
``budget`` command lists the modes of a block for the default settings.

=============== ======== ======== =========================== ====================
Per-block gain  Modes    Modes    Left after 20 blocks        Leakage bias
K               1 carr.  4 carr.                              (LEAK_SHIFT 7)
=============== ======== ======== =========================== ====================
0.5 to 1        7        18       below -141 dB               below -44 dB
0.1 to 0.5      5        6        -19 to -105 dB              -24 to -41 dB
0.02 to 0.1     5        10       -4 to -17 dB                -12 to -23 dB
below 0.02      30       13       -3 to 0 dB                  large
=============== ======== ======== =========================== ====================

The fast modes carry the compression and the AM/PM of the low orders, and
they settle within the first two or three blocks. The slow modes are the
differences between neighbouring taps, which carry little power at 983.04
Msps, and the whitened orders 4 to 6, which the steps keep slow on purpose.
Letting them converge would trade a few dB of NMSE for coefficients far
outside ``[-2, 2)``, because the higher orders are nearly collinear. The
block error ``e0`` is what is left in those slow modes and in what the basis
cannot represent, which is why the table above levels out near -50 dB.

Leakage pulls every coefficient toward zero by ``2^-L`` per block, which
leaves a mode with gain K at about ``2^-L / (K + 2^-L)`` of its target. We
require L >= 7 (TMO_ADP_LEAK_MIN), so that modes faster than 0.1 per block
keep a bias below -24 dB. A larger L is allowed. It keeps more of the slow
modes, and the coefficients then grow further.

A single update overshoots its own sample when ``sum mu_i |v_i(n)|^2``
exceeds 2, so we keep that sum well below 2 on every sample. The default
steps give at most 0.85 for one carrier and 0.40 for four. Steps of 2^-10 for
orders 0 to 2 give 1.60 for one carrier. They also meet the targets, but one
of three seeds then fell back to -39.1 dB in block 2 after reaching -40 dB in
block 1, so we do not use them. Other settings that meet the targets with the
default steps are two main passes (-56.7 dB and -49.5 dB after block 20), no
cross terms (-55.7 dB and -47.6 dB) and an update delay of 4 samples
(-53.8 dB and -49.2 dB).

Continuous adaptation
~~~~~~~~~~~~~~~~~~~~~

While the change was formed from ``a >>> 16``, COEF_NORM rose in nearly every
block, to 24.3 for one carrier and 16.9 for four after 20 blocks on the
bit-true model (``make adapt`` with LOOP_DUT=model), against a bound of 32.
The floor of that shift added a near-constant change to every term in every
block, and the leakage bounds such a change only at ``2^L`` times its size.
The double-precision prototype has no such floor and showed norms of 6.1 and
4.7 at the same point. With the change formed from the whole state the same
run ends at 8.0 and 5.8, with NMSE of -53.5 dB and -49.4 dB and ACPR 26.8 dB
and 25.5 dB better after block 20. With the limit H of the whitening added,
``make adapt`` ends at 2.27 and 3.51, with NMSE of -50.66 dB and -48.92 dB
and ACPR 24.97 dB and 24.93 dB better after block 20, and both targets are
first met in block 2.

The long runs below start from zero coefficients with the default settings
and take 500 blocks each. NMSE and the ACPR gain are the worst over blocks 21
to 500, and the ACPR gain is taken against the same window without
predistortion. No block was rejected, no coefficient saturated and the
engine never halted.

================================ ============ ============ ============ ============
Figure                           1 carrier    4 carriers   1 carrier    4 carriers
                                 drift        drift        no drift     no drift
================================ ============ ============ ============ ============
Worst NMSE, blocks 21 to 500     -49.38 dB    -47.75 dB    -50.95 dB    -48.68 dB
Smallest ACPR gain               22.81 dB     24.25 dB     23.16 dB     24.51 dB
COEF_NORM at block 250           3.32         3.43         2.64         2.52
COEF_NORM at block 500           3.63         4.19         2.31         2.28
Largest COEF_NORM                3.77         4.78         3.61         3.89
Slope over blocks 251 to 500     +0.20        +0.49        -0.08        -0.03
(per 100 blocks, standard error) (0.01)       (0.02)       (0.01)       (0.01)
Largest coefficient component    1.037        1.473        0.935        1.407
Trend criterion                  missed       missed       met          met
================================ ============ ============ ============ ============

The drift columns come from ``make longrun`` and the others from ``make
longrun-steady``, which runs the same cases without the amplifier drift. Both
targets hold in every block, with at least 7.7 dB to spare in NMSE and 7.8 dB in
ACPR. The 2 dB step of the observation gain came between two captures, so
the next block simply measured the new loop gain.

The norm does not settle while the amplifier drifts, so those runs miss the
trend criterion. Before the limit H of the whitening, the same runs gave
slopes of +0.68 and +0.88 per 100 blocks, norms of 9.27 and 9.08 at block
500 and a largest component of 1.782 and 1.974, within 1.3% of the S18 limit
of 2. The 100-block run of ``make longrun-rtl``, whose drift is five times
faster per block, showed what follows from that. One component of its
four-carrier case saturated at 2 from block 55 on and set C_SAT, and blocks
93, 99 and 100 missed both targets (worst NMSE -36.71 dB, smallest ACPR gain
11.96 dB). On this amplifier the headroom of the coefficients, not
NORM_BOUND, is the first limit of continuous adaptation, and the limit H
buys that headroom. The two 100-block cases of ``make longrun-rtl``, run
with the limit on the model alone, saturate no component (largest 1.29 and
1.76), meet both targets in every block from 21 on (worst NMSE -49.43 dB and
-47.67 dB, smallest ACPR gain 22.05 dB and 24.19 dB) and give slopes of
+1.65 (0.25) and +2.72 (0.12) per 100 blocks. The model alone takes the
engine's open steps on its own nominal clocks, 83,504 to 83,763 a block
against the design's 80,349 to 80,616, so it captures other samples and
meets the drift at other blocks. These figures are those of another
experiment and are not to be compared with the design's below (see Closed
loop in the build flow). ``make longrun-rtl`` with
the limit keeps the RTL equal to the model in every block, saturates no
component (largest 1.095 and 1.689), meets both targets in every block from
21 on (worst NMSE -47.69 dB and -47.80 dB, smallest ACPR gain 22.08 dB and
23.80 dB) and gives slopes of +1.31 (0.13) and +1.38 (0.19) per 100 blocks.

Norm under drift
~~~~~~~~~~~~~~~~

To separate the engine's part of the rise from the amplifier's, ``make
longrun-ideal`` solves for the predistorter of the same basis in double
precision, on the long run's amplifier as it stands at blocks 20, 250, 375
and 500. It takes 16,384 samples of the case's input, aligns the amplifier
output by a fitted fractional delay and complex gain, and repeats the
direct-learning solve six times from zero coefficients. The ridge solutions
have settled by then (twelve solves change the one-carrier norm at block 500
from 0.365 to 0.366), but the plain solve has not (434.98 after six, 624.90
after twelve), so its figures only show its size and direction. The
observation noise is left out. The same solve is repeated with a ridge on the
coefficients of 10^-4, 10^-3 and 10^-2 of the mean basis power, which gives
the smallest coefficients for a given error. The engine's coefficients are
those of ``make longrun``, before and after the limit H of the whitening was
added to the design.

============================== ================== ================== ==============
Squared norm, block 250 to 500 1 carrier          4 carriers         NMSE at 500
============================== ================== ================== ==============
Least squares                  222.7 to 435.0     912.1 to 1,497.2   -72.9, -49.0 dB
Ridge 10^-4                    0.292 to 0.365     0.344 to 0.429     -57.5, -48.4 dB
Ridge 10^-3                    0.202 to 0.246     0.285 to 0.344     -52.1, -47.8 dB
Ridge 10^-2                    0.100 to 0.122     0.187 to 0.227     -42.4, -41.4 dB
Engine before the limit H      7.07 to 9.27       6.87 to 9.08       -51.7, -48.8 dB
Engine with H = -4             3.32 to 3.63       3.43 to 4.19       -49.4, -47.8 dB
============================== ================== ================== ==============

The engine's NMSE is the worst over blocks 21 to 500, one carrier first.
After six solves the plain least-squares predistorter grows by 95% (one
carrier) and 64% (four) over the second half. Its size lies in the nearly collinear orders 3 to 6,
where the last few dB of NMSE cost large coefficients of opposite sign, and
those grow fastest as the knee falls. With the ridge of 10^-4 the squared
norm is some twenty times smaller than the engine's at an NMSE close to the
engine's. With every ridge, though, the squared norm grows by 21% to 25% from
block 250 to block 500 while the NMSE gets worse by 0.7 to 1.4 dB, so the
smallest norm that holds a given NMSE grows by more than that. In that sense
the rise is the amplifier's, and a predistorter of this basis that tracks the
drift must grow with it.

The engine's own part is its excess over the ridge solutions. Before the
limit H, against the ridge of 10^-4, it sat in orders 2 and 3, with +3.24
and +3.05 at block 250 and +4.03 and +4.13 at block 500 for one carrier
(+3.22 and +3.09, then +4.27 and +3.95, for four). The engine's squared norm grew by 31% and 32% over the
second half, faster than the ridge solutions. A split of the engine's
coefficients into whitened orders, outside the make targets, put the excess
in the whitened orders 3 to 5. These are slow directions whose terms largely
cancel, and the engine followed a fixed fraction of the growing
least-squares solution along them. The order split was not repeated with the
limit H.

The limit H of the whitening (see Transform) is aimed at those directions.
An order whose pivot ``D_k`` is below ``2^-9`` keeps less than unit power and
therefore a smaller effective step, and the leakage holds its slow
directions nearer zero. We chose H = -4 from two values tried on a copy of
the model with the make targets' cases. With H = -3 the long runs gave
COEF_NORM 2.34 at block 250 and 2.77 at block 500, a slope of +0.17 (0.01)
per 100 blocks and a largest component of 0.98 for one carrier, and 3.73 and
5.06, +0.64 (0.01) and 1.69 for four. H = -4 gives the smaller slope and
norm on four carriers, and its figures are those of the table under
Continuous adaptation. The norm still rises by 9% and 22% over the second
half, as the ridge solutions do, so the trend criterion is still missed. The
limit buys coefficient headroom instead. The largest component falls from
1.974 to 1.473.

Since the smallest norm for a given NMSE rises on this drift, we do not expect
a change of the step, the leakage or the whitening to meet the trend
criterion on it. The criterion is missed and listed as a known issue.

Clocks per block
----------------

With REFINE = 3, one main pass, 47 terms and 98 clocks a division. The
alignment, pre-pass and whitening rows are those measured in the unit
testbenches of tmo_aln and tmo_lms_core. The push row runs from the edge that
ends the write-back to the verdict edge: two clocks to form I, the request,
and the verdict three edges after its accept edge. We measured it on the
second block of adp_sync_push (``make tb-sim-full-adp_sync_push``), which no
sync meets, with the sequencer's state and ``in_eng_push_done`` printed from
a copy of the RTL.

========================== ===================================== ==========
Phase                      Work                                  Clocks
========================== ===================================== ==========
Capture                    2,049 beats and the 32-clock loop     2,082
Coarse                     17 rounds x (31 + 2,048 + 8)          35,485
Fine                       2,048 + 16, peak test, one division   2,217
Refinement                 3 x (Horner 20 + 2,064 + one div.)    6,600
Gain                       2,064 + two divisions                 2,319
Pre-pass                   3,076 + 40, one division              3,204
Whitening                  24 divisions, 200 wide products       3,042
Main pass                  8 x 3,076 + 40                        24,648
Write-back                 47 reads, mapping, 47 writes          600
Push                       index, request and verdict            6
Total                                                            80,203
========================== ===================================== ==========

That is 163 us at 491.52 MHz, well under the 150,000 clocks that a block with
one main pass may take. Each further main pass adds 24,648 clocks, so the
three passes that LMS_CFG allows take 129,499. Waiting for the start index is
not counted. In continuous mode it is SWAP_LEAD / 2 clocks.

Registers
---------

The window spans 0x100 to 0x1FF. Offsets below are relative to 0x100.
tmo_adp answers every ``csr_adp_wr`` and ``csr_adp_rd`` with ``adp_ack`` in
the next clock, and a write takes effect at the edge that ends the clock of
``csr_adp_wr``. Only a refused start returns SLVERR. Writes to RO registers
are ignored with OKAY, and unlisted offsets read as zero. WSTRB is not
passed to the window, so every write acts on the whole word.

====== =============== ==== ============ =======================================================
Offset Name            Type Reset        Fields
====== =============== ==== ============ =======================================================
0x00   ADP_CTRL        RW   0            0 ENABLE (start and abort, reads as busy), 1 CONT
                                         (continuous mode)
0x04   ADP_STATUS      RO   0            3:0 state, 4 busy, 5 halted, 8:6 halt reason,
                                         9 revert pushed, 10 REV_FAIL, 11 previous set exists,
                                         15:12 last rejection reason, 16 V_SAT, 17 C_SAT
0x08   CAP_START_LO    RW   0            start index of a single-block capture, low half
0x0C   CAP_START_HI    RW   0            high half
0x10   CAP_LEAD        RW   1024         15:0 lead of a continuous first capture, at least 64
0x14   SWAP_LEAD       RW   1024         15:0 lead of an engine push, at least 128
0x18   POWER_FLOOR     RW   10737        mean power floor in LSB^2 (10737 is -50 dBFS)
0x1C   PEAK_FRAC       RW   64           7:0 peak fraction, U0.8
0x20   ALN_CFG         RW   0x3          1:0 REFINE
0x24   LMS_CFG         RW   0x701        2:0 main passes (0 acts as 1, above 3 as 3),
                                         12:8 LEAK_SHIFT (below 7 acts as 7)
0x28   STEP_LO         RW   0x0D0B0B0B   4:0, 12:8, 20:16, 28:24 STEP_SHIFT of orders 0 to 3
0x2C   STEP_HI         RW   0x00161310   4:0, 12:8, 20:16 STEP_SHIFT of orders 4 to 6
0x30   ERR_BOUND       RW   0x0019999A   block error bound, U8.24 (the reset value is -10 dB)
0x34   NORM_BOUND      RW   0x10000000   coefficient norm bound, COEF_NORM units (32)
0x40   BLOCKS          RO   0            blocks written since the last start
0x44   COARSE_LAG      RO   0            coarse lag p, S10 sign-extended
0x48   DELAY           RO   0            delay D, S22 with 12 fractional bits, sign-extended
0x4C   GINV_RE         RO   0            Ginv real part, S24 with 18 fractional bits
0x50   GINV_IM         RO   0            Ginv imaginary part
0x54   PWR             RO   0            mean reference power of the window, ``Px >> 11``
0x58   BLK_ERR         RO   0            block error, U8.24
0x5C   COEF_NORM       RO   0            norm of the last candidate
0x60   LAST_START_LO   RO   0            start index of the last armed capture, low half
0x64   LAST_START_HI   RO   0            high half
0x68   LAST_SWAP_LO    RO   0            index of the last engine push (not a revert), low half
0x6C   LAST_SWAP_HI    RO   0            high half
0x80   REJ_TXON        WC   0            rejections with reason 1
...    ...             WC   0            reason r at 0x80 + 4(r - 1)
0xAC   REJ_WHITEN      WC   0            rejections with reason 12
====== =============== ==== ============ =======================================================

The state field uses IDLE 0, ARMED 1, CAPTURE 2, ALIGN 3, PREPASS 4, WHITEN
5, LMS 6, WRITE 7, PUSH 8, REVERT 9 and HALTED 10. A result register takes
its value when the phase that forms it ends, so a capture rejection (codes 1
to 8) changes none, POWER sets PWR alone, PEAK also COARSE_LAG and GAIN also
DELAY, and a block that passes alignment also GINV_RE and GINV_IM. The
rejection counters are 32 bits, stop at 2^32 - 1 and are cleared by any
write.

Ports
-----

tmo_adp
~~~~~~~

tmo_adp replaces ``tmo_adp_none`` at the top level when ADP_EN is 1. It has
every port of ``tmo_adp_none``, with the same names, and the ports below. The
parameter CROSS_EN selects 47 or 35 terms.

============================ === ====== ===============================================
Extra port                   Dir Width  From, and use
============================ === ====== ===============================================
csr_adp_addr                 in  8      tmo_csr, byte offset in the window
csr_adp_wdata                in  32     tmo_csr, write data
csr_gain_wr                  in  1      tmo_csr, new: OUT_GAIN was written
in_valid_s1                  in  1      tmo_in, stage-1 beat
in_data_s1                   in  64     tmo_in
in_idx_s1                    in  64     tmo_in, lane-0 index
in_bank_s1                   in  2      tmo_in, bank tag per lane
in_byp_s1                    in  2      tmo_in, bypass tag per lane
in_txon_s1                   in  2      tmo_in, aligned tx_on per lane
in_txen_s1                   in  1      tmo_in, TX_EN of the beat
in_gap_s1                    in  1      tmo_in, gap flag
in_sync_s1                   in  1      tmo_in, count-moving sync on this beat
in_shift_s1                  in  24     tmo_in, SHIFT of the beat
in_count                     in  64     tmo_in, running count
in_bank_lock                 in  2      tmo_in, lock per bank
in_draining                  in  1      tmo_in, start check
in_swq_count                 in  3      tmo_in, start check
in_push_busy                 in  1      tmo_in, start check (host push in check)
in_sync_busy                 in  1      tmo_in, wait before a repeated push
in_ev_fire                   in  1      tmo_in, a swap fired
in_ev_fire_src               in  2      tmo_in, its source
in_ev_sync_moved             in  1      tmo_in, sync during a push check
in_eng_push_done             in  1      tmo_in, verdict of the engine push
in_eng_push_ok               in  1      tmo_in, push accepted
cnv_eng_rd_valid             in  1      tmo_cnv, coefficient read data valid
cnv_eng_rd_data              in  36     tmo_cnv, ``{im, re}``
============================ === ====== ===============================================

tmo_adp contains tmo_cap, tmo_aln, tmo_lms and tmo_div and has no logic of
its own beyond the OR of the two divider requests.

tmo_cap
~~~~~~~

============================ === ====== ===============================================
Port                         Dir Width  Description
============================ === ====== ===============================================
clk                          in  1
rst_n                        in  1
in_valid_s1                  in  1      stage-1 beat of tmo_in
in_data_s1                   in  64
in_idx_s1                    in  64
in_bank_s1                   in  2
in_byp_s1                    in  2
in_txon_s1                   in  2
in_txen_s1                   in  1
in_gap_s1                    in  1
in_sync_s1                   in  1
in_shift_s1                  in  24
in_count                     in  64     arming check
s_axis_obs_tvalid            in  1
s_axis_obs_tready            out 1      high outside reset
s_axis_obs_tdata             in  64
csr_gain_wr                  in  1      OUT_GAIN written
lms_cap_arm                  in  1      pulse, arm at lms_cap_start
lms_cap_start                in  64     start index S
lms_cap_disarm               in  1      pulse, abort
cap_armed                    out 1      waiting for S
cap_running                  out 1      capture in progress
cap_done                     out 1      pulse, block captured and valid
cap_reject                   out 1      pulse, with cap_reason
cap_reason                   out 4      rejection code 1 to 8
cap_error                    out 1      pulse, S was behind the count
cap_bank                     out 1      bank tag of sample S
cap_shift                    out 24     SHIFT of the start beat
cap_ref_exp                  out 4      ``e_x``
cap_obs_exp                  out 4      ``e_y``
aln_ref_rd                   in  1      read reference sample aln_ref_addr
aln_ref_addr                 in  12     sample index j
cap_ref_data                 out 32     ``{Q, I}``, in the clock after the read
aln_obs_rd                   in  1      read observation sample aln_obs_addr
aln_obs_addr                 in  12
cap_obs_data                 out 32     ``{Q, I}``, in the clock after the read
============================ === ====== ===============================================

tmo_aln
~~~~~~~

============================ === ====== ===============================================
Port                         Dir Width  Description
============================ === ====== ===============================================
clk                          in  1
rst_n                        in  1
lms_aln_start                in  1      pulse, align the captured block
lms_aln_abort                in  1      pulse, stop at once
lms_power_floor              in  32     copied settings
lms_peak_frac                in  8
lms_refine                   in  2
cap_ref_exp                  in  4
cap_obs_exp                  in  4
aln_ref_rd                   out 1      reference reads
aln_ref_addr                 out 12
cap_ref_data                 in  32
aln_obs_rd                   out 1      observation reads
aln_obs_addr                 out 12
cap_obs_data                 in  32
aln_div_start                out 1      divider request
aln_div_num                  out 96
aln_div_den                  out 48
div_done                     in  1
div_quo                      in  48
div_sat                      in  1
aln_done                     out 1      pulse, D and Ginv valid
aln_reject                   out 1      pulse, with aln_reason
aln_reason                   out 4      9, 10 or 11
aln_lag                      out 10     p
aln_delay                    out 22     D
aln_ginv_re                  out 24
aln_ginv_im                  out 24
aln_pwr                      out 32     PWR
lms_str_start                in  1      pulse, stream samples 508 to 3583
lms_str_ready                in  1      tmo_lms takes the sample on offer
aln_str_valid                out 1
aln_str_x                    out 32     ``x(n)``, ``{Q, I}``
aln_str_e0                   out 40     ``{im, re}`` of ``e0(n)``, S20 each
aln_str_last                 out 1      sample 3583
============================ === ====== ===============================================

tmo_lms
~~~~~~~

tmo_lms holds the sequencer and the window registers. It is large, and it may
be split into submodules below it without a change to these ports.

============================ === ====== ===============================================
Port                         Dir Width  Description
============================ === ====== ===============================================
clk                          in  1
rst_n                        in  1
csr_adp_wr                   in  1      window write
csr_adp_rd                   in  1      window read
csr_adp_addr                 in  8
csr_adp_wdata                in  32
adp_ack                      out 1
adp_rdata                    out 32
adp_err                      out 1
adp_busy                     out 1
adp_events                   out 5
in_count                     in  64
in_bank_lock                 in  2
in_draining                  in  1
in_swq_count                 in  3
in_push_busy                 in  1
in_sync_busy                 in  1
in_ev_fire                   in  1
in_ev_fire_src               in  2
in_ev_sync_moved             in  1
in_eng_push_done             in  1
in_eng_push_ok               in  1
eng_push_req                 out 1      level until in_eng_push_done
eng_push_bank                out 1
eng_push_idx                 out 64
eng_push_revert              out 1
eng_flush                    out 1      pulse on an abort
eng_cf_we                    out 1      coefficient write
eng_cf_bank                  out 1
eng_cf_addr                  out 6
eng_cf_re                    out 18
eng_cf_im                    out 18
eng_cf_rd_req                out 1      coefficient read
eng_cf_rd_bank               out 1
eng_cf_rd_addr               out 6
cnv_eng_rd_valid             in  1
cnv_eng_rd_data              in  36
lms_cap_arm                  out 1      capture control
lms_cap_start                out 64
lms_cap_disarm               out 1
cap_armed                    in  1      capture status
cap_running                  in  1
cap_done                     in  1
cap_reject                   in  1
cap_reason                   in  4
cap_error                    in  1
cap_bank                     in  1
cap_shift                    in  24
lms_aln_start                out 1      alignment control
lms_aln_abort                out 1
lms_power_floor              out 32     copied settings
lms_peak_frac                out 8
lms_refine                   out 2
aln_done                     in  1      alignment results
aln_reject                   in  1
aln_reason                   in  4
aln_lag                      in  10
aln_delay                    in  22
aln_ginv_re                  in  24
aln_ginv_im                  in  24
aln_pwr                      in  32
lms_str_start                out 1      error stream
lms_str_ready                out 1
aln_str_valid                in  1
aln_str_x                    in  32
aln_str_e0                   in  40
aln_str_last                 in  1
lms_div_start                out 1      divider request
lms_div_num                  out 96
lms_div_den                  out 48
div_done                     in  1
div_quo                      in  48
div_sat                      in  1
============================ === ====== ===============================================

tmo_div
~~~~~~~

============================ === ====== ===============================================
Port                         Dir Width  Description
============================ === ====== ===============================================
clk                          in  1
rst_n                        in  1
div_start                    in  1      pulse, operands sampled with it
div_num                      in  96     N
div_den                      in  48     D
div_busy                     out 1      from the start to the result
div_done                     out 1      pulse, 50 clocks after div_start
div_quo                      out 48     Q, held until the next start
div_sat                      out 1      zero divisor or overflow
============================ === ====== ===============================================

tmo_ram_sp
~~~~~~~~~~

Parameters DEPTH, ADDR_W and WIDTH. tmo_cap uses four, 2,048 x 39. With the
define TMO_RAM_MACRO the wrapper instantiates ``fakeram7_2048x39`` of the
ASAP7 platform, and otherwise a behavioural array. The platform's own model
of that macro merges a write with the old word, so simulation always uses the
behavioural array. Contents are not reset, and tmo_cap reads only words that
the current block wrote.

============================ === ====== ===============================================
Port                         Dir Width  Description
============================ === ====== ===============================================
clk                          in  1
ram_ce                       in  1      access in this clock
ram_we                       in  1      write when ram_ce is high
ram_addr                     in  ADDR_W
ram_wdata                    in  WIDTH
ram_rdata                    out WIDTH  word read in the previous clock, not defined
                                        after a write or an idle clock
============================ === ====== ===============================================

Tomelloso-DPD interface
=======================

The block has one clock, ``clk`` at 491.52 MHz, and one active-low reset.
Every input is sampled on the rising edge of ``clk``. We say a transfer is
accepted at edge t when its valid and ready are both high at that edge.

Ports
-----

========================= === ====== ================================================
Port                      Dir Width  Description
========================= === ====== ================================================
clk                       in  1      clock
rst_n                     in  1      reset, asserted asynchronously, released through
                                     a two-flop synchronizer
s_axis_tx_tvalid          in  1      transmit beat valid
s_axis_tx_tready          out 1      high in every clock outside reset
s_axis_tx_tdata           in  64     two samples, see below
m_axis_tx_tvalid          out 1      predistorted beat valid, no TREADY
m_axis_tx_tdata           out 64     two samples
s_axis_obs_tvalid         in  1      observation beat valid
s_axis_obs_tready         out 1      high in every clock outside reset
s_axis_obs_tdata          in  64     two observation samples
sync                      in  1      loads the sample counter, see below
tx_on                     in  1      high during downlink symbols
s_axil_aw*, w*, b*        --  --     AXI4-Lite write channels, 12-bit byte address,
                                     32-bit data, WSTRB
s_axil_ar*, r*            --  --     AXI4-Lite read channels
irq                       out 1      level, high while any enabled status bit is set
========================= === ====== ================================================

Beat packing
~~~~~~~~~~~~

========= ==================================
Bits      Field
========= ==================================
15:0      lane 0 I (earlier sample)
31:16     lane 0 Q
47:32     lane 1 I (later sample)
63:48     lane 1 Q
========= ==================================

Samples are two's complement. The observation stream has the same packing.

Stream timing
~~~~~~~~~~~~~

* A beat accepted at edge t is on ``m_axis_tx`` after edge t+31, in every
  build, bank and mode. Nothing else appears on ``m_axis_tx``.
* ``sync`` and ``tx_on`` are sampled with each accepted beat. A sync is taken
  on its rising edge, so a level held high is one sync. It is recognized only
  at edges where ``s_axis_tx_tready`` is high, and the level before the first
  such edge counts as low. A sync that moves the count restarts a host push
  that is in check, once, and a second one ends it with the rejection SYNC,
  so a push is answered even while such syncs keep arriving. A sync in a
  clock without an accepted beat is held and applies to the next beat. The beat
  that a sync applies to gives lane 0 the SYNC_LOAD value.
* The ready outputs are low in reset and are first high after the third
  rising edge of clk at which rst_n is high. They never fall outside reset.

AXI4-Lite
~~~~~~~~~

The slave accepts one write and one read at a time. It raises AWREADY and
WREADY together, in a clock where both AWVALID and WVALID are high and no
write response is pending, so both handshakes fall on one edge, the accept
edge e of the write. Registers change at edge e, except for the actions below
that wait for a verdict. The response is OKAY or SLVERR, never DECERR.
ARREADY is high when no read is pending; RDATA may follow several clocks
later. A read returns the value held in the clock after its accept edge, for
registers and coefficients alike, except that a read accepted at the same
edge as a write to the same address returns the value before the write. A
coefficient write accepted at edge e is therefore seen by reads accepted from
edge e+1 on. STATUS, SWAP_STATUS and the saturation counters follow their
events by at most two clocks, so a read accepted within two clocks of an
event may show the state before or after it. For a beat accepted at edge t
the saturation event is edge t+16 (SAT_BFG), t+27 (SAT_CNV) or t+31
(SAT_OUT). Reserved addresses read as zero and ignore writes, with OKAY.

WSTRB applies byte by byte to every read-write register and to STATUS. A
write to an action register (SWAP_PUSH, SWAP_CTRL, the counters and the
coefficients) acts on the whole word whatever WSTRB holds.

Registers
---------

Offsets are bytes. Unlisted bits read as zero and ignore writes.

================== ====== ==== ========== ===================================================
Name               Offset Type Reset      Fields
================== ====== ==== ========== ===================================================
ID                 0x000  RO   0x544D4F01 block identifier and version
FEATURES           0x004  RO   build      0 CROSS, 1 ADAPT, 15:8 number of coefficients,
                                          23:16 latency in clocks (32)
CTRL               0x008  RW   0x1        0 TX_EN (clear zeroes every output sample),
                                          1 BYPASS
STATUS             0x00C  W1C  0          sticky events, see below
IRQ_EN             0x010  RW   0          one enable per STATUS bit
TXON_DLY           0x014  RW   0          7:0 tx_on delay in samples
OUT_GAIN           0x018  RW   0x4000     15:0 gain, U2.14
SHIFT              0x01C  RW   0          4(k-1)+3 : 4(k-1) shift of order k, k = 1..6
SYNC_LOAD_LO       0x020  RW   0          low half of the value a sync loads
SYNC_LOAD_HI       0x024  RW   0          high half
COUNT_LO           0x028  RO   0          low half of the running count; a read
                                          captures the high half
COUNT_HI           0x02C  RO   0          high half captured by the last COUNT_LO read
SAT_BFG            0x030  WC   0          saturated lanes at the power shift
SAT_CNV            0x034  WC   0          saturated lanes at the convolution output
SAT_OUT            0x038  WC   0          saturated lanes at the output
SWAP_IDX_LO        0x040  RW   0          low half of the index of the next push
SWAP_IDX_HI        0x044  RW   0          high half
SWAP_PUSH          0x048  WO   --         0 BANK; a write pushes {BANK, SWAP_IDX}
SWAP_CTRL          0x04C  WO   --         0 FLUSH removes every host entry
SWAP_STATUS        0x050  RO   0          2:0 entries, 4 active bank, 5 bank 0 locked,
                                          6 bank 1 locked, 7 draining, 8 push in check,
                                          9 sync check pending, 12:10 last rejection,
                                          15:13 engine and revert entries
ADP window         0x100  --   --         adaptation registers, 0x100 to 0x1FF
COEF bank 0        0x400  RW   0          term i: RE at 0x400 + 8i, IM at 0x404 + 8i
COEF bank 1        0x600  RW   0          term i: RE at 0x600 + 8i, IM at 0x604 + 8i
================== ====== ==== ========== ===================================================

A coefficient word holds an S18 value in bits 17:0 and reads back
sign-extended to 32 bits. Writes take bits 17:0. Addresses of terms 47 to 63,
and of terms 35 to 46 in a build without cross terms, read as zero and ignore
writes with OKAY.

The saturation counters (WC: read-only, cleared by any write) are 32 bits
and stop at 2^32 - 1. Each counts lanes of valid beats, so it advances by up
to two per clock.

Read-only registers ignore writes and write-only registers read as zero, both
with OKAY. Address bits 1:0 are not decoded, so an unaligned address reaches
the word that holds it.

The adaptation window hands each access to the adaptation engine, one at a
time, with its byte offset (address bits 7:0) and the whole write data. The
response waits for the engine, which answers SLVERR for an access it refuses.
WSTRB does not reach the engine, so a window write acts on the whole word. In a
build without the adaptation side the window reads as zero and ignores writes,
with OKAY, and STATUS bits 8 to 12 stay clear.

STATUS bits
~~~~~~~~~~~

=== ================ =========================================================
Bit Name             Set when
=== ================ =========================================================
0   SWAP_FIRED       a swap entry fired
1   SWAP_REJECTED    a push was rejected (host or engine)
2   SWAP_LATE        a sync dropped an entry
3   COEF_REFUSED     a host coefficient write was refused
4   SAT_BFG          a power saturated
5   SAT_CNV          the convolution output saturated
6   SAT_OUT          the output saturated
7   SYNC_MOVED       a sync moved the count
8   ADP_DONE         the engine finished a block
9   ADP_REFUSED      an adaptation enable was refused
10  ADP_HALTED       the engine halted
11  BLK_REJECTED     a capture block was rejected
12  CAP_ERROR        a capture start index was already behind
=== ================ =========================================================

ADP_DONE is set once for each candidate: when it is written in single-block
mode, or when its first push is accepted in continuous mode. Pushing the same
swap again after a sync sets no second ADP_DONE.

Writing one clears a bit. ``irq`` is high while ``STATUS & IRQ_EN`` is not
zero. It follows a change of either register by at most two clocks.

Settings timing
~~~~~~~~~~~~~~~

TX_EN, BYPASS, OUT_GAIN, SHIFT and TXON_DLY are sampled with each accepted
beat. A beat accepted at edge t uses the values written at accept edges up to
t-1. A sync applied to a beat accepted at edge t loads the SYNC_LOAD value
written at accept edges up to t-2.

Swap push
~~~~~~~~~

A write to SWAP_PUSH accepted at edge e is checked against the running count
after edge e, as the specification describes, and its response comes after
the verdict: OKAY when the entry joins the queue, SLVERR with SWAP_REJECTED
when it is rejected. SWAP_STATUS 12:10 then holds the reason:

==== ====== ===============================================================
Code Name   The push
==== ====== ===============================================================
1    FULL   found four entries in the queue
2    LEAD   was less than 64 samples ahead of the count, or behind it
3    ORDER  was less than two samples after the last entry, or was a revert
            push that found the queue not empty
4    BUSY   was refused at once because the adaptation engine owns the
            queue, and never reached it
5    FAR    was more than 2^62 samples ahead of the count
6    SYNC   was in a check that two syncs moving the count had restarted
==== ====== ===============================================================

The reason stays until another host push is rejected. The verdict of a push
accepted at edge e falls at edge e+3, or by edge e+5 when a sync moves the
count during the check.

Coefficient writes
~~~~~~~~~~~~~~~~~~

A coefficient write accepted at edge e is refused, with SLVERR and
COEF_REFUSED, when its bank is locked in the clock before e or when the
adaptation engine is busy. Otherwise the bank holds the new value, and its
sums, within two clocks, and the response is OKAY. Reads are allowed at any
time and return the stored value.

Collisions
----------

=============================================== ==============================================
Requests that meet                              Outcome
=============================================== ==============================================
read and write of one address accepted in one   the read returns the value before the write
clock
W1C write to STATUS and a new event on the      the bit stays set
same bit in one clock
write to a counter and a saturation in one      the counter is cleared; events of that clock
clock                                           are not counted
COUNT_LO read and a beat in one clock           the snapshot holds the count after the edge
                                                at which the read is accepted
host push and engine push in one clock          host first; the engine push is checked after
                                                the host verdict
push verdict and a swap firing at one edge      a full queue stays full for that verdict
sync that moves the count during a push check   host push: the check restarts against the new
                                                count, and a second such sync ends it with
                                                SYNC; engine push: cancelled; revert push:
                                                the check restarts with index C + 66
sync that moves the count on the beat of a due  no swap fires; the sync rule decides the entry
swap
sync that reloads the running count             nothing changes; a due swap fires
coefficient write in the clock its bank locks   the lock in the clock before the accept edge
                                                decides
host write to the shadow bank with a swap to it refused (SLVERR), the swap fires with the old
pending                                         contents
FLUSH and a swap firing at one edge             the firing entry takes effect
two syncs before one beat                       one sync, with the SYNC_LOAD value of the beat
push verdict or FLUSH at the edge where a sync  the sync rule acts on the entries held before
check ends                                      the edge; an entry joining then stays, and an
                                                entry removed by both sets SWAP_LATE
push or coefficient write in the clock the      the engine state in the clock before the
adaptation engine becomes busy or idle          accept edge decides
read and write of the adaptation window         the read reaches the engine first
accepted in one clock
=============================================== ==============================================

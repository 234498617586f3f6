Registers
=========

The registers sit on the APB4 port. Addresses are byte addresses of 32-bit
registers and must be word aligned. An access to any address not listed here
completes with ``pslverr``. Reserved bits read as zero and ignore writes. The
C header ``sw/ck_ofdm_rx_regs.h`` gives the same map.

Access types:

.. list-table::
   :header-rows: 1

   * - Type
     - Meaning
   * - RW
     - Read and write.
   * - RO
     - Read only. A write completes with ``pslverr`` and changes nothing.
   * - W1C
     - Read. Writing 1 to a bit clears it, writing 0 leaves it.
   * - WO
     - Write only, with the side effect described. Reads return zero.
   * - RWT
     - Table. Read at any time. A write while ``ENABLE`` is set, or while
       the receiver drains after ``ENABLE`` is cleared, completes with
       ``pslverr`` and changes nothing.

Map
---

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Address
     - Name
     - Type
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - Bits 31:16 read 0x434B, bits 15:8 the map version (1), bits 7:0 the
       number of antennas of the build.
   * - 0x004
     - ``CTRL``
     - RW
     - Bit 0 ``ENABLE``. Reset 0.
   * - 0x008
     - ``COMMIT``
     - WO
     - Writing 1 to bit 0 checks the staged packet settings and commits them.
   * - 0x00C
     - ``STATE``
     - RO
     - Bit 0 the receiver is enabled, bits 3:1 the packet sequencer's state.
   * - 0x010
     - ``STATUS``
     - W1C
     - Sticky events, listed below. Reset 0.
   * - 0x014
     - ``IRQ_EN``
     - RW
     - One enable per ``STATUS`` bit. Reset 0.
   * - 0x018
     - ``IRQ_PENDING``
     - RO
     - ``STATUS`` and ``IRQ_EN``. ``irq`` is high while any bit is set.
   * - 0x020
     - ``PKT``
     - RW
     - Staged. Bit 0 ``CP_LONG`` (CP 128 when set, reset 0), bits 7:4
       ``ANT_MASK`` (reset: every antenna of the build), bits 25:16
       ``NUM_DATA``, data symbols per packet (reset 8).
   * - 0x024
     - ``FFT``
     - RW
     - Staged. Bits 8:0 ``FFT_SHIFT``, the FFT scaling schedule, bit s for
       stage s (reset 0x155).
   * - 0x028
     - ``TIMING0``
     - RW
     - Staged. Bits 6:0 ``NC`` energy window (reset 56), bits 15:8
       ``BACKOFF`` (reset 8), bits 22:16 ``TOL`` LS2 search half-width
       (reset 16), bits 31:24 ``LS2_PEAK_FRAC`` (reset 64).
   * - 0x02C
     - ``TIMING1``
     - RW
     - Staged. Bits 11:0 ``SEARCH_OFFSET``, signed (reset -32), bits 25:16
       ``SEARCH_LEN`` (reset 480).
   * - 0x030
     - ``TRACK``
     - RW
     - Staged. Bits 3:0 ``PHASE_GAIN``, 7:4 ``FREQ_GAIN``, 11:8
       ``SLOPE_GAIN``, 15:12 ``RATE_GAIN``, bit 16 ``NCO_EN``, bit 17
       ``SLIP_EN``. Reset 0x34131 (gains 1, 3, 1 and 4, both enables set).
   * - 0x034
     - ``EQ``
     - RW
     - Staged. Bits 7:0 ``OUT_SCALE`` (reset 45), bits 15:8
       ``WEIGHT_SCALE`` (reset 16).
   * - 0x038
     - ``SMOOTH``
     - RW
     - Staged. Bit 0 ``SMOOTH_EN``. Reset 1.
   * - 0x03C
     - ``SMOOTH_THR``
     - RW
     - Staged. Bits 15:0 ``SMOOTH_THR1`` (reset 64946), bits 31:16
       ``SMOOTH_THR2`` (reset 64555), the coherence thresholds of the
       smoothing set choice.
   * - 0x0C0
     - ``DET0``
     - RW
     - Live. Bits 7:0 ``PLATEAU_FRAC`` (reset 128), bits 15:8
       ``PLATEAU_HOLD`` (reset 32), bits 23:16 ``CONFIRM_FRAC`` (reset 20).
   * - 0x0C4
     - ``DET1``
     - RW
     - Live. Bits 10:0 ``ACC_LEN`` (reset 512), bits 27:16 ``FALL_TIMEOUT``
       (reset 1152).
   * - 0x100
     - ``RES_COARSE``
     - RO
     - Bits 15:0 the last coarse angle over lag 64, in turns of 2^16.
   * - 0x104
     - ``RES_RESIDUAL``
     - RO
     - The last NCO correction of the channel estimator.
   * - 0x108
     - ``RES_THETA1``
     - RO
     - Bits 15:0 theta1 of the last decision, a sample index.
   * - 0x10C
     - ``RES_THETA2``
     - RO
     - Bits 15:0 theta2 of the last decision.
   * - 0x110
     - ``RES_ESTIMATE``
     - RO
     - Bits 15:0 the timing estimate of the last decision.
   * - 0x114
     - ``RES_EXP``
     - RO
     - Bits 3:0 the block exponent of the last symbol.
   * - 0x118
     - ``RES_SLIPS``
     - RO
     - Bits 7:0 late slips and bits 15:8 early slips since the last decision,
       each saturating at 255.
   * - 0x11C
     - ``RES_FAIL``
     - RO
     - Bits 2:0 the reason code of the last decision, as the fine timing
       section of the arithmetic specification lists them.
   * - 0x120
     - ``RES_SMOOTH``
     - RO
     - Bits 1:0 the smoothing set of the last completed channel estimate,
       updated with ``chest_done``. Reset 0.
   * - 0x13C
     - ``CNT_CLEAR``
     - WO
     - Writing 1 to bit n clears counter n.
   * - 0x140 + 4n
     - ``CNT``
     - RO
     - Counter n, 32 bits, saturating. Reset 0.
   * - 0x180 + 0x40 h + 4 j
     - ``SMOOTH_TAP``
     - RW
     - Staged. Bits 11:0 tap j (0 to 8) of the set 0 smoothing window of
       half-width h (0 to 8), signed with 10 fraction bits. Reset: the
       default windows of set 0.
   * - 0x400 to 0x41C
     - ``SHORT_COEF``
     - RWT
     - Short-sequence coefficient codes, eight a word.
   * - 0x500 to 0x5FC
     - ``LONG_COEF``
     - RWT
     - Long-sequence coefficient codes, eight a word.
   * - 0x600 to 0x67C
     - ``LONG_QPSK``
     - RWT
     - QPSK code of the long sequence for each bin, sixteen a word.
   * - 0x700 to 0x73C
     - ``PILOT``
     - RWT
     - Pilot n: bits 8:0 the bin (0 to 511), bits 17:16 its QPSK code.
   * - 0x800 + 4 (81 (s - 1) + 9 h + j)
     - ``SMOOTH_SET_TAP``
     - RW
     - Staged. Bits 11:0 tap j (0 to 8) of the window of half-width h (0
       to 8) of smoothing set s (1 or 2), signed with 10 fraction bits.
       Reset: the default windows of sets 1 and 2.

The reset values are settings with which the reference model meets the
timing target on both the two-cluster indoor profile and the dense 48-sample
profile (``CONFIRM_FRAC`` 20, ``NC`` 56, ``BACKOFF`` 8, ``TOL`` 16,
``SEARCH_LEN`` 480). Fine timing places its estimate within a few positions
of the first path, sometimes just after it, so ``BACKOFF`` 8 keeps the window
start before the first path, and ``NC`` 56 keeps ``NC + BACKOFF`` one below
the largest sum that the commit check allows at CP 64. The detector's
section on the short-sequence confirm explains the confirm threshold. The reset smoothing windows are the
default windows that the channel estimator's smoothing section of the
arithmetic specification lists. The windows of set 0 start 0x40 bytes
apart, so the address decode takes h and j from address bits 9:6 and 5:2 of
the offset from 0x180. Words 9 to 15 of each window, and any address from
0x3C0 up to the tables, are not mapped. Sets 1 and 2 follow each other
without gaps from 0x800, 81 words a set and 9 words a window, so the word
number of the offset from 0x800 indexes the taps directly, up to 0xA84.
Addresses from 0xA88 to 0xBFC are not mapped.

Status bits
-----------

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``CFG_ERR``
     - A commit or an enable is refused.
   * - 1
     - ``SYNC_FAIL``
     - Fine timing fails on a packet.
   * - 2
     - ``DROP``
     - A packet is dropped at the symbol buffer.
   * - 3
     - ``FFT_OVF``
     - An FFT stage saturates.
   * - 4
     - ``VALID_MISMATCH``
     - The valids of the active antennas disagree.
   * - 5
     - ``EARLY_END_LOST``
     - A packet ended early but no beat could carry the early-end mark.
   * - 6
     - ``PKT_DONE``
     - A packet's last window has been issued.
   * - 7
     - ``FALSE_TRIG``
     - The detector abandons a trigger.
   * - 8
     - ``DETECT``
     - The detector triggers.
   * - 9
     - ``ALIGN_OVERRUN``
     - The framer cuts a packet because the alignment buffer would overwrite
       a sample that the packet still needs.

Counters
--------

.. list-table::
   :header-rows: 1

   * - n
     - Counts
   * - 0
     - Detector triggers
   * - 1
     - False triggers
   * - 2
     - Sync failures
   * - 3
     - Packets whose last window was issued
   * - 4
     - Dropped packets
   * - 5
     - Valid mismatches
   * - 6
     - Alignment overruns (cycles in which at least one packet is cut)
   * - 8 + a
     - Saturated sample cycles of antenna a (reads 0 for an antenna that the
       build lacks)

Counter 7 is not mapped.

Codes
-----

A correlator coefficient code has 2 bits for each of I and Q. Bit 1 is the
sign and bit 0 selects a magnitude of 3 instead of 1. Code n of a table sits
in bits 4m+3:4m of word n/8, where m is n mod 8, with the I code in the lower
two bits. A QPSK code has bit 0 set for a negative I part and bit 1 set for a
negative Q part. The QPSK code of bin b sits in bits 2m+1:2m of word b/16,
where m is b mod 16.

Commit check
------------

Writing ``COMMIT`` accepts the staged set only if every condition holds.
Otherwise ``CFG_ERR`` is set and the committed set is unchanged. P is 576
for CP 64 and 640 for CP 128.

- ``NUM_DATA`` is at least 1.
- ``ANT_MASK`` is not zero and names only antennas of the build.
- ``NC`` is 1 to 64 and ``TOL`` at most 64.
- ``NC + BACKOFF`` is at most CP + 1.
- ``SEARCH_LEN`` is at least 1 and at most P - ``NC`` - 2 ``TOL``.
- ``SEARCH_LEN + BACKOFF + TOL`` is at most P, which keeps the alignment
  buffer's margin for window slips.
- ``SEARCH_OFFSET`` is -256 to 255.

Setting ``ENABLE`` is refused with ``CFG_ERR`` unless every pilot lies on a
used bin (1 to 200 or 312 to 511) and no two pilots share a bin.

/* Cookstown-OFDM receive engine register map */

#ifndef CK_OFDM_RX_REGS_H
#define CK_OFDM_RX_REGS_H

/* Identification and control */
#define CK_REG_ID                 0x000u
#define CK_REG_CTRL               0x004u
#define CK_REG_COMMIT             0x008u
#define CK_REG_STATE              0x00Cu
#define CK_REG_STATUS             0x010u
#define CK_REG_IRQ_EN             0x014u
#define CK_REG_IRQ_PENDING        0x018u

#define CK_ID_MAGIC_SHIFT         16u
#define CK_ID_MAGIC_MASK          0xFFFF0000u
#define CK_ID_MAGIC               0x434Bu
#define CK_ID_VERSION_SHIFT       8u
#define CK_ID_VERSION_MASK        0x0000FF00u
#define CK_ID_NUM_ANT_SHIFT       0u
#define CK_ID_NUM_ANT_MASK        0x000000FFu

#define CK_CTRL_ENABLE            0x00000001u
#define CK_COMMIT_COMMIT          0x00000001u

#define CK_STATE_ENABLED          0x00000001u
#define CK_STATE_SEQ_SHIFT        1u
#define CK_STATE_SEQ_MASK         0x0000000Eu

/* Sticky status, interrupt enable and pending bits */
#define CK_STATUS_CFG_ERR         0x00000001u
#define CK_STATUS_SYNC_FAIL       0x00000002u
#define CK_STATUS_DROP            0x00000004u
#define CK_STATUS_FFT_OVF         0x00000008u
#define CK_STATUS_VALID_MISMATCH  0x00000010u
#define CK_STATUS_EARLY_END_LOST  0x00000020u
#define CK_STATUS_PKT_DONE        0x00000040u
#define CK_STATUS_FALSE_TRIG      0x00000080u
#define CK_STATUS_DETECT          0x00000100u
#define CK_STATUS_ALIGN_OVERRUN   0x00000200u
#define CK_STATUS_ALL             0x000003FFu

/* Staged packet settings */
#define CK_REG_PKT                0x020u
#define CK_PKT_CP_LONG            0x00000001u
#define CK_PKT_ANT_MASK_SHIFT     4u
#define CK_PKT_ANT_MASK_MASK      0x000000F0u
#define CK_PKT_NUM_DATA_SHIFT     16u
#define CK_PKT_NUM_DATA_MASK      0x03FF0000u

#define CK_REG_FFT                0x024u
#define CK_FFT_SHIFT_MASK         0x000001FFu

#define CK_REG_TIMING0            0x028u
#define CK_TIMING0_NC_SHIFT       0u
#define CK_TIMING0_NC_MASK        0x0000007Fu
#define CK_TIMING0_BACKOFF_SHIFT  8u
#define CK_TIMING0_BACKOFF_MASK   0x0000FF00u
#define CK_TIMING0_TOL_SHIFT      16u
#define CK_TIMING0_TOL_MASK       0x007F0000u
#define CK_TIMING0_PEAK_SHIFT     24u
#define CK_TIMING0_PEAK_MASK      0xFF000000u

#define CK_REG_TIMING1            0x02Cu
#define CK_TIMING1_OFFSET_SHIFT   0u
#define CK_TIMING1_OFFSET_MASK    0x00000FFFu
#define CK_TIMING1_LEN_SHIFT      16u
#define CK_TIMING1_LEN_MASK       0x03FF0000u

#define CK_REG_TRACK              0x030u
#define CK_TRACK_PHASE_GAIN_SHIFT 0u
#define CK_TRACK_FREQ_GAIN_SHIFT  4u
#define CK_TRACK_SLOPE_GAIN_SHIFT 8u
#define CK_TRACK_RATE_GAIN_SHIFT  12u
#define CK_TRACK_GAIN_MASK        0xFu
#define CK_TRACK_NCO_EN           0x00010000u
#define CK_TRACK_SLIP_EN          0x00020000u

#define CK_REG_EQ                 0x034u
#define CK_EQ_OUT_SCALE_SHIFT     0u
#define CK_EQ_OUT_SCALE_MASK      0x000000FFu
#define CK_EQ_WEIGHT_SCALE_SHIFT  8u
#define CK_EQ_WEIGHT_SCALE_MASK   0x0000FF00u

#define CK_REG_SMOOTH             0x038u
#define CK_SMOOTH_EN              0x00000001u
#define CK_REG_SMOOTH_THR         0x03Cu
#define CK_SMOOTH_THR1_SHIFT      0u
#define CK_SMOOTH_THR1_MASK       0x0000FFFFu
#define CK_SMOOTH_THR2_SHIFT      16u
#define CK_SMOOTH_THR2_MASK       0xFFFF0000u

/* Smoothing tap j (0 to 8) of the window for half-width h, set 0 */
#define CK_REG_SMOOTH_TAP(h, j)   (0x180u + 0x40u * (h) + 4u * (j))
#define CK_SMOOTH_TAP_MASK        0x00000FFFu
#define CK_SMOOTH_HALF            8u
#define CK_SMOOTH_TAP_ONE         1024u

/* Smoothing tap j of the window for half-width h, sets 1 and 2 */
#define CK_REG_SMOOTH_SET_TAP(s, h, j) (0x800u + 4u * (81u * ((s) - 1u) + 9u * (h) + (j)))
#define CK_SMOOTH_SETS            3u

/* Detector settings, used live */
#define CK_REG_DET0               0x0C0u
#define CK_DET0_PLATEAU_FRAC_SHIFT 0u
#define CK_DET0_PLATEAU_HOLD_SHIFT 8u
#define CK_DET0_CONFIRM_FRAC_SHIFT 16u
#define CK_DET0_FIELD_MASK        0xFFu
#define CK_REG_DET1               0x0C4u
#define CK_DET1_ACC_LEN_SHIFT     0u
#define CK_DET1_ACC_LEN_MASK      0x000007FFu
#define CK_DET1_FALL_TIMEOUT_SHIFT 16u
#define CK_DET1_FALL_TIMEOUT_MASK 0x0FFF0000u

/* Per-packet results */
#define CK_REG_RES_COARSE         0x100u
#define CK_REG_RES_RESIDUAL       0x104u
#define CK_REG_RES_THETA1         0x108u
#define CK_REG_RES_THETA2         0x10Cu
#define CK_REG_RES_ESTIMATE       0x110u
#define CK_REG_RES_EXP            0x114u
#define CK_REG_RES_SLIPS          0x118u
#define CK_RES_SLIPS_LATE_SHIFT   0u
#define CK_RES_SLIPS_EARLY_SHIFT  8u
#define CK_REG_RES_FAIL           0x11Cu
#define CK_REG_RES_SMOOTH         0x120u
#define CK_RES_SMOOTH_SET_MASK    0x00000003u

/* Counters */
#define CK_REG_CNT_CLEAR          0x13Cu
#define CK_CNT_DETECT             0u
#define CK_CNT_FALSE_TRIG         1u
#define CK_CNT_SYNC_FAIL          2u
#define CK_CNT_PACKET             3u
#define CK_CNT_DROP               4u
#define CK_CNT_MISMATCH           5u
#define CK_CNT_ALIGN_OVERRUN      6u
#define CK_CNT_SAT(a)             (8u + (a))
#define CK_REG_CNT(n)             (0x140u + 4u * (n))

/* Tables, writable only while disabled and not draining */
#define CK_REG_SHORT_COEF(w)      (0x400u + 4u * (w))
#define CK_SHORT_COEF_WORDS       8u
#define CK_REG_LONG_COEF(w)       (0x500u + 4u * (w))
#define CK_LONG_COEF_WORDS        64u
#define CK_COEF_PER_WORD          8u
#define CK_COEF_BITS              4u
#define CK_REG_LONG_QPSK(w)       (0x600u + 4u * (w))
#define CK_LONG_QPSK_WORDS        32u
#define CK_QPSK_PER_WORD          16u
#define CK_REG_PILOT(n)           (0x700u + 4u * (n))
#define CK_NUM_PILOTS             16u
#define CK_PILOT_BIN_MASK         0x000001FFu
#define CK_PILOT_QPSK_SHIFT       16u
#define CK_PILOT_QPSK_MASK        0x00030000u

#endif

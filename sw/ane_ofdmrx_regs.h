/* Register map of the Aneto-OFDMRX receiver (byte offsets from the APB base) */
#ifndef ANE_OFDMRX_REGS_H
#define ANE_OFDMRX_REGS_H

#define ANE_ID_OFFSET              0x000u
#define ANE_VERSION_OFFSET         0x004u
#define ANE_INSTANCE_OFFSET        0x008u
#define ANE_STATUS_OFFSET          0x00Cu
#define ANE_CTRL_OFFSET            0x010u
#define ANE_COMMIT_OFFSET          0x014u
#define ANE_CARRIER_OFFSET         0x018u
#define ANE_CARRIER_LIVE_OFFSET    0x01Cu
#define ANE_DET_THRESH_OFFSET      0x020u
#define ANE_DET_PLATEAU_OFFSET     0x024u
#define ANE_FT_WINDOW_OFFSET       0x028u
#define ANE_HDR_TIMEOUT_OFFSET     0x02Cu
#define ANE_LOSS_SHIFT_OFFSET      0x030u
#define ANE_SMOOTH_THRESH_OFFSET   0x034u
#define ANE_LLR_SHIFT_OFFSET       0x038u
#define ANE_TRACK_OFFSET           0x03Cu
#define ANE_IRQ_STATUS_OFFSET      0x040u
#define ANE_IRQ_ENABLE_OFFSET      0x044u
#define ANE_CNT_DETECT_OFFSET      0x080u
#define ANE_CNT_PPDU_OK_OFFSET     0x084u
#define ANE_CNT_FALSE_ALARM_OFFSET 0x088u
#define ANE_CNT_HDR_CRC_OFFSET     0x08Cu
#define ANE_CNT_HDR_RANGE_OFFSET   0x090u
#define ANE_CNT_HDR_TIMEOUT_OFFSET 0x094u
#define ANE_CNT_OVERFLOW_OFFSET    0x098u
#define ANE_CNT_SIG_LOSS_OFFSET    0x09Cu
#define ANE_CNT_RPT_DROP_OFFSET    0x0A0u
#define ANE_CNT_HDR_STALE_OFFSET   0x0A4u
/* Midambles received, counted when the last MID symbol of each is taken */
#define ANE_CNT_MIDAMBLE_OFFSET    0x0A8u
/* Tones that the channel update's gate skipped */
#define ANE_CNT_TRACK_SKIP_OFFSET  0x0ACu
/* Cycles in which the symbol buffer reader waited for a channel refresh */
#define ANE_CNT_TRACK_HOLD_OFFSET  0x0B0u

/* ID and VERSION */
#define ANE_ID_VALUE      0x414E4558u
#define ANE_VERSION_VALUE 0x00010005u

/* INSTANCE */
#define ANE_INSTANCE_ID_SHIFT 0u
#define ANE_INSTANCE_ID_MASK  0x0000000Fu

/* STATUS */
#define ANE_STATUS_BUSY_SHIFT           0u
#define ANE_STATUS_BUSY_MASK            0x00000001u
#define ANE_STATUS_COMMIT_PENDING_SHIFT 1u
#define ANE_STATUS_COMMIT_PENDING_MASK  0x00000002u
#define ANE_STATUS_ARMED_SHIFT          2u
#define ANE_STATUS_ARMED_MASK           0x00000004u
/* Outcome of the last commit, read once COMMIT is back at 0. The next
 * commit that is copied clears it. */
#define ANE_STATUS_COMMIT_REFUSED_SHIFT 3u
#define ANE_STATUS_COMMIT_REFUSED_MASK  0x00000008u

/* CTRL */
#define ANE_CTRL_ENABLE_SHIFT     0u
#define ANE_CTRL_ENABLE_MASK      0x00000001u
#define ANE_CTRL_SMOOTH_OFF_SHIFT 1u
#define ANE_CTRL_SMOOTH_OFF_MASK  0x00000002u
#define ANE_CTRL_DBG_EN_SHIFT     2u
#define ANE_CTRL_DBG_EN_MASK      0x00000004u

/* COMMIT */
#define ANE_COMMIT_REQ_SHIFT 0u
#define ANE_COMMIT_REQ_MASK  0x00000001u

/* CARRIER and CARRIER_LIVE */
#define ANE_CARRIER_BW_SHIFT       0u
#define ANE_CARRIER_BW_MASK        0x00000003u
#define ANE_CARRIER_BW_80          0u
#define ANE_CARRIER_BW_160         1u
#define ANE_CARRIER_BW_320         2u
/* A commit of this bandwidth or of an antenna mask of zero is refused */
#define ANE_CARRIER_BW_RESERVED    3u
#define ANE_CARRIER_ANT_MASK_SHIFT 4u
#define ANE_CARRIER_ANT_MASK_MASK  0x000000F0u

/* Thresholds and scales */
#define ANE_DET_THRESH_SHIFT    0u
#define ANE_DET_THRESH_MASK     0x0000FFFFu
#define ANE_DET_PLATEAU_SHIFT   0u
#define ANE_DET_PLATEAU_MASK    0x000000FFu
#define ANE_FT_WINDOW_SHIFT     0u
#define ANE_FT_WINDOW_MASK      0x00000FFFu
#define ANE_HDR_TIMEOUT_SHIFT   0u
#define ANE_HDR_TIMEOUT_MASK    0x0000FFFFu
#define ANE_LOSS_SHIFT_SHIFT    0u
#define ANE_LOSS_SHIFT_MASK     0x0000000Fu
#define ANE_SMOOTH_THRESH_SHIFT 0u
#define ANE_SMOOTH_THRESH_MASK  0x0000FFFFu
#define ANE_LLR_SHIFT_SHIFT     0u
#define ANE_LLR_SHIFT_MASK      0x0000000Fu

/* TRACK, taken by each PPDU when fine timing confirms it. The update is
 * H <- H + 2^-MU e x^H. A write of MU below the minimum stores the minimum,
 * since a larger step makes the update diverge. */
#define ANE_TRACK_UPDATE_EN_SHIFT 0u
#define ANE_TRACK_UPDATE_EN_MASK  0x00000001u
#define ANE_TRACK_MU_SHIFT        4u
#define ANE_TRACK_MU_MASK         0x000000F0u
#define ANE_TRACK_MU_MIN          2u
#define ANE_TRACK_RESET_VALUE     0x00000040u

/* IRQ_STATUS and IRQ_ENABLE */
#define ANE_IRQ_PPDU_DONE_SHIFT      0u
#define ANE_IRQ_PPDU_DONE_MASK       0x00000001u
#define ANE_IRQ_ABORT_SHIFT          1u
#define ANE_IRQ_ABORT_MASK           0x00000002u
#define ANE_IRQ_FALSE_ALARM_SHIFT    2u
#define ANE_IRQ_FALSE_ALARM_MASK     0x00000004u
#define ANE_IRQ_RPT_DROP_SHIFT       3u
#define ANE_IRQ_RPT_DROP_MASK        0x00000008u
#define ANE_IRQ_OVERFLOW_SHIFT       4u
#define ANE_IRQ_OVERFLOW_MASK        0x00000010u
#define ANE_IRQ_COMMIT_REFUSED_SHIFT 5u
#define ANE_IRQ_COMMIT_REFUSED_MASK  0x00000020u

#endif /* ANE_OFDMRX_REGS_H */

/* ==========================================================================
 * ctc_regs.h : Clarksdale-TTC register map for software
 * ========================================================================== */
#ifndef CTC_REGS_H
#define CTC_REGS_H

/* --------------------------------------------------------------------------
 * Identification and commands
 * -------------------------------------------------------------------------- */
#define CTC_CHIP_ID                 0x0000u
#define CTC_VERSION                 0x0001u
#define CTC_CMD                     0x0002u
#define CTC_CFG_STATUS              0x0003u
#define CTC_SCRUB_CNT               0x0004u
#define CTC_RANGE_ERR_CNT           0x0005u
#define CTC_COMMIT_CNT              0x0006u
#define CTC_COMMIT_REFUSED_CNT      0x0007u
#define CTC_LOAD_ERR_CNT            0x0008u

#define CTC_CHIP_ID_VALUE           0xC7C1u
#define CTC_VERSION_VALUE           0x0150u

#define CTC_CMD_COMMIT              (1u << 0)
#define CTC_CMD_SWAP                (1u << 1)
#define CTC_CMD_RELEASE             (1u << 2)
#define CTC_CMD_CLEAR               (1u << 3)
#define CTC_CMD_NOISE_RELEASE       (1u << 4)

#define CTC_CFG_STATUS_COMMIT_PENDING  (1u << 0)
#define CTC_CFG_STATUS_COMMIT_REFUSED  (1u << 1)
#define CTC_CFG_STATUS_RANGE_ERR       (1u << 2)
#define CTC_CFG_STATUS_LOAD_ERR        (1u << 3)

/* --------------------------------------------------------------------------
 * Static configuration
 * -------------------------------------------------------------------------- */
#define CTC_PHASE                   0x0010u
#define CTC_DEAD_TIME               0x0011u
#define CTC_L1A_DELAY               0x0012u
#define CTC_SKEW_A                  0x0013u
#define CTC_SKEW_B                  0x0014u
#define CTC_SKEW_SEL                0x0015u
#define CTC_L1_LATENCY              0x0016u
#define CTC_WINDOW                  0x0017u
#define CTC_ECR_RESET_LO            0x0018u
#define CTC_ECR_RESET_HI            0x0019u
#define CTC_ROAD_WIDTH              0x001Au
#define CTC_BUSY_THRESHOLD          0x001Bu
#define CTC_TP_BOARD_MASK           0x001Cu
#define CTC_TP_WIDTH                0x001Du
#define CTC_CAL_COUNT               0x001Eu
#define CTC_CAL_SPACING             0x001Fu
#define CTC_HIST_BOARD              0x0020u
#define CTC_STREAM_EN               0x0021u
#define CTC_STREAM_SLOTS            0x0022u
#define CTC_DRIFT_EN                0x0023u
#define CTC_GAP_BCID                0x0024u
#define CTC_DRIFT_PERIOD            0x0025u
#define CTC_DRIFT_XING              0x0026u
#define CTC_DRIFT_TARGET            0x0027u
#define CTC_DRIFT_AVG               0x0028u
#define CTC_DRIFT_THRESHOLD         0x0029u
#define CTC_DRIFT_CAPTURE           0x002Au
#define CTC_FAILOVER_EN             0x002Bu
#define CTC_FCMD_PRIMARY            0x002Cu
#define CTC_FAILOVER_LIMIT          0x002Du
#define CTC_R3_LATENCY              0x002Eu
#define CTC_R3_BUFFERS              0x002Fu
#define CTC_NOISE_FIRST             0x0040u
#define CTC_NOISE_LAST              0x0041u
#define CTC_NOISE_PERIOD            0x0042u
#define CTC_NOISE_THRESHOLD         0x0043u
#define CTC_NOISE_AUTOMASK          0x0044u
#define CTC_NOISE_MASK_LIMIT        0x0045u
#define CTC_TP_DELAY(b)             (0x0030u + (unsigned)(b))
#define CTC_CH_CFG(c)               (0x0100u + (unsigned)(c))
#define CTC_ACTIVE(a)               (0x8000u | (unsigned)(a))

#define CTC_SKEW_SEL_BCR            (1u << 0)
#define CTC_SKEW_SEL_ECR            (1u << 1)
#define CTC_SKEW_SEL_TP             (1u << 2)
#define CTC_SKEW_SEL_CAL            (1u << 3)

#define CTC_WINDOW_LEN_SHIFT        0
#define CTC_WINDOW_LEN_MASK         0x0007u
#define CTC_WINDOW_PRE_SHIFT        4
#define CTC_WINDOW_PRE_MASK         0x0070u

#define CTC_TP_DELAY_FINE_MASK      0x003Fu
#define CTC_TP_DELAY_COARSE_SHIFT   8
#define CTC_TP_DELAY_COARSE_MASK    0x0700u

#define CTC_CH_CFG_FINE_MASK        0x003Fu
#define CTC_CH_CFG_COARSE_SHIFT     8
#define CTC_CH_CFG_COARSE_MASK      0x0F00u
#define CTC_CH_CFG_MASK             (1u << 15)

/* Legal ranges */
#define CTC_FINE_MAX                39u
#define CTC_L1_LATENCY_MIN          16u
#define CTC_L1_LATENCY_MAX          480u
#define CTC_WIN_LEN_MAX             5u
#define CTC_ROAD_WIDTH_MAX          2u
#define CTC_BUSY_THRESHOLD_MAX      16u
#define CTC_NOISE_BCID_MAX          3546u
#define CTC_NOISE_PERIOD_MAX        12u
#define CTC_NOISE_MASK_LIMIT_MAX    256u
#define CTC_R3_LATENCY_MIN          16u
#define CTC_R3_LATENCY_MAX          480u
#define CTC_R3_BUFFERS_MIN          1u
#define CTC_R3_BUFFERS_MAX          16u

/* Reset values of the noise monitor settings */
#define CTC_NOISE_FIRST_RESET       3444u
#define CTC_NOISE_LAST_RESET        3546u
#define CTC_NOISE_PERIOD_RESET      4u
#define CTC_NOISE_THRESHOLD_RESET   100u
#define CTC_NOISE_AUTOMASK_RESET    0u
#define CTC_NOISE_MASK_LIMIT_RESET  16u

/* Reset values of the regional readout settings */
#define CTC_R3_LATENCY_RESET        400u
#define CTC_R3_BUFFERS_RESET        8u

/* --------------------------------------------------------------------------
 * Status
 * -------------------------------------------------------------------------- */
#define CTC_TIMING_STATUS           0x0200u
#define CTC_FRAME_SBE_CNT           0x0201u
#define CTC_FRAME_DBE_CNT           0x0202u
#define CTC_WRITE_ERR_CNT           0x0203u
#define CTC_ORBIT_ERR_CNT           0x0204u
#define CTC_STROBE_ERR_CNT          0x0205u
#define CTC_BCID                    0x0206u
#define CTC_EVCNT_LO                0x0207u
#define CTC_EVCNT_HI                0x0208u
#define CTC_XING                    0x0209u
#define CTC_FRAME_NUM_LO            0x020Au
#define CTC_FRAME_NUM_HI            0x020Bu
#define CTC_R3_NUM_LO               0x020Cu
#define CTC_R3_NUM_HI               0x020Du
#define CTC_R3_MASK_ERR_CNT         0x020Eu
#define CTC_DROP_CNT(b)             (0x0210u + (unsigned)(b))
#define CTC_L1_SBE_CNT              0x0220u
#define CTC_L1_DBE_CNT              0x0221u
#define CTC_L1_STALE_CNT            0x0222u
#define CTC_READOUT_STATUS          0x0228u
#define CTC_BUSY_EVENT_CNT          0x0229u
#define CTC_STREAM_LOST_CNT         0x022Au
#define CTC_R3_LOST_CNT             0x022Bu
#define CTC_TP_IGNORED_CNT          0x0230u
#define CTC_TP_STATUS               0x0231u
#define CTC_SCAN_STATUS             0x0238u
#define CTC_HIST_LOST_CNT           0x0239u
#define CTC_SWAP_XING               0x023Au
#define CTC_DRIFT_STATUS            0x0240u
#define CTC_GAP_SENT_CNT            0x0241u
#define CTC_GAP_SKIP_CNT            0x0242u
#define CTC_GAP_VOID_CNT            0x0243u
#define CTC_DRIFT_REJ_CNT           0x0244u
#define CTC_MOVE_APPLIED_CNT        0x0245u
#define CTC_MOVE_REFUSED_CNT        0x0246u
#define CTC_MOVE_DROPPED_CNT        0x0247u
#define CTC_FAILOVER_STATUS         0x0250u
#define CTC_A_MISS_CNT              0x0251u
#define CTC_A_SBE_CNT               0x0252u
#define CTC_A_DBE_CNT               0x0253u
#define CTC_B_MISS_CNT              0x0254u
#define CTC_B_SBE_CNT               0x0255u
#define CTC_B_DBE_CNT               0x0256u
#define CTC_SWITCH_CNT              0x0257u
#define CTC_SUBST_CNT               0x0258u
#define CTC_MISMATCH_CNT            0x0259u
#define CTC_NOISE_STATUS            0x0260u
#define CTC_NOISE_BANK_NUM          0x0261u
#define CTC_NOISE_INTERVAL          0x0262u
#define CTC_NOISE_SKIP_CNT          0x0263u
#define CTC_NOISE_CUT_CNT           0x0264u
#define CTC_NOISE_MASK_CNT          0x0265u
#define CTC_NOISE_FLAG_CNT          0x0266u
#define CTC_NOISE_FLAGGED(w)        (0x0270u + (unsigned)(w))
#define CTC_AUTO_MASK(w)            (0x0280u + (unsigned)(w))
#define CTC_DRIFT_NET(c)            (0x0300u + (unsigned)(c))
#define CTC_NOISE_COUNT(c)          (0x0500u + (unsigned)(c))

#define CTC_TIMING_STATUS_RUNNING     (1u << 0)
#define CTC_TIMING_STATUS_BC_LOCKED   (1u << 1)
#define CTC_TIMING_STATUS_STROBE_ERR  (1u << 2)
#define CTC_TIMING_STATUS_ORBIT_ERR   (1u << 3)
#define CTC_TIMING_STATUS_FRAME_DBE   (1u << 4)
#define CTC_TIMING_STATUS_WRITE_ERR   (1u << 5)
#define CTC_TIMING_STATUS_R3_MASK_ERR (1u << 6)

#define CTC_READOUT_STATUS_RUN_LOST   (1u << 0)
#define CTC_READOUT_STATUS_BUSY       (1u << 1)
#define CTC_READOUT_STATUS_STREAM_LOST (1u << 2)
#define CTC_READOUT_STATUS_R3_LOST    (1u << 3)
#define CTC_READOUT_STATUS_FREE_SHIFT 8
#define CTC_READOUT_STATUS_FREE_MASK  0x1F00u

#define CTC_TP_STATUS_BUSY            (1u << 0)
#define CTC_TP_STATUS_IGNORED         (1u << 1)

#define CTC_DRIFT_STATUS_MOVE_REFUSED (1u << 0)

#define CTC_FAILOVER_STATUS_ACTIVE_B  (1u << 0)
#define CTC_FAILOVER_STATUS_A_UP      (1u << 1)
#define CTC_FAILOVER_STATUS_B_UP      (1u << 2)
#define CTC_FAILOVER_STATUS_A_TRUSTED (1u << 3)
#define CTC_FAILOVER_STATUS_B_TRUSTED (1u << 4)
#define CTC_FAILOVER_STATUS_OFFSET    (1u << 5)

#define CTC_NOISE_STATUS_BANK_VALID   (1u << 0)
#define CTC_NOISE_STATUS_BANK_CUT     (1u << 1)
#define CTC_NOISE_STATUS_LIMIT_HIT    (1u << 2)
#define CTC_NOISE_STATUS_DECISION_WAITING (1u << 3)

/* AUTO_MASK[w] and NOISE_FLAGGED[w] hold channels 16w to 16w + 15; a 1
 * written to AUTO_MASK[w] clears that bit at the next orbit boundary. */
#define CTC_CHANNEL_WORD(c)           ((unsigned)(c) >> 4)
#define CTC_CHANNEL_BIT(c)            (1u << ((unsigned)(c) & 15u))

/* Frames are sent XORed with this pattern (interface 4.1) */
#define CTC_FRAME_XOR               0x5A35u

#define CTC_SCAN_STATUS_HIST_READY    (1u << 0)
#define CTC_SCAN_STATUS_FROZEN_VALID  (1u << 1)
#define CTC_SCAN_STATUS_SWAP_PENDING  (1u << 2)
#define CTC_SCAN_STATUS_SWEEP_BUSY    (1u << 3)
#define CTC_SCAN_STATUS_HIST_LOST     (1u << 4)

/* --------------------------------------------------------------------------
 * Frozen histogram banks
 * -------------------------------------------------------------------------- */
#define CTC_TRIPLE(b, k)            (0x0400u + 8u * (unsigned)(b) + (unsigned)(k))
#define CTC_TRIPLE_PREV_LO          0u
#define CTC_TRIPLE_PREV_HI          1u
#define CTC_TRIPLE_TRIG_LO          2u
#define CTC_TRIPLE_TRIG_HI          3u
#define CTC_TRIPLE_NEXT_LO          4u
#define CTC_TRIPLE_NEXT_HI          5u
#define CTC_TRIPLE_L1A_LO           6u
#define CTC_TRIPLE_L1A_HI           7u
#define CTC_BCID_HIST(n)            (0x1000u + (unsigned)(n))
#define CTC_FINE_HIST(c, f)         (0x4000u + 64u * (unsigned)(c) + (unsigned)(f))

#define CTC_BCID_BINS               3564u
#define CTC_FINE_BINS               40u

/* --------------------------------------------------------------------------
 * Event words
 * -------------------------------------------------------------------------- */
#define CTC_WORD_TYPE(w)            (((w) >> 28) & 0xFu)
#define CTC_WT_HDR0                 0xAu
#define CTC_WT_HDR1                 0xBu
#define CTC_WT_XING                 0xCu
#define CTC_WT_HIT                  0x8u
#define CTC_WT_TRAILER              0xEu
#define CTC_WT_FRAME_HDR0           0x9u
#define CTC_WT_FRAME_HDR1           0xDu
#define CTC_WT_PKT_HDR0             0x6u
#define CTC_WT_PKT_HDR1             0x7u

#define CTC_HDR0_L1ID_NA            (1u << 27)
#define CTC_HDR0_L1ID_MASK          0x00FFFFFFu

#define CTC_HDR1_BUSY               (1u << 27)
#define CTC_HDR1_BCID_NA            (1u << 26)
#define CTC_HDR1_NODATA             (1u << 25)
#define CTC_HDR1_DBE                (1u << 24)
#define CTC_HDR1_SBE                (1u << 23)
#define CTC_HDR1_TRUNC              (1u << 22)
#define CTC_HDR1_OVERFLOW           (1u << 21)
#define CTC_FRAME_HDR1_LOST         (1u << 27)
#define CTC_HDR1_LEN_SHIFT          12
#define CTC_HDR1_LEN_MASK           0x7000u

/* Regional readout packets */
#define CTC_PKT_HDR0_MASK_SHIFT     24
#define CTC_PKT_HDR0_MASK_MASK      0x0F000000u
#define CTC_PKT_HDR0_NUM_MASK       0x00FFFFFFu
#define CTC_PKT_HDR1_LOST           (1u << 27)
#define CTC_PKT_HDR1_FRAME_LOSS     (1u << 26)
#define CTC_PKT_HDR1_NODATA         (1u << 25)
#define CTC_PKT_HDR1_DBE            (1u << 24)
#define CTC_PKT_HDR1_SBE            (1u << 23)
#define CTC_PKT_HDR1_TRUNC          (1u << 22)
#define CTC_PKT_HDR1_OVERFLOW       (1u << 21)
#define CTC_PKT_HDR1_BCID_MASK      0x0FFFu

/* Channel c lies in region ((c / 16) mod 4) of the request mask */
#define CTC_R3_REGION(c)            (((unsigned)(c) >> 4) & 3u)

#endif

/* Quezon-DMC register map */

#ifndef QZ_DMC_REGS_H
#define QZ_DMC_REGS_H

/* Offsets are byte addresses on the APB port; every register is 32 bits. */

/* ID */
#define QZ_DMC_ID                              0x000u
#define QZ_DMC_ID_RESET                        0x515A0001u

/* BUILD */
#define QZ_DMC_BUILD                           0x004u
#define QZ_DMC_BUILD_SUBCH_SHIFT               0u
#define QZ_DMC_BUILD_SUBCH_MASK                0x0000000Fu
#define QZ_DMC_BUILD_RANKS_SHIFT               4u
#define QZ_DMC_BUILD_RANKS_MASK                0x000000F0u
#define QZ_DMC_BUILD_DATA_BYTES_SHIFT          8u
#define QZ_DMC_BUILD_DATA_BYTES_MASK           0x0000FF00u
#define QZ_DMC_BUILD_ID_W_SHIFT                16u
#define QZ_DMC_BUILD_ID_W_MASK                 0x00FF0000u
#define QZ_DMC_BUILD_RESET_LARGE               0x00064022u
#define QZ_DMC_BUILD_RESET_SMALL               0x00062011u

/* CTRL */
#define QZ_DMC_CTRL                            0x008u
#define QZ_DMC_CTRL_RESET                      0x00000000u
#define QZ_DMC_CTRL_ENABLE_SHIFT               0u
#define QZ_DMC_CTRL_ENABLE_MASK                0x00000001u
#define QZ_DMC_CTRL_START_MODE_SHIFT           1u
#define QZ_DMC_CTRL_START_MODE_MASK            0x00000002u
#define QZ_DMC_CTRL_START_MODE_INIT            0u
#define QZ_DMC_CTRL_START_MODE_RESUME          1u
/* Bit 2s + r of AWAKE_RANKS: in the resume mode, subchannel s, rank r gets no SRX */
#define QZ_DMC_CTRL_AWAKE_RANKS_SHIFT          4u
#define QZ_DMC_CTRL_AWAKE_RANKS_MASK           0x000000F0u

/* STATUS */
#define QZ_DMC_STATUS                          0x00Cu
#define QZ_DMC_STATUS_RESET                    0x00000000u
#define QZ_DMC_STATUS_RUNNING_SHIFT            0u
#define QZ_DMC_STATUS_RUNNING_MASK             0x00000001u
#define QZ_DMC_STATUS_INIT_DONE_SHIFT          1u
#define QZ_DMC_STATUS_INIT_DONE_MASK           0x00000002u
#define QZ_DMC_STATUS_IDLE_SHIFT               2u
#define QZ_DMC_STATUS_IDLE_MASK                0x00000004u
#define QZ_DMC_STATUS_ADR_ACTIVE_SHIFT         3u
#define QZ_DMC_STATUS_ADR_ACTIVE_MASK          0x00000008u
#define QZ_DMC_STATUS_ADR_DONE_SHIFT           4u
#define QZ_DMC_STATUS_ADR_DONE_MASK            0x00000010u
#define QZ_DMC_STATUS_ISOLATING_SHIFT          5u
#define QZ_DMC_STATUS_ISOLATING_MASK           0x00000020u
#define QZ_DMC_STATUS_RH_SWEEP_SHIFT           6u
#define QZ_DMC_STATUS_RH_SWEEP_MASK            0x00000040u
#define QZ_DMC_STATUS_DEGRADED_SHIFT           8u
#define QZ_DMC_STATUS_DEGRADED_MASK            0x00000F00u
#define QZ_DMC_STATUS_POWER_DOWN_SHIFT         12u
#define QZ_DMC_STATUS_POWER_DOWN_MASK          0x0000F000u
#define QZ_DMC_STATUS_SELF_REFRESH_SHIFT       16u
#define QZ_DMC_STATUS_SELF_REFRESH_MASK        0x000F0000u
/* Bit 2s + r of DEGRADED, POWER_DOWN and SELF_REFRESH is subchannel s, rank r */
#define QZ_DMC_STATUS_RANK_BIT(s, r)           (2u * (unsigned)(s) + (unsigned)(r))

/* MAP (locked) */
#define QZ_DMC_MAP                             0x010u
#define QZ_DMC_MAP_RESET                       0x00000000u
#define QZ_DMC_MAP_BG_HASH_SHIFT               0u
#define QZ_DMC_MAP_BG_HASH_MASK                0x00000001u

/* CAPACITY (locked), in MiB */
#define QZ_DMC_CAPACITY                        0x014u
#define QZ_DMC_CAPACITY_SHIFT                  0u
#define QZ_DMC_CAPACITY_MASK                   0x000FFFFFu
#define QZ_DMC_CAPACITY_RESET_LARGE            32768u
#define QZ_DMC_CAPACITY_RESET_SMALL            8192u

/* PERSIST_BASE and PERSIST_LIMIT (locked), in 4 KiB pages */
#define QZ_DMC_PERSIST_BASE                    0x018u
#define QZ_DMC_PERSIST_BASE_RESET              0x00000000u
#define QZ_DMC_PERSIST_BASE_SHIFT              0u
#define QZ_DMC_PERSIST_BASE_MASK               0x0FFFFFFFu
#define QZ_DMC_PERSIST_LIMIT                   0x01Cu
#define QZ_DMC_PERSIST_LIMIT_RESET             0x00000000u
#define QZ_DMC_PERSIST_LIMIT_SHIFT             0u
#define QZ_DMC_PERSIST_LIMIT_MASK              0x0FFFFFFFu
#define QZ_DMC_PAGE_SHIFT                      12u

/* REF (locked) */
#define QZ_DMC_REF                             0x020u
#define QZ_DMC_REF_RESET                       0x00000440u
#define QZ_DMC_REF_SAMEBANK_SHIFT              0u
#define QZ_DMC_REF_SAMEBANK_MASK               0x00000001u
#define QZ_DMC_REF_POSTPONE_SHIFT              4u
#define QZ_DMC_REF_POSTPONE_MASK               0x000000F0u
#define QZ_DMC_REF_PULLIN_SHIFT                8u
#define QZ_DMC_REF_PULLIN_MASK                 0x00000F00u

/* SCHED_WM (locked) */
#define QZ_DMC_SCHED_WM                        0x024u
#define QZ_DMC_SCHED_WM_RESET                  0x00001030u
#define QZ_DMC_SCHED_WM_WM_HIGH_SHIFT          0u
#define QZ_DMC_SCHED_WM_WM_HIGH_MASK           0x0000007Fu
#define QZ_DMC_SCHED_WM_WM_LOW_SHIFT           8u
#define QZ_DMC_SCHED_WM_WM_LOW_MASK            0x00007F00u

/* SCHED_CAP (locked) */
#define QZ_DMC_SCHED_CAP                       0x028u
#define QZ_DMC_SCHED_CAP_RESET                 0x04000100u
#define QZ_DMC_SCHED_CAP_STARVE_CAP_SHIFT      0u
#define QZ_DMC_SCHED_CAP_STARVE_CAP_MASK       0x0000FFFFu
#define QZ_DMC_SCHED_CAP_WRITE_AGE_CAP_SHIFT   16u
#define QZ_DMC_SCHED_CAP_WRITE_AGE_CAP_MASK    0xFFFF0000u

/* PD_IDLE (locked), 0 disables power-down */
#define QZ_DMC_PD_IDLE                         0x02Cu
#define QZ_DMC_PD_IDLE_RESET                   0x00000000u
#define QZ_DMC_PD_IDLE_SHIFT                   0u
#define QZ_DMC_PD_IDLE_MASK                    0x0000FFFFu

/* SCRUB_INTERVAL (locked), 0 disables the patrol scrub */
#define QZ_DMC_SCRUB_INTERVAL                  0x030u
#define QZ_DMC_SCRUB_INTERVAL_RESET            0x00000000u
#define QZ_DMC_SCRUB_INTERVAL_SHIFT            0u
#define QZ_DMC_SCRUB_INTERVAL_MASK             0xFFFFFFFFu

/* RH_THRESHOLD and RH_WINDOW (locked) */
#define QZ_DMC_RH_THRESHOLD                    0x034u
#define QZ_DMC_RH_THRESHOLD_RESET              4096u
#define QZ_DMC_RH_THRESHOLD_SHIFT              0u
#define QZ_DMC_RH_THRESHOLD_MASK               0x0000FFFFu
#define QZ_DMC_RH_WINDOW                       0x038u
#define QZ_DMC_RH_WINDOW_RESET                 0x009C4000u
#define QZ_DMC_RH_WINDOW_SHIFT                 0u
#define QZ_DMC_RH_WINDOW_MASK                  0xFFFFFFFFu

/* PERSIST_COUNT, wraps */
#define QZ_DMC_PERSIST_COUNT                   0x03Cu
#define QZ_DMC_PERSIST_COUNT_RESET             0x00000000u

/* Timing registers (locked), in controller cycles */
#define QZ_DMC_T_MASK                          0x000000FFu
#define QZ_DMC_T_RCD                           0x040u
#define QZ_DMC_T_RCD_RESET                     5u
#define QZ_DMC_T_RP                            0x044u
#define QZ_DMC_T_RP_RESET                      6u
#define QZ_DMC_T_RAS                           0x048u
#define QZ_DMC_T_RAS_RESET                     11u
#define QZ_DMC_T_RC                            0x04Cu
#define QZ_DMC_T_RC_RESET                      16u
#define QZ_DMC_T_RTP                           0x050u
#define QZ_DMC_T_RTP_RESET                     4u
#define QZ_DMC_T_WR                            0x054u
#define QZ_DMC_T_WR_RESET                      18u
#define QZ_DMC_T_RRD_S                         0x058u
#define QZ_DMC_T_RRD_S_RESET                   2u
#define QZ_DMC_T_RRD_L                         0x05Cu
#define QZ_DMC_T_RRD_L_RESET                   2u
#define QZ_DMC_T_FAW                           0x060u
#define QZ_DMC_T_FAW_RESET                     8u
#define QZ_DMC_T_CCD_S                         0x064u
#define QZ_DMC_T_CCD_S_RESET                   2u
#define QZ_DMC_T_CCD_L                         0x068u
#define QZ_DMC_T_CCD_L_RESET                   2u
#define QZ_DMC_T_CCD_L_WR                      0x06Cu
#define QZ_DMC_T_CCD_L_WR_RESET                8u
#define QZ_DMC_T_WTR_S                         0x070u
#define QZ_DMC_T_WTR_S_RESET                   8u
#define QZ_DMC_T_WTR_L                         0x074u
#define QZ_DMC_T_WTR_L_RESET                   11u
#define QZ_DMC_T_RTW                           0x078u
#define QZ_DMC_T_RTW_RESET                     3u
#define QZ_DMC_T_RTRS                          0x07Cu
#define QZ_DMC_T_RTRS_RESET                    3u
#define QZ_DMC_T_RFC                           0x080u
#define QZ_DMC_T_RFC_RESET                     95u
#define QZ_DMC_T_RFCSB                         0x084u
#define QZ_DMC_T_RFCSB_RESET                   42u
#define QZ_DMC_T_REFSBRD                       0x088u
#define QZ_DMC_T_REFSBRD_RESET                 10u
#define QZ_DMC_T_XP                            0x08Cu
#define QZ_DMC_T_XP_RESET                      3u
#define QZ_DMC_T_XS                            0x090u
#define QZ_DMC_T_XS_RESET                      98u
#define QZ_DMC_T_CKSRE                         0x094u
#define QZ_DMC_T_CKSRE_RESET                   5u
#define QZ_DMC_T_CPDED                         0x098u
#define QZ_DMC_T_CPDED_RESET                   2u
#define QZ_DMC_T_WL                            0x09Cu
#define QZ_DMC_T_WL_RESET                      5u
#define QZ_DMC_T_REFI                          0x0A0u
#define QZ_DMC_T_REFI_RESET                    1248u
#define QZ_DMC_T_REFI_MASK                     0x0000FFFFu
#define QZ_DMC_T_PD                            0x0A4u
#define QZ_DMC_T_PD_RESET                      3u

/* DEV_MARK: byte 2s + r belongs to subchannel s, rank r */
#define QZ_DMC_DEV_MARK                        0x0C0u
#define QZ_DMC_DEV_MARK_RESET                  0x00000000u
#define QZ_DMC_DEV_MARK_SHIFT(s, r)            (8u * (2u * (unsigned)(s) + (unsigned)(r)))
#define QZ_DMC_DEV_MARK_DEVICE_SHIFT           0u
#define QZ_DMC_DEV_MARK_DEVICE_MASK            0x00000007u
#define QZ_DMC_DEV_MARK_VALID_SHIFT            3u
#define QZ_DMC_DEV_MARK_VALID_MASK             0x00000008u
#define QZ_DMC_NUM_DEVICES                     5u

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define QZ_DMC_INT_STATUS                      0x0C4u
#define QZ_DMC_INT_STATUS_RESET                0x00000000u
#define QZ_DMC_INT_ENABLE                      0x0C8u
#define QZ_DMC_INT_ENABLE_RESET                0x00000000u
#define QZ_DMC_INT_CE_SHIFT                    0u
#define QZ_DMC_INT_CE_MASK                     0x00000001u
#define QZ_DMC_INT_UE_SHIFT                    1u
#define QZ_DMC_INT_UE_MASK                     0x00000002u
#define QZ_DMC_INT_DEGRADED_SHIFT              2u
#define QZ_DMC_INT_DEGRADED_MASK               0x00000004u
#define QZ_DMC_INT_LOG_OVERFLOW_SHIFT          3u
#define QZ_DMC_INT_LOG_OVERFLOW_MASK           0x00000008u
#define QZ_DMC_INT_ADR_DONE_SHIFT              4u
#define QZ_DMC_INT_ADR_DONE_MASK               0x00000010u
#define QZ_DMC_INT_ISOLATION_SHIFT             5u
#define QZ_DMC_INT_ISOLATION_MASK              0x00000020u
#define QZ_DMC_INT_RH_SWEEP_SHIFT              6u
#define QZ_DMC_INT_RH_SWEEP_MASK               0x00000040u

/* LOG_STATUS */
#define QZ_DMC_LOG_STATUS                      0x0D0u
#define QZ_DMC_LOG_STATUS_RESET                0x00000000u
#define QZ_DMC_LOG_STATUS_COUNT_SHIFT          0u
#define QZ_DMC_LOG_STATUS_COUNT_MASK           0x0000001Fu
#define QZ_DMC_LOG_STATUS_LOST_SHIFT           16u
#define QZ_DMC_LOG_STATUS_LOST_MASK            0x00FF0000u
#define QZ_DMC_LOG_DEPTH                       16u

/* LOG_POP: any write removes the oldest record */
#define QZ_DMC_LOG_POP                         0x0D4u

/* LOG_DATA0 and LOG_DATA1: the oldest record */
#define QZ_DMC_LOG_DATA0                       0x0D8u
#define QZ_DMC_LOG_DATA0_RESET                 0x00000000u
#define QZ_DMC_LOG_DATA0_TYPE_SHIFT            0u
#define QZ_DMC_LOG_DATA0_TYPE_MASK             0x0000000Fu
#define QZ_DMC_LOG_DATA0_SUBCH_SHIFT           4u
#define QZ_DMC_LOG_DATA0_SUBCH_MASK            0x00000010u
#define QZ_DMC_LOG_DATA0_RANK_SHIFT            5u
#define QZ_DMC_LOG_DATA0_RANK_MASK             0x00000020u
#define QZ_DMC_LOG_DATA0_DEVICE_SHIFT          6u
#define QZ_DMC_LOG_DATA0_DEVICE_MASK           0x000001C0u
#define QZ_DMC_LOG_DATA0_BEAT_SHIFT            9u
#define QZ_DMC_LOG_DATA0_BEAT_MASK             0x00001E00u
#define QZ_DMC_LOG_DATA0_SYNDROME_SHIFT        13u
#define QZ_DMC_LOG_DATA0_SYNDROME_MASK         0x001FE000u
#define QZ_DMC_LOG_DATA0_RESULT_SHIFT          21u
#define QZ_DMC_LOG_DATA0_RESULT_MASK           0x00E00000u
#define QZ_DMC_LOG_DATA1                       0x0DCu
#define QZ_DMC_LOG_DATA1_RESET                 0x00000000u
#define QZ_DMC_LOG_DATA1_ROW_SHIFT             0u
#define QZ_DMC_LOG_DATA1_ROW_MASK              0x0000FFFFu
#define QZ_DMC_LOG_DATA1_BG_SHIFT              16u
#define QZ_DMC_LOG_DATA1_BG_MASK               0x00070000u
#define QZ_DMC_LOG_DATA1_BANK_SHIFT            19u
#define QZ_DMC_LOG_DATA1_BANK_MASK             0x00180000u
#define QZ_DMC_LOG_DATA1_COL_SHIFT             21u
#define QZ_DMC_LOG_DATA1_COL_MASK              0x07E00000u

/* Record types in LOG_DATA0.TYPE */
#define QZ_DMC_LOG_TYPE_CORRECTED              1u
#define QZ_DMC_LOG_TYPE_UNCORR                 2u
#define QZ_DMC_LOG_TYPE_POISON_READ            3u
#define QZ_DMC_LOG_TYPE_POISON_SET             4u
#define QZ_DMC_LOG_TYPE_STRAY_DATA             5u
#define QZ_DMC_LOG_TYPE_ISO_START              6u
#define QZ_DMC_LOG_TYPE_ISO_RESULT             7u
#define QZ_DMC_LOG_TYPE_DEV_MARKED             8u
#define QZ_DMC_LOG_TYPE_HARD_BIT               9u
#define QZ_DMC_LOG_TYPE_SCRUB_CORRECTED        10u
#define QZ_DMC_LOG_TYPE_SCRUB_POISON           11u
#define QZ_DMC_LOG_TYPE_RH_SWEEP               12u

/* Isolation results in LOG_DATA0.RESULT */
#define QZ_DMC_ISO_RESULT_CLEAN                0u
#define QZ_DMC_ISO_RESULT_TRANSIENT            1u
#define QZ_DMC_ISO_RESULT_HARD_BIT             2u
#define QZ_DMC_ISO_RESULT_DEV_MARKED           3u
#define QZ_DMC_ISO_RESULT_SEVERAL              4u
#define QZ_DMC_ISO_RESULT_SKIPPED              5u

/* CE_COUNT and UE_COUNT of subchannel s, rank r, saturating */
#define QZ_DMC_CE_COUNT_BASE                   0x0E0u
#define QZ_DMC_CE_COUNT(s, r)                  (QZ_DMC_CE_COUNT_BASE + 4u * (2u * (unsigned)(s) + (unsigned)(r)))
#define QZ_DMC_CE_COUNT_RESET                  0x00000000u
#define QZ_DMC_UE_COUNT_BASE                   0x0F0u
#define QZ_DMC_UE_COUNT(s, r)                  (QZ_DMC_UE_COUNT_BASE + 4u * (2u * (unsigned)(s) + (unsigned)(r)))
#define QZ_DMC_UE_COUNT_RESET                  0x00000000u

/* RH_REMAP (locked): entry i is two words */
#define QZ_DMC_RH_REMAP_BASE                   0x100u
#define QZ_DMC_RH_REMAP_ENTRIES                16u
#define QZ_DMC_RH_REMAP_LOGICAL(i)             (QZ_DMC_RH_REMAP_BASE + 8u * (unsigned)(i))
#define QZ_DMC_RH_REMAP_PHYSICAL(i)            (QZ_DMC_RH_REMAP_BASE + 8u * (unsigned)(i) + 4u)
#define QZ_DMC_RH_REMAP_RESET                  0x00000000u
#define QZ_DMC_RH_REMAP_VALID_SHIFT            31u
#define QZ_DMC_RH_REMAP_VALID_MASK             0x80000000u
#define QZ_DMC_RH_REMAP_ROW_SHIFT              0u
#define QZ_DMC_RH_REMAP_ROW_MASK               0x0000FFFFu

/* ISO_COUNT of subchannel s, saturating halves */
#define QZ_DMC_ISO_COUNT(s)                    (0x180u + 4u * (unsigned)(s))
#define QZ_DMC_ISO_COUNT_RESET                 0x00000000u
#define QZ_DMC_ISO_COUNT_ALL_SHIFT             0u
#define QZ_DMC_ISO_COUNT_ALL_MASK              0x0000FFFFu
#define QZ_DMC_ISO_COUNT_HARD_BIT_SHIFT        16u
#define QZ_DMC_ISO_COUNT_HARD_BIT_MASK         0xFFFF0000u

/* SCRUB_COUNT of subchannel s, saturating halves */
#define QZ_DMC_SCRUB_COUNT(s)                  (0x188u + 4u * (unsigned)(s))
#define QZ_DMC_SCRUB_COUNT_RESET               0x00000000u
#define QZ_DMC_SCRUB_COUNT_PASSES_SHIFT        0u
#define QZ_DMC_SCRUB_COUNT_PASSES_MASK         0x0000FFFFu
#define QZ_DMC_SCRUB_COUNT_REPAIRS_SHIFT       16u
#define QZ_DMC_SCRUB_COUNT_REPAIRS_MASK        0xFFFF0000u

/* RH_MITIG_COUNT of subchannel s, saturating */
#define QZ_DMC_RH_MITIG_COUNT(s)               (0x190u + 4u * (unsigned)(s))
#define QZ_DMC_RH_MITIG_COUNT_RESET            0x00000000u

/* RH_SWEEP_COUNT, one saturating half per subchannel */
#define QZ_DMC_RH_SWEEP_COUNT                  0x198u
#define QZ_DMC_RH_SWEEP_COUNT_RESET            0x00000000u
#define QZ_DMC_RH_SWEEP_COUNT_SHIFT(s)         (16u * (unsigned)(s))
#define QZ_DMC_RH_SWEEP_COUNT_MASK(s)          (0x0000FFFFu << (16u * (unsigned)(s)))

#endif /* QZ_DMC_REGS_H */

/* Bolan-IMUX register map: byte addresses on the APB port, field shifts and masks, reset values */
#ifndef BL_IMUX_REGS_H
#define BL_IMUX_REGS_H

/* Identification */
#define BL_IMUX_ID                      0x000u
#define BL_IMUX_ID_VALUE                0x424C494Du

#define BL_IMUX_VERSION                 0x004u
#define BL_IMUX_VERSION_MINOR_SHIFT     0u
#define BL_IMUX_VERSION_MINOR_MASK      0x000000FFu
#define BL_IMUX_VERSION_MAJOR_SHIFT     8u
#define BL_IMUX_VERSION_MAJOR_MASK      0x0000FF00u
#define BL_IMUX_VERSION_RESET           0x00000103u

#define BL_IMUX_BUILD                   0x008u
#define BL_IMUX_BUILD_NUM_PATHS_SHIFT   0u
#define BL_IMUX_BUILD_NUM_PATHS_MASK    0x0000000Fu
#define BL_IMUX_BUILD_MAX_SLOTS_SHIFT   8u
#define BL_IMUX_BUILD_MAX_SLOTS_MASK    0x00007F00u

/* Soft resets, read-write */
#define BL_IMUX_CTRL                    0x010u
#define BL_IMUX_CTRL_TX_SRST            0x00000001u
#define BL_IMUX_CTRL_RX_SRST            0x00000002u
#define BL_IMUX_CTRL_RESET              0x00000000u

/* Commands, write only, read as zero */
#define BL_IMUX_CMD                     0x014u
#define BL_IMUX_CMD_COMMIT              0x00000001u
#define BL_IMUX_CMD_SEQ_LOAD            0x00000002u
#define BL_IMUX_CMD_REALIGN             0x00000004u
#define BL_IMUX_CMD_CNT_CLEAR           0x00000008u

/* Receive status */
#define BL_IMUX_RX_STATUS               0x020u
#define BL_IMUX_RX_STATUS_LOCKED_SHIFT  0u
#define BL_IMUX_RX_STATUS_LOCKED_MASK   0x000000FFu
#define BL_IMUX_RX_STATUS_IN_WINDOW_SHIFT 8u
#define BL_IMUX_RX_STATUS_IN_WINDOW_MASK 0x0000FF00u
#define BL_IMUX_RX_STATUS_PATH_VALID_SHIFT 16u
#define BL_IMUX_RX_STATUS_PATH_VALID_MASK 0x00FF0000u
#define BL_IMUX_RX_STATUS_ALIGNED       0x01000000u
#define BL_IMUX_RX_STATUS_DECAP_LOCKED  0x02000000u

#define BL_IMUX_RX_JC                   0x024u
#define BL_IMUX_RX_JC_CM_SHIFT          0u
#define BL_IMUX_RX_JC_CM_MASK           0x0000FFFFu
#define BL_IMUX_RX_JC_MEMBERS_SHIFT     16u
#define BL_IMUX_RX_JC_MEMBERS_MASK      0x00FF0000u
#define BL_IMUX_RX_JC_PARITY_SHIFT      24u
#define BL_IMUX_RX_JC_PARITY_MASK       0xFF000000u

/* Frame of the Cm and mask returned by the last RX_JC read */
#define BL_IMUX_RX_JC_SEQ               0x048u
#define BL_IMUX_RX_JC_SEQ_SEQ_SHIFT     0u
#define BL_IMUX_RX_JC_SEQ_SEQ_MASK      0x0000FFFFu

/* Highest egress queue fill in beats, cleared with the counters */
#define BL_IMUX_EGR_FILL_MAX            0x04Cu
#define BL_IMUX_EGR_FILL_MAX_SHIFT      0u
#define BL_IMUX_EGR_FILL_MAX_MASK       0x000001FFu
#define BL_IMUX_EGR_QUEUE_BEATS         264u

/* Resize status */
#define BL_IMUX_RSZ_STATUS              0x028u
#define BL_IMUX_RSZ_STATUS_RESULT_SHIFT 0u
#define BL_IMUX_RSZ_STATUS_RESULT_MASK  0x00000007u
#define BL_IMUX_RSZ_STATUS_BUSY         0x00000010u
#define BL_IMUX_RSZ_STATUS_FAR_BUSY     0x00000020u
#define BL_IMUX_RSZ_STATUS_AUTO         0x00000040u
#define BL_IMUX_RSZ_STATUS_TXN_HELD     0x00000080u
#define BL_IMUX_RSZ_STATUS_TX_MEMBERS_SHIFT 8u
#define BL_IMUX_RSZ_STATUS_TX_MEMBERS_MASK 0x0000FF00u
#define BL_IMUX_RSZ_STATUS_TX_PARITY_SHIFT 16u
#define BL_IMUX_RSZ_STATUS_TX_PARITY_MASK 0x00FF0000u

/* Parity field as it reads in RX_JC and RSZ_STATUS once shifted down: PV in bit 7, PIDX in 2:0 */
#define BL_IMUX_PARITY_VALID            0x80u
#define BL_IMUX_PARITY_IDX_MASK         0x07u

#define BL_IMUX_RSZ_RESULT_IDLE         0u
#define BL_IMUX_RSZ_RESULT_BUSY         1u
#define BL_IMUX_RSZ_RESULT_DONE         2u
#define BL_IMUX_RSZ_RESULT_REFUSED      3u
#define BL_IMUX_RSZ_RESULT_NACKED       4u
#define BL_IMUX_RSZ_RESULT_TIMEOUT      5u
#define BL_IMUX_RSZ_RESULT_PREEMPTED    6u

/* Slot count in force, 8 fraction bits */
#define BL_IMUX_RSZ_SLOTS               0x02Cu
#define BL_IMUX_RSZ_SLOTS_NOW_SHIFT     0u
#define BL_IMUX_RSZ_SLOTS_NOW_MASK      0x00007FFFu
#define BL_IMUX_RSZ_SLOTS_FRAC_BITS     8u

/* Last action of the automatic shrink */
#define BL_IMUX_AUTO_STATUS             0x058u
#define BL_IMUX_AUTO_STATUS_REMOVED_SHIFT 0u
#define BL_IMUX_AUTO_STATUS_REMOVED_MASK 0x000000FFu
#define BL_IMUX_AUTO_STATUS_PAR_REMOVED 0x00000100u
#define BL_IMUX_AUTO_STATUS_OUTCOME_SHIFT 9u
#define BL_IMUX_AUTO_STATUS_OUTCOME_MASK 0x00000E00u
#define BL_IMUX_AUTO_STATUS_PREEMPT_SHIFT 12u
#define BL_IMUX_AUTO_STATUS_PREEMPT_MASK 0x00003000u
#define BL_IMUX_AUTO_STATUS_PREEMPT_SW  0x00004000u
#define BL_IMUX_AUTO_STATUS_SET_ASIDE   0x00008000u
#define BL_IMUX_AUTO_STATUS_SLOTS_SHIFT 16u
#define BL_IMUX_AUTO_STATUS_SLOTS_MASK  0x007F0000u
#define BL_IMUX_AUTO_STATUS_DUE         0x01000000u
#define BL_IMUX_AUTO_STATUS_OPEN        0x02000000u

#define BL_IMUX_AUTO_OUTCOME_NONE       0u
#define BL_IMUX_AUTO_OUTCOME_DONE       1u
#define BL_IMUX_AUTO_OUTCOME_REFUSED    2u
#define BL_IMUX_AUTO_OUTCOME_NACKED     3u
#define BL_IMUX_AUTO_OUTCOME_TIMEOUT    4u
#define BL_IMUX_AUTO_OUTCOME_IMPOSSIBLE 5u
#define BL_IMUX_AUTO_OUTCOME_RESTARTED  6u

#define BL_IMUX_AUTO_PREEMPT_NONE       0u
#define BL_IMUX_AUTO_PREEMPT_ABORTED    1u
#define BL_IMUX_AUTO_PREEMPT_STOPPED    2u
#define BL_IMUX_AUTO_PREEMPT_WAITED     3u

/* Failure report received from the far end (RX_) and sent by this end (TX_) */
#define BL_IMUX_AUTO_REPORT             0x05Cu
#define BL_IMUX_AUTO_REPORT_RX_RDEF_SHIFT 0u
#define BL_IMUX_AUTO_REPORT_RX_RDEF_MASK 0x000000FFu
#define BL_IMUX_AUTO_REPORT_RX_RV       0x00000100u
#define BL_IMUX_AUTO_REPORT_RX_RT       0x00000200u
#define BL_IMUX_AUTO_REPORT_TX_RDEF_SHIFT 16u
#define BL_IMUX_AUTO_REPORT_TX_RDEF_MASK 0x00FF0000u
#define BL_IMUX_AUTO_REPORT_TX_RV       0x01000000u
#define BL_IMUX_AUTO_REPORT_TX_RT       0x02000000u

/* Last time-of-day sample. A read of TOD_SAMPLE latches the seven words after it. */
#define BL_IMUX_TOD_SAMPLE              0x060u
#define BL_IMUX_TOD_SAMPLE_PATH_SHIFT   0u
#define BL_IMUX_TOD_SAMPLE_PATH_MASK    0x00000007u
#define BL_IMUX_TOD_SAMPLE_VALID        0x00000100u
#define BL_IMUX_TOD_SAMPLE_OVR          0x00000200u
#define BL_IMUX_TOD_SAMPLE_REUSED       0x00000400u
#define BL_IMUX_TOD_SAMPLE_SEQ_SHIFT    16u
#define BL_IMUX_TOD_SAMPLE_SEQ_MASK     0xFFFF0000u

/* Offset and delay: 64-bit two's complement in 2^-16 ns */
#define BL_IMUX_TOD_OFFSET_LO           0x064u
#define BL_IMUX_TOD_OFFSET_HI           0x068u
#define BL_IMUX_TOD_DELAY_LO            0x06Cu
#define BL_IMUX_TOD_DELAY_HI            0x070u
#define BL_IMUX_TOD_TIME_HI             0x074u
#define BL_IMUX_TOD_TIME_HI_SEC_SHIFT   0u
#define BL_IMUX_TOD_TIME_HI_SEC_MASK    0x0000FFFFu
#define BL_IMUX_TOD_TIME_HI_FRAC_SHIFT  16u
#define BL_IMUX_TOD_TIME_HI_FRAC_MASK   0xFFFF0000u
#define BL_IMUX_TOD_TIME_SEC            0x078u
#define BL_IMUX_TOD_TIME_NS             0x07Cu

#define BL_IMUX_TOD_STATUS              0x080u
#define BL_IMUX_TOD_STATUS_TX_PATH_SHIFT 0u
#define BL_IMUX_TOD_STATUS_TX_PATH_MASK 0x00000007u
#define BL_IMUX_TOD_STATUS_TX_PATH_VALID 0x00000008u
#define BL_IMUX_TOD_STATUS_RX_PATH_SHIFT 4u
#define BL_IMUX_TOD_STATUS_RX_PATH_MASK 0x00000070u
#define BL_IMUX_TOD_STATUS_RX_PATH_VALID 0x00000080u
#define BL_IMUX_TOD_STATUS_MEAS_VALID   0x00000100u
#define BL_IMUX_TOD_STATUS_FAR_ON       0x00000200u

/* Block sticky events (write 1 to clear) and their enables */
#define BL_IMUX_IRQ_STATUS              0x030u
#define BL_IMUX_IRQ_ENABLE              0x034u
#define BL_IMUX_IRQ_PKT_DROP            0x00000001u
#define BL_IMUX_IRQ_GMP_OVF             0x00000002u
#define BL_IMUX_IRQ_GMP_UNF             0x00000004u
#define BL_IMUX_IRQ_DEMAP_OVF           0x00000008u
#define BL_IMUX_IRQ_DEMAP_UNF           0x00000010u
#define BL_IMUX_IRQ_EGR_OVF             0x00000020u
#define BL_IMUX_IRQ_PKT_ERR             0x00000040u
#define BL_IMUX_IRQ_HEC_ERR             0x00000080u
#define BL_IMUX_IRQ_JC_LOST             0x00000100u
#define BL_IMUX_IRQ_REALIGN             0x00000200u
#define BL_IMUX_IRQ_ALIGN_LOST          0x00000400u
#define BL_IMUX_IRQ_ALIGN_DONE          0x00000800u
#define BL_IMUX_IRQ_DECAP_LOST          0x00001000u
#define BL_IMUX_IRQ_RSZ_DONE            0x00002000u
#define BL_IMUX_IRQ_RSZ_REFUSED         0x00004000u
#define BL_IMUX_IRQ_RSZ_NACKED          0x00008000u
#define BL_IMUX_IRQ_RSZ_TIMEOUT         0x00010000u
#define BL_IMUX_IRQ_PAR_MISMATCH        0x00020000u
#define BL_IMUX_IRQ_PAR_UNREC           0x00040000u
#define BL_IMUX_IRQ_AUTO_DONE           0x00080000u
#define BL_IMUX_IRQ_AUTO_FAIL           0x00100000u
#define BL_IMUX_IRQ_AUTO_ALL_FAILED     0x00200000u
#define BL_IMUX_IRQ_RSZ_PREEMPTED       0x00400000u
#define BL_IMUX_IRQ_TOD_SAMPLE          0x00800000u
#define BL_IMUX_IRQ_TOD_DROP            0x01000000u
#define BL_IMUX_IRQ_ALL                 0x01FFFFFFu

/* Per-path sticky events: one byte per cause, bit p of the byte for path p */
#define BL_IMUX_PATH_IRQ_STATUS0        0x038u
#define BL_IMUX_PATH_IRQ_ENABLE0        0x03Cu
#define BL_IMUX_PATH_IRQ0_LOCK_LOST_SHIFT 0u
#define BL_IMUX_PATH_IRQ0_ID_MISMATCH_SHIFT 8u
#define BL_IMUX_PATH_IRQ0_LOS_SHIFT     16u
#define BL_IMUX_PATH_IRQ0_OUT_OF_RANGE_SHIFT 24u

#define BL_IMUX_PATH_IRQ_STATUS1        0x040u
#define BL_IMUX_PATH_IRQ_ENABLE1        0x044u
#define BL_IMUX_PATH_IRQ1_JC_CRC_SHIFT  0u
#define BL_IMUX_PATH_IRQ1_TX_UNDERRUN_SHIFT 8u
#define BL_IMUX_PATH_IRQ1_TX_STUCK_SHIFT 16u
#define BL_IMUX_PATH_IRQ1_ALIGN_ERR_SHIFT 24u

#define BL_IMUX_PATH_IRQ_STATUS2        0x050u
#define BL_IMUX_PATH_IRQ_ENABLE2        0x054u
#define BL_IMUX_PATH_IRQ2_REBUILT_SHIFT 0u

#define BL_IMUX_PATH_IRQ_BIT(cause_shift, p) (1u << ((cause_shift) + (p)))

/* Shadow configuration; the active copy of each register is at its address + 0x80 */
#define BL_IMUX_ACTIVE_OFFSET           0x080u
#define BL_IMUX_ACTIVE(shadow_addr)     ((shadow_addr) + BL_IMUX_ACTIVE_OFFSET)

#define BL_IMUX_TX_CONT                 0x100u
#define BL_IMUX_TX_CONT_SLOTS_SHIFT     0u
#define BL_IMUX_TX_CONT_SLOTS_MASK      0x0000007Fu
#define BL_IMUX_TX_CONT_SLOPE_SHIFT     16u
#define BL_IMUX_TX_CONT_SLOPE_MASK      0x01FF0000u
#define BL_IMUX_TX_CONT_RESET           0x01000000u

#define BL_IMUX_TX_PATHS                0x104u
#define BL_IMUX_TX_PATHS_ENABLE_SHIFT   0u
#define BL_IMUX_TX_PATHS_ENABLE_MASK    0x000000FFu
#define BL_IMUX_TX_PATHS_MEMBERS_SHIFT  8u
#define BL_IMUX_TX_PATHS_MEMBERS_MASK   0x0000FF00u
#define BL_IMUX_TX_PATHS_PAR_IDX_SHIFT  16u
#define BL_IMUX_TX_PATHS_PAR_IDX_MASK   0x00070000u
#define BL_IMUX_TX_PATHS_PAR_EN         0x00800000u
#define BL_IMUX_TX_PATHS_RESET          0x00000000u

#define BL_IMUX_TX_CAPACITY             0x108u
#define BL_IMUX_TX_CAPACITY_SLOTS_PER_PATH_SHIFT 0u
#define BL_IMUX_TX_CAPACITY_SLOTS_PER_PATH_MASK 0x000000FFu
#define BL_IMUX_TX_CAPACITY_CM_STEP_MAX_SHIFT 16u
#define BL_IMUX_TX_CAPACITY_CM_STEP_MAX_MASK 0x0FFF0000u
#define BL_IMUX_TX_CAPACITY_RESET       0x004000A8u

#define BL_IMUX_TX_RESIZE               0x10Cu
#define BL_IMUX_TX_RESIZE_TIMEOUT_SHIFT 0u
#define BL_IMUX_TX_RESIZE_TIMEOUT_MASK  0x0000FFFFu
#define BL_IMUX_TX_RESIZE_SWITCH_LEAD_SHIFT 16u
#define BL_IMUX_TX_RESIZE_SWITCH_LEAD_MASK 0x000F0000u
#define BL_IMUX_TX_RESIZE_RESET         0x00040100u

#define BL_IMUX_TX_SEQ                  0x110u
#define BL_IMUX_TX_SEQ_PRESET_SHIFT     0u
#define BL_IMUX_TX_SEQ_PRESET_MASK      0x0000FFFFu
#define BL_IMUX_TX_SEQ_RESET            0x00000000u

#define BL_IMUX_RX_PATHS                0x114u
#define BL_IMUX_RX_PATHS_ENABLE_SHIFT   0u
#define BL_IMUX_RX_PATHS_ENABLE_MASK    0x000000FFu
#define BL_IMUX_RX_PATHS_DESKEW_FIXED   0x00000100u
#define BL_IMUX_RX_PATHS_REF_MEMBER_SHIFT 16u
#define BL_IMUX_RX_PATHS_REF_MEMBER_MASK 0x00070000u
#define BL_IMUX_RX_PATHS_RESET          0x00000000u

#define BL_IMUX_RX_LATENCY              0x118u
#define BL_IMUX_RX_LATENCY_WORDS_SHIFT  0u
#define BL_IMUX_RX_LATENCY_WORDS_MASK   0x00000FFFu
#define BL_IMUX_RX_LATENCY_FRAMES_SHIFT 16u
#define BL_IMUX_RX_LATENCY_FRAMES_MASK  0x00FF0000u
#define BL_IMUX_RX_LATENCY_RESET        0x00000000u

#define BL_IMUX_RX_DESKEW               0x11Cu
#define BL_IMUX_RX_DESKEW_GUARD_WORDS_SHIFT 0u
#define BL_IMUX_RX_DESKEW_GUARD_WORDS_MASK 0x000000FFu
#define BL_IMUX_RX_DESKEW_SLEW_ROWS_SHIFT 8u
#define BL_IMUX_RX_DESKEW_SLEW_ROWS_MASK 0x0000FF00u
#define BL_IMUX_RX_DESKEW_ALIGN_TIMEOUT_SHIFT 16u
#define BL_IMUX_RX_DESKEW_ALIGN_TIMEOUT_MASK 0x00FF0000u
#define BL_IMUX_RX_DESKEW_RESET         0x00101010u

#define BL_IMUX_RX_LOS                  0x120u
#define BL_IMUX_RX_LOS_CYCLES_SHIFT     0u
#define BL_IMUX_RX_LOS_CYCLES_MASK      0x000003FFu
#define BL_IMUX_RX_LOS_RESET            0x00000100u

#define BL_IMUX_RR_LOOP                 0x124u
#define BL_IMUX_RR_LOOP_KP_SHIFT_SHIFT  0u
#define BL_IMUX_RR_LOOP_KP_SHIFT_MASK   0x0000000Fu
#define BL_IMUX_RR_LOOP_KI_SHIFT_SHIFT  8u
#define BL_IMUX_RR_LOOP_KI_SHIFT_MASK   0x00000F00u
#define BL_IMUX_RR_LOOP_RESET           0x00000804u

#define BL_IMUX_TX_AUTO                 0x128u
#define BL_IMUX_TX_AUTO_EN              0x00000001u
#define BL_IMUX_TX_AUTO_HOLDOFF_SHIFT   8u
#define BL_IMUX_TX_AUTO_HOLDOFF_MASK    0x0000FF00u
#define BL_IMUX_TX_AUTO_SLOPE_SHIFT     16u
#define BL_IMUX_TX_AUTO_SLOPE_MASK      0x01FF0000u
#define BL_IMUX_TX_AUTO_RESET           0x01000800u

#define BL_IMUX_TOD_CTRL                0x12Cu
#define BL_IMUX_TOD_CTRL_EN             0x00000001u
#define BL_IMUX_TOD_CTRL_PATH_SHIFT     8u
#define BL_IMUX_TOD_CTRL_PATH_MASK      0x00000700u
#define BL_IMUX_TOD_CTRL_RESET          0x00000000u

/* Transmit minus receive delay of path p outside the block, two's complement in 2^-16 ns */
#define BL_IMUX_TOD_ASYM(p)             (0x130u + 4u * (p))
#define BL_IMUX_TOD_ASYM_RESET          0x00000000u

/* Block counters, 32 bits, saturating, cleared by BL_IMUX_CMD_CNT_CLEAR */
#define BL_IMUX_CNT_PKT_IN              0x200u
#define BL_IMUX_CNT_PKT_OUT             0x204u
#define BL_IMUX_CNT_PKT_DROP            0x208u
#define BL_IMUX_CNT_PKT_ERR             0x20Cu
#define BL_IMUX_CNT_HEC_ERR             0x210u
#define BL_IMUX_CNT_JC_LOST             0x214u
#define BL_IMUX_CNT_GMP_OVF             0x218u
#define BL_IMUX_CNT_GMP_UNF             0x21Cu
#define BL_IMUX_CNT_DEMAP_OVF           0x220u
#define BL_IMUX_CNT_DEMAP_UNF           0x224u
#define BL_IMUX_CNT_EGR_OVF             0x228u
#define BL_IMUX_CNT_REALIGN             0x22Cu
#define BL_IMUX_CNT_RSZ_DONE            0x230u
#define BL_IMUX_CNT_RSZ_REFUSED         0x234u
#define BL_IMUX_CNT_RSZ_NACKED          0x238u
#define BL_IMUX_CNT_RSZ_TIMEOUT         0x23Cu
#define BL_IMUX_CNT_PAR_MISMATCH        0x240u
#define BL_IMUX_CNT_PAR_UNREC           0x244u
#define BL_IMUX_CNT_AUTO_DONE           0x248u
#define BL_IMUX_CNT_AUTO_REFUSED        0x24Cu
#define BL_IMUX_CNT_AUTO_NACKED         0x250u
#define BL_IMUX_CNT_AUTO_TIMEOUT        0x254u
#define BL_IMUX_CNT_AUTO_IMPOSSIBLE     0x258u
#define BL_IMUX_CNT_RSZ_PREEMPTED       0x25Cu
#define BL_IMUX_CNT_TOD_SAMPLES         0x260u
#define BL_IMUX_CNT_TOD_MSG_DROP        0x264u
#define BL_IMUX_CNT_TOD_NO_STAMP        0x268u
#define BL_IMUX_CNT_TOD_STAMP_PATH      0x26Cu
#define BL_IMUX_CNT_TOD_FWD_INVALID     0x270u
#define BL_IMUX_CNT_TOD_FWD_STALE       0x274u
#define BL_IMUX_CNT_TOD_FWD_MISMATCH    0x278u
#define BL_IMUX_CNT_TOD_PATH_DIFF       0x27Cu
#define BL_IMUX_CNT_TOD_STEP            0x280u

/* Path p block: skew and counters of path p, p below NUM_PATHS */
#define BL_IMUX_PATH_BASE               0x400u
#define BL_IMUX_PATH_STRIDE             0x040u
#define BL_IMUX_PATH(p, offset)         (BL_IMUX_PATH_BASE + BL_IMUX_PATH_STRIDE * (p) + (offset))

#define BL_IMUX_PATH_SKEW               0x00u
#define BL_IMUX_PATH_SKEW_WORDS_MASK    0x0000FFFFu
#define BL_IMUX_PATH_SKEW_UNLOCKED      0x0000FFFFu
#define BL_IMUX_PATH_FRAMES_RX          0x04u
#define BL_IMUX_PATH_FRAMES_TX          0x08u
#define BL_IMUX_PATH_ALIGN_ERR          0x0Cu
#define BL_IMUX_PATH_ID_MISMATCH        0x10u
#define BL_IMUX_PATH_JC_CRC_ERR         0x14u
#define BL_IMUX_PATH_LOS                0x18u
#define BL_IMUX_PATH_OUT_OF_RANGE       0x1Cu
#define BL_IMUX_PATH_TX_UNDERRUN        0x20u
#define BL_IMUX_PATH_TX_STUCK           0x24u
#define BL_IMUX_PATH_REBUILT            0x28u

#endif

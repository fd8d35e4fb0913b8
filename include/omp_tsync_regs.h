/* Omphacite-TSN time synchronization core registers: byte offsets, fields and reset values */
#ifndef OMP_TSYNC_REGS_H
#define OMP_TSYNC_REGS_H

/* Global page */
#define OMP_TS_ID                           0x0000u
#define OMP_TS_ID_RESET                     0x4F4D5453u

#define OMP_TS_VERSION                      0x0004u
#define OMP_TS_VERSION_RESET                0x00000001u
#define OMP_TS_VERSION_MINOR_SHIFT          0u
#define OMP_TS_VERSION_MINOR_MASK           0x0000FFFFu
#define OMP_TS_VERSION_MAJOR_SHIFT          16u
#define OMP_TS_VERSION_MAJOR_MASK           0xFFFF0000u

#define OMP_TS_CTRL                         0x0008u
#define OMP_TS_CTRL_RESET                   0x00070000u
#define OMP_TS_CTRL_GRANDMASTER_SHIFT       0u
#define OMP_TS_CTRL_GRANDMASTER_MASK        0x00000001u
#define OMP_TS_CTRL_DOMAIN_SHIFT            8u
#define OMP_TS_CTRL_DOMAIN_MASK             0x0000FF00u
#define OMP_TS_CTRL_PTP_TC_SHIFT            16u
#define OMP_TS_CTRL_PTP_TC_MASK             0x00070000u

/* clockIdentity, bits 63:32 in HI with the first byte on the wire in [31:24] */
#define OMP_TS_CLOCK_ID_HI                  0x000Cu
#define OMP_TS_CLOCK_ID_HI_RESET            0x00000000u
#define OMP_TS_CLOCK_ID_LO                  0x0010u
#define OMP_TS_CLOCK_ID_LO_RESET            0x00000000u

/* Log intervals are signed bytes from -16 to 3, others are refused */
#define OMP_TS_LOG_INTERVAL_MIN             (-16)
#define OMP_TS_LOG_INTERVAL_MAX             3

#define OMP_TS_SYNC_CTRL                    0x0014u
#define OMP_TS_SYNC_CTRL_RESET              0x000000FDu
#define OMP_TS_SYNC_CTRL_LOG_SYNC_INTERVAL_SHIFT 0u
#define OMP_TS_SYNC_CTRL_LOG_SYNC_INTERVAL_MASK 0x000000FFu

/* WINDOW resets to the instance's window depth, 8 by default */
#define OMP_TS_PD_CTRL                      0x0018u
#define OMP_TS_PD_CTRL_RESET(depth)         (0x00000430u | (depth))
#define OMP_TS_PD_CTRL_WINDOW_SHIFT         0u
#define OMP_TS_PD_CTRL_WINDOW_MASK          0x0000000Fu
#define OMP_TS_PD_CTRL_WINDOW_MIN           2u
#define OMP_TS_PD_CTRL_ALLOWED_LOST_SHIFT   4u
#define OMP_TS_PD_CTRL_ALLOWED_LOST_MASK    0x000000F0u
#define OMP_TS_PD_CTRL_EGRESS_TIMEOUT_SHIFT 8u
#define OMP_TS_PD_CTRL_EGRESS_TIMEOUT_MASK  0x0000FF00u

#define OMP_TS_PD_DELAY_THRESH              0x001Cu
#define OMP_TS_PD_DELAY_THRESH_RESET        10000u

/* Rate offsets in 2^-41 */
#define OMP_TS_RATE_BOUND                   0x0020u
#define OMP_TS_RATE_BOUND_RESET             1099511628u
#define OMP_TS_RATE_BOUND_MAX               2199023256u

/* Bit p for port p, then the servo and Sync bits */
#define OMP_TS_IRQ_STATUS                   0x0024u
#define OMP_TS_IRQ_STATUS_RESET             0x00000000u
#define OMP_TS_IRQ_ENABLE                   0x0028u
#define OMP_TS_IRQ_ENABLE_RESET             0x00000000u
#define OMP_TS_IRQ_AS_CAPABLE(p)            (1u << (p))
#define OMP_TS_IRQ_LOCK_CHANGE              (1u << 8)
#define OMP_TS_IRQ_HOLDOVER_CHANGE          (1u << 9)
#define OMP_TS_IRQ_SYNC_TIMEOUT             (1u << 10)

/* Clock registers, PSLVERR while the clock unit is in reset */
#define OMP_TS_LOCAL_INC_FRAC               0x0040u
#define OMP_TS_LOCAL_INC_FRAC_RESET         0xE0418937u
#define OMP_TS_LOCAL_INC_NS                 0x0044u
#define OMP_TS_LOCAL_INC_NS_RESET           0x00000001u
#define OMP_TS_INC_NS_MASK                  0x0000000Fu

#define OMP_TS_SYNC_INC_FRAC                0x0048u
#define OMP_TS_SYNC_INC_FRAC_RESET          0xE0418937u
#define OMP_TS_SYNC_INC_NS                  0x004Cu
#define OMP_TS_SYNC_INC_NS_RESET            0x00000001u

#define OMP_TS_RATE_LO                      0x0050u
#define OMP_TS_RATE_LO_RESET                0x00000000u
#define OMP_TS_RATE_HI                      0x0054u
#define OMP_TS_RATE_HI_RESET                0x00000000u
#define OMP_TS_RATE_HI_MASK                 0x000000FFu

#define OMP_TS_TRIM                         0x0058u
#define OMP_TS_TRIM_RESET                   0x00000000u

#define OMP_TS_STEP_COUNT                   0x005Cu
#define OMP_TS_STEP_COUNT_RESET             0x00000000u
#define OMP_TS_STEP_COUNT_MASK              0x000000FFu

#define OMP_TS_TIME_CAPTURE                 0x0060u

#define OMP_TS_CAP_LOCAL_SEC_HI             0x0064u
#define OMP_TS_CAP_LOCAL_SEC_LO             0x0068u
#define OMP_TS_CAP_LOCAL_NS                 0x006Cu
#define OMP_TS_CAP_LOCAL_FRAC               0x0070u
#define OMP_TS_CAP_SYNC_SEC_HI              0x0074u
#define OMP_TS_CAP_SYNC_SEC_LO              0x0078u
#define OMP_TS_CAP_SYNC_NS                  0x007Cu
#define OMP_TS_CAP_SYNC_FRAC                0x0080u
#define OMP_TS_CAP_STEPS                    0x0084u
#define OMP_TS_CAP_RESET                    0x00000000u

#define OMP_TS_SET_SEC_HI                   0x0088u
#define OMP_TS_SET_SEC_LO                   0x008Cu
#define OMP_TS_SET_NS                       0x0090u
#define OMP_TS_SET_FRAC                     0x0094u
#define OMP_TS_SET_RESET                    0x00000000u

/* Time fields: seconds [47:32] in HI, ns below 10^9, 2^-16 ns */
#define OMP_TS_SEC_HI_MASK                  0x0000FFFFu
#define OMP_TS_NS_MASK                      0x3FFFFFFFu
#define OMP_TS_NS_PER_SECOND                1000000000u
#define OMP_TS_FRAC_MASK                    0x0000FFFFu

#define OMP_TS_TIME_CMD                     0x0098u
#define OMP_TS_TIME_CMD_SET                 1u
#define OMP_TS_TIME_CMD_STEP_FORWARD        2u
#define OMP_TS_TIME_CMD_STEP_BACKWARD       3u

/* Servo gains, unsigned, in 2^-41 of y per 2^-16 ns times 2^-16. The reset
   values suit LOG_SYNC_INTERVAL -3 */
#define OMP_TS_SERVO_KP                     0x00A0u
#define OMP_TS_SERVO_KP_RESET               13194u
#define OMP_TS_SERVO_KI                     0x00A4u
#define OMP_TS_SERVO_KI_RESET               5278u

/* Step threshold in ns, lock thresholds in 2^-16 ns */
#define OMP_TS_STEP_THRESH                  0x00A8u
#define OMP_TS_STEP_THRESH_RESET            250000u
#define OMP_TS_LOCK_THRESH                  0x00ACu
#define OMP_TS_LOCK_THRESH_RESET            65536u
#define OMP_TS_UNLOCK_THRESH                0x00B0u
#define OMP_TS_UNLOCK_THRESH_RESET          262144u

/* Sync receipt time-out in sync intervals, 1 to 255, 0 is refused */
#define OMP_TS_SYNC_TIMEOUT                 0x00B4u
#define OMP_TS_SYNC_TIMEOUT_RESET           3u
#define OMP_TS_SYNC_TIMEOUT_MASK            0x000000FFu

#define OMP_TS_SERVO_STATUS                 0x00B8u
#define OMP_TS_SERVO_STATUS_RESET           0x00000002u
#define OMP_TS_SERVO_STATUS_LOCKED_SHIFT    0u
#define OMP_TS_SERVO_STATUS_LOCKED_MASK     0x00000001u
#define OMP_TS_SERVO_STATUS_HOLDOVER_SHIFT  1u
#define OMP_TS_SERVO_STATUS_HOLDOVER_MASK   0x00000002u
#define OMP_TS_SERVO_STATUS_SLAVE_VALID_SHIFT 2u
#define OMP_TS_SERVO_STATUS_SLAVE_VALID_MASK 0x00000004u
#define OMP_TS_SERVO_STATUS_SLAVE_PORT_SHIFT 4u
#define OMP_TS_SERVO_STATUS_SLAVE_PORT_MASK 0x00000070u

/* Last offset the servo used, 64-bit signed, 2^-16 ns. Read LO first, it
   latches HI */
#define OMP_TS_OFFSET_LO                    0x00BCu
#define OMP_TS_OFFSET_LO_RESET              0x00000000u
#define OMP_TS_OFFSET_HI                    0x00C0u
#define OMP_TS_OFFSET_HI_RESET              0x00000000u

/* rateRatio offset from 1, 40-bit signed, 2^-41. Read LO first, it latches
   HI */
#define OMP_TS_RATE_RATIO_LO                0x00C4u
#define OMP_TS_RATE_RATIO_LO_RESET          0x00000000u
#define OMP_TS_RATE_RATIO_HI                0x00C8u
#define OMP_TS_RATE_RATIO_HI_RESET          0x00000000u
#define OMP_TS_RATE_RATIO_HI_MASK           0x000000FFu

/* Servo counters */
#define OMP_TS_SERVO_STEPS                  0x00CCu
#define OMP_TS_SERVO_STALE                  0x00D0u

/* Port pages, p is the port 0 to 7 */
#define OMP_TS_MAX_PORTS                    8u
#define OMP_TS_PORT_BASE(p)                 (0x0100u * ((p) + 1u))

#define OMP_TS_PORT_CTRL(p)                 (OMP_TS_PORT_BASE(p) + 0x00u)
#define OMP_TS_PORT_CTRL_RESET              0x00000008u
#define OMP_TS_PORT_CTRL_ROLE_SHIFT         0u
#define OMP_TS_PORT_CTRL_ROLE_MASK          0x00000003u
#define OMP_TS_PORT_CTRL_SPEED_SHIFT        2u
#define OMP_TS_PORT_CTRL_SPEED_MASK         0x0000000Cu
#define OMP_TS_PORT_CTRL_LOG_PDELAY_INTERVAL_SHIFT 8u
#define OMP_TS_PORT_CTRL_LOG_PDELAY_INTERVAL_MASK 0x0000FF00u
#define OMP_TS_ROLE_DISABLED                0u
#define OMP_TS_ROLE_MASTER                  1u
#define OMP_TS_ROLE_SLAVE                   2u
#define OMP_TS_ROLE_PASSIVE                 3u
#define OMP_TS_SPEED_1G                     0u
#define OMP_TS_SPEED_2G5                    1u
#define OMP_TS_SPEED_10G                    2u

/* MAC address bits 47:32 in HI with the first byte on the wire in [15:8] */
#define OMP_TS_MAC_HI(p)                    (OMP_TS_PORT_BASE(p) + 0x04u)
#define OMP_TS_MAC_HI_RESET                 0x00000000u
#define OMP_TS_MAC_HI_MASK                  0x0000FFFFu
#define OMP_TS_MAC_LO(p)                    (OMP_TS_PORT_BASE(p) + 0x08u)
#define OMP_TS_MAC_LO_RESET                 0x00000000u

/* ns with 16 fraction bits */
#define OMP_TS_RX_LATENCY(p)                (OMP_TS_PORT_BASE(p) + 0x0Cu)
#define OMP_TS_RX_LATENCY_RESET             0x00000000u
#define OMP_TS_TX_LATENCY(p)                (OMP_TS_PORT_BASE(p) + 0x10u)
#define OMP_TS_TX_LATENCY_RESET             0x00000000u

#define OMP_TS_PD_STATUS(p)                 (OMP_TS_PORT_BASE(p) + 0x14u)
#define OMP_TS_PD_STATUS_RESET              0x00000000u
#define OMP_TS_PD_STATUS_AS_CAPABLE_SHIFT   0u
#define OMP_TS_PD_STATUS_AS_CAPABLE_MASK    0x00000001u
#define OMP_TS_PD_STATUS_NRR_VALID_SHIFT    1u
#define OMP_TS_PD_STATUS_NRR_VALID_MASK     0x00000002u
#define OMP_TS_PD_STATUS_DELAY_VALID_SHIFT  2u
#define OMP_TS_PD_STATUS_DELAY_VALID_MASK   0x00000004u
#define OMP_TS_PD_STATUS_LOST_SHIFT         16u
#define OMP_TS_PD_STATUS_LOST_MASK          0xFFFF0000u

/* neighborRateRatio offset, signed, 2^-41 */
#define OMP_TS_NRR(p)                       (OMP_TS_PORT_BASE(p) + 0x18u)
#define OMP_TS_NRR_RESET                    0x00000000u

/* meanLinkDelay, 40-bit signed, 2^-16 ns. Read LO first, it latches HI */
#define OMP_TS_LINK_DELAY_LO(p)             (OMP_TS_PORT_BASE(p) + 0x1Cu)
#define OMP_TS_LINK_DELAY_LO_RESET          0x00000000u
#define OMP_TS_LINK_DELAY_HI(p)             (OMP_TS_PORT_BASE(p) + 0x20u)
#define OMP_TS_LINK_DELAY_HI_RESET          0x00000000u
#define OMP_TS_LINK_DELAY_HI_MASK           0x000000FFu

/* Port counters, k is the counter 0 to 26 */
#define OMP_TS_NUM_COUNTERS                 27u
#define OMP_TS_COUNTER(p, k)                (OMP_TS_PORT_BASE(p) + 0x80u + 4u * (k))
#define OMP_TS_CNT_RX_SYNC                  0u
#define OMP_TS_CNT_RX_FOLLOW_UP             1u
#define OMP_TS_CNT_RX_PDELAY_REQ            2u
#define OMP_TS_CNT_RX_PDELAY_RESP           3u
#define OMP_TS_CNT_RX_PDELAY_RESP_FU        4u
#define OMP_TS_CNT_RX_FCS_ERR               5u
#define OMP_TS_CNT_RX_SHORT                 6u
#define OMP_TS_CNT_RX_UNKNOWN               7u
#define OMP_TS_CNT_TX_SYNC                  8u
#define OMP_TS_CNT_TX_FOLLOW_UP             9u
#define OMP_TS_CNT_TX_PDELAY_REQ            10u
#define OMP_TS_CNT_TX_PDELAY_RESP           11u
#define OMP_TS_CNT_TX_PDELAY_RESP_FU        12u
#define OMP_TS_CNT_TX_STAMPED               13u
#define OMP_TS_CNT_TX_UNMATCHED             14u
#define OMP_TS_CNT_PD_NO_MATCH              15u
#define OMP_TS_CNT_PD_LOST                  16u
#define OMP_TS_CNT_PD_MULTIPLE              17u
#define OMP_TS_CNT_PD_DELAY_HIGH            18u
#define OMP_TS_CNT_PD_NRR_RANGE             19u
#define OMP_TS_CNT_PD_EGRESS_TIMEOUT        20u
#define OMP_TS_CNT_PD_BAD_CORRECTION        21u
#define OMP_TS_CNT_SYNC_FU_NO_MATCH         22u
#define OMP_TS_CNT_SYNC_FU_TIMEOUT          23u
#define OMP_TS_CNT_SYNC_RECEIPT_TIMEOUT     24u
#define OMP_TS_CNT_SYNC_EGRESS_TIMEOUT      25u
#define OMP_TS_CNT_SYNC_JOB_ERROR           26u

/* Every counter, the servo's too, resets to zero, stops at all ones and clears on any write */
#define OMP_TS_COUNTER_RESET                0x00000000u
#define OMP_TS_COUNTER_MAX                  0xFFFFFFFFu

#endif /* OMP_TSYNC_REGS_H */

/* Omphacite-TSN port registers: byte offsets, fields and reset values */
#ifndef OMP_TSN_REGS_H
#define OMP_TSN_REGS_H

/* Port */
#define OMP_ID                              0x0000u
#define OMP_ID_RESET                        0x4F4D5054u

#define OMP_VERSION                         0x0004u
#define OMP_VERSION_RESET                   0x00010000u
#define OMP_VERSION_MINOR_SHIFT             0u
#define OMP_VERSION_MINOR_MASK              0x0000FFFFu
#define OMP_VERSION_MAJOR_SHIFT             16u
#define OMP_VERSION_MAJOR_MASK              0xFFFF0000u

#define OMP_PORT_CTRL                       0x0008u
#define OMP_PORT_CTRL_RESET                 0x00000002u
#define OMP_PORT_CTRL_SPEED_SHIFT           0u
#define OMP_PORT_CTRL_SPEED_MASK            0x00000003u
#define OMP_SPEED_1G                        0u
#define OMP_SPEED_2G5                       1u
#define OMP_SPEED_10G                       2u

#define OMP_IRQ_STATUS                      0x0010u
#define OMP_IRQ_STATUS_RESET                0x00000000u
#define OMP_IRQ_ENABLE                      0x0014u
#define OMP_IRQ_ENABLE_RESET                0x00000000u
#define OMP_IRQ_CONFIG_CHANGED_SHIFT        0u
#define OMP_IRQ_CONFIG_CHANGED_MASK         0x00000001u
#define OMP_IRQ_CONFIG_ERROR_SHIFT          1u
#define OMP_IRQ_CONFIG_ERROR_MASK           0x00000002u
#define OMP_IRQ_VERIFY_DONE_SHIFT           2u
#define OMP_IRQ_VERIFY_DONE_MASK            0x00000004u
#define OMP_IRQ_TX_ERROR_SHIFT              3u
#define OMP_IRQ_TX_ERROR_MASK               0x00000008u
#define OMP_IRQ_SG_CONFIG_CHANGED_SHIFT     4u
#define OMP_IRQ_SG_CONFIG_CHANGED_MASK      0x00000010u
#define OMP_IRQ_SG_CONFIG_ERROR_SHIFT       5u
#define OMP_IRQ_SG_CONFIG_ERROR_MASK        0x00000020u
#define OMP_IRQ_STREAM_BLOCKED_SHIFT        6u
#define OMP_IRQ_STREAM_BLOCKED_MASK         0x00000040u

/* Egress queues, c is the traffic class 0 to 7 */
#define OMP_NUM_CLASSES                     8u

/* Clearing ENABLE drops the queued frames uncounted */
#define OMP_EQ_CTRL                         0x0100u
#define OMP_EQ_CTRL_RESET                   0x00000801u
#define OMP_EQ_CTRL_ENABLE_SHIFT            0u
#define OMP_EQ_CTRL_ENABLE_MASK             0x00000001u
#define OMP_EQ_CTRL_CT_THRESHOLD_SHIFT      8u
#define OMP_EQ_CTRL_CT_THRESHOLD_MASK       0x0000FF00u
#define OMP_EQ_CTRL_CT_ENABLE_SHIFT         16u
#define OMP_EQ_CTRL_CT_ENABLE_MASK          0x00FF0000u

#define OMP_Q_PART(c)                       (0x0120u + 4u * (c))
#define OMP_Q_PART_RESET(c)                 ((512u << 16) | (512u * (c)))
#define OMP_Q_PART_BASE_SHIFT               0u
#define OMP_Q_PART_BASE_MASK                0x00000FFFu
#define OMP_Q_PART_SIZE_SHIFT               16u
#define OMP_Q_PART_SIZE_MASK                0x1FFF0000u

/* Bytes without FCS. 0 takes the MAC's largest SDU of 1524 bytes */
#define OMP_Q_MAX_SDU(c)                    (0x0140u + 4u * (c))
#define OMP_Q_MAX_SDU_RESET                 1524u
#define OMP_Q_MAX_SDU_SHIFT                 0u
#define OMP_Q_MAX_SDU_MASK                  0x000007FFu

#define OMP_DROP_SDU(c)                     (0x0180u + 4u * (c))
#define OMP_DROP_ROOM(c)                    (0x01A0u + 4u * (c))
#define OMP_DROP_ERROR(c)                   (0x01C0u + 4u * (c))
#define OMP_CT_ERROR                        0x01E0u

/* Transmission selection */
#define OMP_SEL_CTRL                        0x0200u
#define OMP_SEL_CTRL_RESET                  0x00000000u
#define OMP_SEL_CTRL_PREEMPTABLE_SHIFT      0u
#define OMP_SEL_CTRL_PREEMPTABLE_MASK       0x000000FFu

#define OMP_ABANDON                         0x0210u

/* MAC merge */
#define OMP_MM_CTRL                         0x0300u
#define OMP_MM_CTRL_RESET                   0x000A0000u
#define OMP_MM_CTRL_PREEMPT_ENABLE_SHIFT    0u
#define OMP_MM_CTRL_PREEMPT_ENABLE_MASK     0x00000001u
#define OMP_MM_CTRL_VERIFY_DISABLE_SHIFT    1u
#define OMP_MM_CTRL_VERIFY_DISABLE_MASK     0x00000002u
#define OMP_MM_CTRL_ADD_FRAG_SIZE_SHIFT     8u
#define OMP_MM_CTRL_ADD_FRAG_SIZE_MASK      0x00000300u
#define OMP_MM_CTRL_VERIFY_TIME_SHIFT       16u
#define OMP_MM_CTRL_VERIFY_TIME_MASK        0x00FF0000u

#define OMP_MM_STATUS                       0x0304u
#define OMP_MM_STATUS_RESET                 0x00000001u
#define OMP_MM_STATUS_VERIFY_STATUS_SHIFT   0u
#define OMP_MM_STATUS_VERIFY_STATUS_MASK    0x00000007u
#define OMP_MM_STATUS_PREEMPT_ACTIVE_SHIFT  4u
#define OMP_MM_STATUS_PREEMPT_ACTIVE_MASK   0x00000010u
#define OMP_VERIFY_INITIAL                  1u
#define OMP_VERIFY_VERIFYING                2u
#define OMP_VERIFY_SUCCEEDED                3u
#define OMP_VERIFY_FAILED                   4u
#define OMP_VERIFY_DISABLED                 5u

/* Read only. holdAdvance follows PORT_CTRL.SPEED and MM_CTRL.ADD_FRAG_SIZE */
#define OMP_HOLD_ADVANCE                    0x0308u
#define OMP_HOLD_ADVANCE_RESET              128u
#define OMP_RELEASE_ADVANCE                 0x030Cu
#define OMP_RELEASE_ADVANCE_RESET           6u
#define OMP_ADVANCE_NS_MASK                 0x0000FFFFu

#define OMP_TX_EXPRESS                      0x0320u
#define OMP_TX_PREEMPT                      0x0324u
#define OMP_FRAG_COUNT_TX                   0x0328u
#define OMP_HOLD_COUNT                      0x032Cu
#define OMP_UNDERRUN                        0x0330u
#define OMP_VERIFY_SENT                     0x0334u
#define OMP_TX_OVERRUN(c)                   (0x0340u + 4u * (c))

/* Gate list engine, k is the sub-list 0 to 15 */
#define OMP_NUM_SUB_LISTS                   16u

#define OMP_GCL_CTRL                        0x0400u
#define OMP_GCL_CTRL_RESET                  0x0000FF00u
#define OMP_GCL_CTRL_GATE_ENABLED_SHIFT     0u
#define OMP_GCL_CTRL_GATE_ENABLED_MASK      0x00000001u
#define OMP_GCL_CTRL_ADMIN_GATE_STATES_SHIFT 8u
#define OMP_GCL_CTRL_ADMIN_GATE_STATES_MASK 0x0000FF00u

#define OMP_GCL_CONFIG_CHANGE               0x0404u
#define OMP_GCL_CONFIG_CHANGE_RESET         0x00000000u
#define OMP_GCL_CONFIG_CHANGE_REQUEST_MASK  0x00000001u

#define OMP_ADMIN_LIST_LEN                  0x0408u
#define OMP_ADMIN_LIST_LEN_RESET            0x00000000u
#define OMP_ADMIN_LIST_LEN_MASK             0x000003FFu
#define OMP_ADMIN_CYCLE_TIME                0x040Cu
#define OMP_ADMIN_CYCLE_TIME_RESET          0x00000000u
#define OMP_ADMIN_CYCLE_EXT                 0x0410u
#define OMP_ADMIN_CYCLE_EXT_RESET           0x00000000u
#define OMP_ADMIN_BASE_NS                   0x0414u
#define OMP_ADMIN_BASE_NS_RESET             0x00000000u
#define OMP_ADMIN_BASE_SEC_LO               0x0418u
#define OMP_ADMIN_BASE_SEC_LO_RESET         0x00000000u
#define OMP_ADMIN_BASE_SEC_HI               0x041Cu
#define OMP_ADMIN_BASE_SEC_HI_RESET         0x00000000u
#define OMP_ADMIN_BASE_SEC_HI_MASK          0x0000FFFFu
#define OMP_EGRESS_LATENCY                  0x0420u
#define OMP_EGRESS_LATENCY_RESET            0x00000000u
#define OMP_EGRESS_LATENCY_MASK             0x000007FFu
#define OMP_STEP_THRESHOLD                  0x0424u
#define OMP_STEP_THRESHOLD_RESET            1000u
#define OMP_ADMIN_SUB_LEN(k)                (0x0440u + 4u * (k))
#define OMP_ADMIN_SUB_LEN_RESET             0x00000000u
#define OMP_SUB_LEN_MASK                    0x0000003Fu

#define OMP_GCL_STATUS                      0x0480u
#define OMP_GCL_STATUS_RESET                0x0000FF00u
#define OMP_GCL_STATUS_CONFIG_PENDING_SHIFT 0u
#define OMP_GCL_STATUS_CONFIG_PENDING_MASK  0x00000001u
#define OMP_GCL_STATUS_BUSY_SHIFT           1u
#define OMP_GCL_STATUS_BUSY_MASK            0x00000002u
#define OMP_GCL_STATUS_RESTARTING_SHIFT     2u
#define OMP_GCL_STATUS_RESTARTING_MASK      0x00000004u
#define OMP_GCL_STATUS_OPER_GATE_STATES_SHIFT 8u
#define OMP_GCL_STATUS_OPER_GATE_STATES_MASK 0x0000FF00u

#define OMP_OPER_LIST_LEN                   0x0484u
#define OMP_OPER_LIST_LEN_RESET             0x00000000u
#define OMP_OPER_LIST_LEN_MASK              0x000003FFu
#define OMP_OPER_CYCLE_TIME                 0x0488u
#define OMP_OPER_CYCLE_TIME_RESET           0x00000000u
#define OMP_OPER_CYCLE_EXT                  0x048Cu
#define OMP_OPER_CYCLE_EXT_RESET            0x00000000u
#define OMP_OPER_BASE_NS                    0x0490u
#define OMP_OPER_BASE_NS_RESET              0x00000000u
#define OMP_OPER_BASE_SEC_LO                0x0494u
#define OMP_OPER_BASE_SEC_LO_RESET          0x00000000u
#define OMP_OPER_BASE_SEC_HI                0x0498u
#define OMP_OPER_BASE_SEC_HI_RESET          0x00000000u
#define OMP_OPER_BASE_SEC_HI_MASK           0x0000FFFFu
#define OMP_CCT_NS                          0x049Cu
#define OMP_CCT_NS_RESET                    0x00000000u
#define OMP_CCT_SEC_LO                      0x04A0u
#define OMP_CCT_SEC_LO_RESET                0x00000000u
#define OMP_CCT_SEC_HI                      0x04A4u
#define OMP_CCT_SEC_HI_RESET                0x00000000u
#define OMP_CCT_SEC_HI_MASK                 0x0000FFFFu
#define OMP_TICK_GRANULARITY                0x04A8u
#define OMP_TICK_GRANULARITY_RESET          10u
#define OMP_CONFIG_CHANGE_ERROR             0x04B0u
#define OMP_OPER_SUB_LEN(k)                 (0x04C0u + 4u * (k))
#define OMP_OPER_SUB_LEN_RESET              0x00000000u

/* MAC merge receive */
#define OMP_RX_EXPRESS                      0x0500u
#define OMP_RX_PREEMPT                      0x0504u
#define OMP_FRAG_COUNT_RX                   0x0508u
#define OMP_ASSEMBLY_OK                     0x050Cu
#define OMP_ASSEMBLY_ERROR                  0x0510u
#define OMP_SMD_ERROR                       0x0514u
#define OMP_FCS_ERROR                       0x0518u
#define OMP_MCRC_ERROR                      0x051Cu
#define OMP_SHORT_FRAGMENT                  0x0520u
#define OMP_OVERSIZE                        0x0524u
#define OMP_CODE_ERROR                      0x0528u
#define OMP_BAD_PREAMBLE                    0x052Cu

/* Ingress buffer */
#define OMP_ING_CTRL                        0x0600u
#define OMP_ING_CTRL_RESET                  0x00000801u
#define OMP_ING_CTRL_EXPRESS_CUT_THROUGH_SHIFT 0u
#define OMP_ING_CTRL_EXPRESS_CUT_THROUGH_MASK 0x00000001u
#define OMP_ING_CTRL_CUT_THRESHOLD_SHIFT    8u
#define OMP_ING_CTRL_CUT_THRESHOLD_MASK     0x0000FF00u

#define OMP_ING_DROP_EXPRESS                0x0610u
#define OMP_ING_DROP_PREEMPT                0x0614u
#define OMP_ING_TO_FABRIC_EXPRESS           0x0618u
#define OMP_ING_TO_FABRIC_PREEMPT           0x061Cu

/* Every counter resets to zero, stops at all ones and clears on any write */
#define OMP_COUNTER_RESET                   0x00000000u
#define OMP_COUNTER_MAX                     0xFFFFFFFFu

/* List bank windows, two words per entry, i is the entry 0 to 1023 */
#define OMP_ADMIN_LIST                      0x8000u
#define OMP_OPER_LIST                       0xA000u
#define OMP_LIST_ENTRIES                    1024u
#define OMP_LIST_MAIN_ENTRIES               512u
#define OMP_LIST_SUB_ENTRIES                32u
#define OMP_LIST_ENTRY(bank, i)             ((bank) + 8u * (i))
#define OMP_LIST_SUB_ENTRY(bank, k, j)      OMP_LIST_ENTRY((bank), 512u + 32u * (k) + (j))
#define OMP_LIST_OP_WORD                    0u
#define OMP_LIST_INTERVAL_WORD              4u
#define OMP_LIST_OP_SHIFT                   0u
#define OMP_LIST_OP_MASK                    0x00000003u
#define OMP_LIST_GATE_STATES_SHIFT          8u
#define OMP_LIST_GATE_STATES_MASK           0x0000FF00u
#define OMP_LIST_SUB_LIST_SHIFT             16u
#define OMP_LIST_SUB_LIST_MASK              0x000F0000u
#define OMP_LIST_REPEAT_SHIFT               24u
#define OMP_LIST_REPEAT_MASK                0xFF000000u
#define OMP_LIST_OP_SET_GATES               0u
#define OMP_LIST_OP_SET_HOLD                1u
#define OMP_LIST_OP_SET_RELEASE             2u
#define OMP_LIST_OP_CALL_SUB_LIST           3u

/* FRER sequence generation window, f is the function 0 to 63 */
#define OMP_WIN_FRER_GEN                    0x2000u
#define OMP_NUM_SEQ_GEN                     64u
#define OMP_SEQ_GEN(f)                      (OMP_WIN_FRER_GEN + 4u * (f))
#define OMP_SEQ_GEN_RESET                   0x00000000u
#define OMP_SEQ_GEN_NUM_SHIFT               0u
#define OMP_SEQ_GEN_NUM_MASK                0x0000FFFFu

/* FRER recovery window, f is the function 0 to 63 */
#define OMP_WIN_FRER_RCV                    0x3000u
#define OMP_NUM_RECOVERY                    64u

#define OMP_RCV_CTRL(f)                     (OMP_WIN_FRER_RCV + 16u * (f))
#define OMP_RCV_CTRL_RESET                  0x00000020u
#define OMP_RCV_CTRL_HISTORY_LENGTH_SHIFT   0u
#define OMP_RCV_CTRL_HISTORY_LENGTH_MASK    0x0000003Fu
#define OMP_RCV_CTRL_TAKE_NO_SEQUENCE_SHIFT 8u
#define OMP_RCV_CTRL_TAKE_NO_SEQUENCE_MASK  0x00000100u
#define OMP_RCV_CTRL_RESET_MS_SHIFT         16u
#define OMP_RCV_CTRL_RESET_MS_MASK          0xFFFF0000u

#define OMP_RCV_RESET(f)                    (OMP_WIN_FRER_RCV + 16u * (f) + 4u)
#define OMP_RCV_RESET_RESET                 0x00000000u
#define OMP_RCV_RESET_REQUEST_MASK          0x00000001u

#define OMP_RCV_STATE(f)                    (OMP_WIN_FRER_RCV + 16u * (f) + 8u)
#define OMP_RCV_STATE_RESET                 0x8000FFFFu
#define OMP_RCV_STATE_RECOV_SEQ_NUM_SHIFT   0u
#define OMP_RCV_STATE_RECOV_SEQ_NUM_MASK    0x0000FFFFu
#define OMP_RCV_STATE_TAKE_ANY_SHIFT        31u
#define OMP_RCV_STATE_TAKE_ANY_MASK         0x80000000u

#define OMP_RCV_HISTORY(f)                  (OMP_WIN_FRER_RCV + 16u * (f) + 12u)
#define OMP_RCV_HISTORY_RESET               0x00000000u

#define OMP_RCV_COUNTERS(f)                 (OMP_WIN_FRER_RCV + 0x0800u + 32u * (f))
#define OMP_RCV_PASSED(f)                   (OMP_RCV_COUNTERS(f) + 0u)
#define OMP_RCV_DISCARDED(f)                (OMP_RCV_COUNTERS(f) + 4u)
#define OMP_RCV_OUT_OF_ORDER(f)             (OMP_RCV_COUNTERS(f) + 8u)
#define OMP_RCV_ROGUE(f)                    (OMP_RCV_COUNTERS(f) + 12u)
#define OMP_RCV_LOST(f)                     (OMP_RCV_COUNTERS(f) + 16u)
#define OMP_RCV_TAGLESS(f)                  (OMP_RCV_COUNTERS(f) + 20u)
#define OMP_RCV_RESETS(f)                   (OMP_RCV_COUNTERS(f) + 24u)

/* Stream identification window, i is the entry 0 to 127 */
#define OMP_WIN_CAM                         0x4000u
#define OMP_NUM_STREAMS                     128u

#define OMP_CAM_DA_HI(i)                    (OMP_WIN_CAM + 16u * (i))
#define OMP_CAM_DA_HI_RESET                 0x00000000u
#define OMP_CAM_DA_LO(i)                    (OMP_WIN_CAM + 16u * (i) + 4u)
#define OMP_CAM_DA_LO_RESET                 0x00000000u
#define OMP_CAM_DA_LO_MASK                  0x0000FFFFu
#define OMP_CAM_VLAN(i)                     (OMP_WIN_CAM + 16u * (i) + 8u)
#define OMP_CAM_VLAN_RESET                  0x00000000u
#define OMP_CAM_VLAN_VID_SHIFT              0u
#define OMP_CAM_VLAN_VID_MASK               0x00000FFFu
#define OMP_CAM_VLAN_VLAN_VALID_SHIFT       12u
#define OMP_CAM_VLAN_VLAN_VALID_MASK        0x00001000u
#define OMP_CAM_VLAN_VALID_SHIFT            31u
#define OMP_CAM_VLAN_VALID_MASK             0x80000000u

/* Stream filter window, h is the stream handle 0 to 127 */
#define OMP_WIN_FILTER                      0x5000u

#define OMP_STREAM_FILTER(h)                (OMP_WIN_FILTER + 0x0200u + 4u * (h))
#define OMP_STREAM_FILTER_RESET             0x00000000u
#define OMP_STREAM_FILTER_MAX_SDU_SHIFT     0u
#define OMP_STREAM_FILTER_MAX_SDU_MASK      0x000007FFu
#define OMP_STREAM_FILTER_BLOCK_OVERSIZE_SHIFT 11u
#define OMP_STREAM_FILTER_BLOCK_OVERSIZE_MASK 0x00000800u
#define OMP_STREAM_FILTER_CUT_THROUGH_SHIFT 12u
#define OMP_STREAM_FILTER_CUT_THROUGH_MASK  0x00001000u
#define OMP_STREAM_FILTER_GATE_SHIFT        16u
#define OMP_STREAM_FILTER_GATE_MASK         0x000F0000u
#define OMP_STREAM_FILTER_GATE_ENABLE_SHIFT 20u
#define OMP_STREAM_FILTER_GATE_ENABLE_MASK  0x00100000u
#define OMP_STREAM_FILTER_RECOV_SHIFT       24u
#define OMP_STREAM_FILTER_RECOV_MASK        0x3F000000u
#define OMP_STREAM_FILTER_RECOV_ENABLE_SHIFT 30u
#define OMP_STREAM_FILTER_RECOV_ENABLE_MASK 0x40000000u

#define OMP_STREAM_STATUS(h)                (OMP_WIN_FILTER + 0x0400u + 4u * (h))
#define OMP_STREAM_STATUS_RESET             0x00000000u
#define OMP_STREAM_STATUS_BLOCKED_SHIFT     0u
#define OMP_STREAM_STATUS_BLOCKED_MASK      0x00000001u

#define OMP_STREAM_COUNTERS(h)              (OMP_WIN_FILTER + 0x0800u + 16u * (h))
#define OMP_STREAM_MATCHING(h)              (OMP_STREAM_COUNTERS(h) + 0u)
#define OMP_STREAM_PASSING(h)               (OMP_STREAM_COUNTERS(h) + 4u)
#define OMP_STREAM_NOT_PASSING(h)           (OMP_STREAM_COUNTERS(h) + 8u)
#define OMP_STREAM_SDU_DISCARD(h)           (OMP_STREAM_COUNTERS(h) + 12u)

/* Stream gate window, g is the instance 0 to 15 and j the list entry 0 to 15 */
#define OMP_WIN_STREAM_GATE                 0x6000u
#define OMP_NUM_STREAM_GATES                16u
#define OMP_SG_LIST_ENTRIES                 16u
#define OMP_SG_BASE(g)                      (OMP_WIN_STREAM_GATE + 0x80u * (g))

#define OMP_SG_CTRL(g)                      (OMP_SG_BASE(g) + 0x00u)
#define OMP_SG_CTRL_RESET                   0x00000002u
#define OMP_SG_CTRL_GATE_ENABLED_SHIFT      0u
#define OMP_SG_CTRL_GATE_ENABLED_MASK       0x00000001u
#define OMP_SG_CTRL_ADMIN_GATE_STATE_SHIFT  1u
#define OMP_SG_CTRL_ADMIN_GATE_STATE_MASK   0x00000002u
#define OMP_SG_CTRL_ADMIN_IPV_SHIFT         4u
#define OMP_SG_CTRL_ADMIN_IPV_MASK          0x00000070u
#define OMP_SG_CTRL_ADMIN_IPV_VALID_SHIFT   7u
#define OMP_SG_CTRL_ADMIN_IPV_VALID_MASK    0x00000080u
#define OMP_SG_CTRL_CLOSED_INVALID_RX_ENABLE_SHIFT 8u
#define OMP_SG_CTRL_CLOSED_INVALID_RX_ENABLE_MASK 0x00000100u

#define OMP_SG_CONFIG_CHANGE(g)             (OMP_SG_BASE(g) + 0x04u)
#define OMP_SG_CONFIG_CHANGE_RESET          0x00000000u
#define OMP_SG_CONFIG_CHANGE_REQUEST_MASK   0x00000001u

#define OMP_SG_ADMIN_LIST_LEN(g)            (OMP_SG_BASE(g) + 0x08u)
#define OMP_SG_ADMIN_LIST_LEN_RESET         0x00000000u
#define OMP_SG_ADMIN_LIST_LEN_MASK          0x0000001Fu
#define OMP_SG_ADMIN_CYCLE_TIME(g)          (OMP_SG_BASE(g) + 0x0Cu)
#define OMP_SG_ADMIN_CYCLE_TIME_RESET       0x00000000u
#define OMP_SG_ADMIN_CYCLE_EXT(g)           (OMP_SG_BASE(g) + 0x10u)
#define OMP_SG_ADMIN_CYCLE_EXT_RESET        0x00000000u
#define OMP_SG_ADMIN_BASE_NS(g)             (OMP_SG_BASE(g) + 0x14u)
#define OMP_SG_ADMIN_BASE_NS_RESET          0x00000000u
#define OMP_SG_ADMIN_BASE_SEC_LO(g)         (OMP_SG_BASE(g) + 0x18u)
#define OMP_SG_ADMIN_BASE_SEC_LO_RESET      0x00000000u
#define OMP_SG_ADMIN_BASE_SEC_HI(g)         (OMP_SG_BASE(g) + 0x1Cu)
#define OMP_SG_ADMIN_BASE_SEC_HI_RESET      0x00000000u
#define OMP_SG_ADMIN_BASE_SEC_HI_MASK       0x0000FFFFu

#define OMP_SG_STATUS(g)                    (OMP_SG_BASE(g) + 0x20u)
#define OMP_SG_STATUS_RESET                 0x00000002u
#define OMP_SG_STATUS_CONFIG_PENDING_SHIFT  0u
#define OMP_SG_STATUS_CONFIG_PENDING_MASK   0x00000001u
#define OMP_SG_STATUS_OPER_GATE_STATE_SHIFT 1u
#define OMP_SG_STATUS_OPER_GATE_STATE_MASK  0x00000002u
#define OMP_SG_STATUS_OPER_IPV_SHIFT        4u
#define OMP_SG_STATUS_OPER_IPV_MASK         0x00000070u
#define OMP_SG_STATUS_OPER_IPV_VALID_SHIFT  7u
#define OMP_SG_STATUS_OPER_IPV_VALID_MASK   0x00000080u
#define OMP_SG_STATUS_CLOSED_INVALID_RX_SHIFT 8u
#define OMP_SG_STATUS_CLOSED_INVALID_RX_MASK 0x00000100u

/* Operational values, read only */
#define OMP_SG_OPER_LIST_LEN(g)             (OMP_SG_BASE(g) + 0x24u)
#define OMP_SG_OPER_CYCLE_TIME(g)           (OMP_SG_BASE(g) + 0x28u)
#define OMP_SG_OPER_CYCLE_EXT(g)            (OMP_SG_BASE(g) + 0x2Cu)
#define OMP_SG_OPER_BASE_NS(g)              (OMP_SG_BASE(g) + 0x30u)
#define OMP_SG_OPER_BASE_SEC_LO(g)          (OMP_SG_BASE(g) + 0x34u)
#define OMP_SG_OPER_BASE_SEC_HI(g)          (OMP_SG_BASE(g) + 0x38u)
#define OMP_SG_CCT_NS(g)                    (OMP_SG_BASE(g) + 0x3Cu)
#define OMP_SG_CCT_SEC_LO(g)                (OMP_SG_BASE(g) + 0x40u)
#define OMP_SG_CCT_SEC_HI(g)                (OMP_SG_BASE(g) + 0x44u)
#define OMP_SG_OPER_RESET                   0x00000000u
#define OMP_SG_CONFIG_CHANGE_ERROR(g)       (OMP_SG_BASE(g) + 0x48u)

/* Gate lists, two words per entry. Writes to the operational list are ignored */
#define OMP_SG_ADMIN_ENTRY(g, j)            (OMP_WIN_STREAM_GATE + 0x0800u + 0x80u * (g) + 8u * (j))
#define OMP_SG_OPER_ENTRY(g, j)             (OMP_WIN_STREAM_GATE + 0x1000u + 0x80u * (g) + 8u * (j))
#define OMP_SG_ENTRY_STATE_WORD             0u
#define OMP_SG_ENTRY_INTERVAL_WORD          4u
#define OMP_SG_ENTRY_GATE_STATE_SHIFT       0u
#define OMP_SG_ENTRY_GATE_STATE_MASK        0x00000001u
#define OMP_SG_ENTRY_IPV_SHIFT              4u
#define OMP_SG_ENTRY_IPV_MASK               0x00000070u
#define OMP_SG_ENTRY_IPV_VALID_SHIFT        7u
#define OMP_SG_ENTRY_IPV_VALID_MASK         0x00000080u

#endif /* OMP_TSN_REGS_H */

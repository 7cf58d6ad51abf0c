#ifndef BNT_NODE_REGS_H
#define BNT_NODE_REGS_H

/* IDENTIFICATION */
#define BNT_ID                      0x000u
#define BNT_ID_RESET                0x424E5448u /* "BNTH" */
#define BNT_VERSION                 0x004u
#define BNT_VERSION_RESET           0x00010000u

/* CONTROL (write, self-clearing) */
#define BNT_CTRL                    0x008u
#define BNT_CTRL_RESET              0x00000000u
#define BNT_CTRL_MASK               0x00000001u
#define BNT_CTRL_CLEAR_COUNTERS     (1u << 0)

/* MODE */
#define BNT_MODE                    0x010u
#define BNT_MODE_RESET              0x00000000u
#define BNT_MODE_MASK               0x00000173u
#define BNT_MODE_MODE_SHIFT         0u
#define BNT_MODE_MODE_MASK          0x00000003u
#define BNT_MODE_NET_ID_SHIFT       4u
#define BNT_MODE_NET_ID_MASK        0x00000070u
#define BNT_MODE_LAN_B              (1u << 8)
#define BNT_MODE_DANH               0u
#define BNT_MODE_DANP               1u
#define BNT_MODE_HSR_SAN            2u
#define BNT_MODE_HSR_PRP            3u

#define BNT_MODE_STATUS             0x014u
#define BNT_MODE_STATUS_RESET       0x00000000u
#define BNT_MODE_STATUS_MASK        0x00000033u
#define BNT_MODE_STATUS_BUSY        (1u << 0)
#define BNT_MODE_STATUS_DONE        (1u << 1)
#define BNT_MODE_STATUS_ACTIVE_SHIFT 4u
#define BNT_MODE_STATUS_ACTIVE_MASK 0x00000030u

/* OWN ADDRESS (octet 0 is the first on the wire) */
#define BNT_MAC_LO                  0x018u /* octet 2 in [31:24] to octet 5 in [7:0] */
#define BNT_MAC_LO_RESET            0x00000000u
#define BNT_MAC_LO_MASK             0xFFFFFFFFu
#define BNT_MAC_HI                  0x01Cu /* octet 0 in [15:8], octet 1 in [7:0] */
#define BNT_MAC_HI_RESET            0x00000000u
#define BNT_MAC_HI_MASK             0x0000FFFFu

/* PORTS */
#define BNT_PORT_CTRL               0x020u
#define BNT_PORT_CTRL_RESET         0x00000000u
#define BNT_PORT_CTRL_MASK          0x000000F7u
#define BNT_PORT_CTRL_A_EN          (1u << 0)
#define BNT_PORT_CTRL_B_EN          (1u << 1)
#define BNT_PORT_CTRL_C_EN          (1u << 2)
#define BNT_PORT_CTRL_A_SPEED_SHIFT 4u
#define BNT_PORT_CTRL_A_SPEED_MASK  0x00000030u
#define BNT_PORT_CTRL_B_SPEED_SHIFT 6u
#define BNT_PORT_CTRL_B_SPEED_MASK  0x000000C0u
#define BNT_SPEED_1000              0u
#define BNT_SPEED_100               1u
#define BNT_SPEED_10                2u

#define BNT_PORT_STATUS             0x024u
#define BNT_PORT_STATUS_RESET       0x00000010u
#define BNT_PORT_STATUS_MASK        0x00000013u
#define BNT_PORT_STATUS_A_LINK      (1u << 0)
#define BNT_PORT_STATUS_B_LINK      (1u << 1)
#define BNT_PORT_STATUS_REBOOT_HOLD (1u << 4)

/* ADDRESS FILTER */
#define BNT_FILTER_CTRL             0x028u
#define BNT_FILTER_CTRL_RESET       0x00000000u
#define BNT_FILTER_CTRL_MASK        0x00000003u
#define BNT_FILTER_CTRL_PROMISC     (1u << 0)
#define BNT_FILTER_CTRL_ALL_MULTI   (1u << 1)

#define BNT_NUM_MCAST               4u
#define BNT_MCAST_LO(n)             (0x030u + 8u * (unsigned)(n))
#define BNT_MCAST_HI(n)             (0x034u + 8u * (unsigned)(n))
#define BNT_MCAST_RESET             0x00000000u
#define BNT_MCAST_LO_MASK           0xFFFFFFFFu
#define BNT_MCAST_HI_MASK           0x8000FFFFu
#define BNT_MCAST_HI_MAC_MASK       0x0000FFFFu
#define BNT_MCAST_HI_VALID          (1u << 31)

/* BUFFER AND PRIORITY */
#define BNT_QUEUE_FRAME_LIMIT       0x050u
#define BNT_QUEUE_FRAME_LIMIT_RESET 64u
#define BNT_QUEUE_FRAME_LIMIT_MASK  0x000003FFu
#define BNT_PORT_CELL_LIMIT         0x054u
#define BNT_PORT_CELL_LIMIT_RESET   192u
#define BNT_PORT_CELL_LIMIT_MASK    0x000003FFu
#define BNT_PRIO_CTRL               0x058u
#define BNT_PRIO_CTRL_RESET         0x00000000u
#define BNT_PRIO_CTRL_MASK          0x00000007u
#define BNT_PRIO_CTRL_DEFAULT_PCP_SHIFT 0u
#define BNT_PRIO_CTRL_DEFAULT_PCP_MASK  0x00000007u

/* DUPLICATE TABLE */
#define BNT_DUP_FORGET              0x060u
#define BNT_DUP_FORGET_RESET        400u
#define BNT_DUP_FORGET_MASK         0x000003FFu
#define BNT_DUP_TICK                0x064u
#define BNT_DUP_TICK_RESET          384000u
#define BNT_DUP_TICK_MASK           0x00FFFFFFu

/* TIME BASE */
#define BNT_TB_CTRL                 0x080u
#define BNT_TB_CTRL_RESET           0x00000000u
#define BNT_TB_CTRL_MASK            0x00000007u
#define BNT_TB_CTRL_SNAPSHOT        (1u << 0)
#define BNT_TB_CTRL_STEP            (1u << 1)
#define BNT_TB_CTRL_SLEW            (1u << 2)
#define BNT_TB_ADDEND_FRAC          0x084u /* 2^-32 ns per core cycle */
#define BNT_TB_ADDEND_FRAC_RESET    0x9AAAAAABu
#define BNT_TB_ADDEND_FRAC_MASK     0xFFFFFFFFu
#define BNT_TB_ADDEND_INT           0x088u
#define BNT_TB_ADDEND_INT_RESET     2u
#define BNT_TB_ADDEND_INT_MASK      0x0000000Fu
#define BNT_TB_SET_SEC_LO           0x08Cu
#define BNT_TB_SET_SEC_LO_RESET     0x00000000u
#define BNT_TB_SET_SEC_LO_MASK      0xFFFFFFFFu
#define BNT_TB_SET_SEC_HI           0x090u
#define BNT_TB_SET_SEC_HI_RESET     0x00000000u
#define BNT_TB_SET_SEC_HI_MASK      0x0000FFFFu
#define BNT_TB_SET_NS               0x094u
#define BNT_TB_SET_NS_RESET         0x00000000u
#define BNT_TB_SET_NS_MASK          0x3FFFFFFFu
#define BNT_TB_SLEW_NS              0x098u /* signed */
#define BNT_TB_SLEW_NS_RESET        0x00000000u
#define BNT_TB_SLEW_NS_MASK         0xFFFFFFFFu
#define BNT_TB_SLEW_RATE            0x09Cu /* 2^-16 ns per cycle, 0 and 0x10000 or more mean 1 ns */
#define BNT_TB_SLEW_RATE_RESET      0x00010000u
#define BNT_TB_SLEW_RATE_MASK       0x0001FFFFu
#define BNT_TB_SNAP_SEC_LO          0x0A0u
#define BNT_TB_SNAP_SEC_HI          0x0A4u
#define BNT_TB_SNAP_NS              0x0A8u
#define BNT_TB_SNAP_SUBNS           0x0ACu
#define BNT_TB_SNAP_RES_LO          0x0B0u
#define BNT_TB_SNAP_RES_HI          0x0B4u
#define BNT_TB_SNAP_RESET           0x00000000u
#define BNT_TB_SNAP_SEC_LO_MASK     0xFFFFFFFFu
#define BNT_TB_SNAP_SEC_HI_MASK     0x0000FFFFu
#define BNT_TB_SNAP_NS_MASK         0x3FFFFFFFu
#define BNT_TB_SNAP_SUBNS_MASK      0x0000FFFFu
#define BNT_TB_SNAP_RES_LO_MASK     0xFFFFFFFFu
#define BNT_TB_SNAP_RES_HI_MASK     0xFFFFFFFFu
#define BNT_TB_EPOCH                0x0B8u
#define BNT_TB_EPOCH_RESET          0x00000000u
#define BNT_TB_EPOCH_MASK           0x0000000Fu

/* PULSE OUTPUTS */
#define BNT_PULSE_CTRL              0x0C0u
#define BNT_PULSE_CTRL_RESET        0x00000000u
#define BNT_PULSE_CTRL_MASK         0x00000003u
#define BNT_PULSE_CTRL_PPS_EN       (1u << 0)
#define BNT_PULSE_CTRL_SAMPLE_EN    (1u << 1)
#define BNT_PULSE_WIDTH             0x0C4u
#define BNT_PULSE_WIDTH_RESET       1000u
#define BNT_PULSE_WIDTH_MASK        0x3FFFFFFFu
#define BNT_SAMPLE_PERIOD_NS        0x0C8u
#define BNT_SAMPLE_PERIOD_NS_RESET  208333u
#define BNT_SAMPLE_PERIOD_NS_MASK   0x3FFFFFFFu
#define BNT_SAMPLE_PERIOD_FRAC      0x0CCu /* 2^-32 ns */
#define BNT_SAMPLE_PERIOD_FRAC_RESET 0x55555555u
#define BNT_SAMPLE_PERIOD_FRAC_MASK 0xFFFFFFFFu

/* PHY LATENCIES (2^-16 ns) */
#define BNT_A_RX_LAT                0x0D0u
#define BNT_A_TX_LAT                0x0D4u
#define BNT_B_RX_LAT                0x0D8u
#define BNT_B_TX_LAT                0x0DCu
#define BNT_LAT_RESET               0x00000000u
#define BNT_LAT_MASK                0xFFFFFFFFu

/* PTP */
#define BNT_PTP_CTRL                0x0E0u
#define BNT_PTP_CTRL_RESET          0x00000000u
#define BNT_PTP_CTRL_MASK           0x0000FF37u
#define BNT_PTP_CTRL_A_TWO_STEP     (1u << 0)
#define BNT_PTP_CTRL_B_TWO_STEP     (1u << 1)
#define BNT_PTP_CTRL_C_TWO_STEP     (1u << 2)
#define BNT_PTP_CTRL_A_PDELAY_EN    (1u << 4)
#define BNT_PTP_CTRL_B_PDELAY_EN    (1u << 5)
#define BNT_PTP_CTRL_DOMAIN_SHIFT   8u
#define BNT_PTP_CTRL_DOMAIN_MASK    (0xFFu << 8)
#define BNT_CLOCK_ID_LO             0x0E4u /* octets 4 to 7, octet 4 in [31:24] */
#define BNT_CLOCK_ID_HI             0x0E8u /* octets 0 to 3, octet 0 in [31:24] */
#define BNT_CLOCK_ID_RESET          0x00000000u
#define BNT_CLOCK_ID_MASK           0xFFFFFFFFu
#define BNT_A_ASYM                  0x0ECu /* signed, 2^-16 ns */
#define BNT_B_ASYM                  0x0F0u
#define BNT_ASYM_RESET              0x00000000u
#define BNT_ASYM_MASK               0xFFFFFFFFu
#define BNT_FU_TIMEOUT              0x0F4u /* us */
#define BNT_FU_TIMEOUT_RESET        1000u
#define BNT_FU_TIMEOUT_MASK         0x0000FFFFu
#define BNT_PDELAY_INTERVAL         0x0F8u /* us */
#define BNT_PDELAY_INTERVAL_RESET   1000000u
#define BNT_PDELAY_INTERVAL_MASK    0x00FFFFFFu
#define BNT_PDELAY_TIMEOUT          0x0FCu /* us */
#define BNT_PDELAY_TIMEOUT_RESET    10000u
#define BNT_PDELAY_TIMEOUT_MASK     0x00FFFFFFu
#define BNT_PDELAY_FILTER           0x108u
#define BNT_PDELAY_FILTER_RESET     3u
#define BNT_PDELAY_FILTER_MASK      0x0000000Fu
#define BNT_PDELAY_STATUS           0x10Cu
#define BNT_PDELAY_STATUS_RESET     0x00000000u
#define BNT_PDELAY_STATUS_MASK      0x00000003u
#define BNT_PDELAY_STATUS_A_VALID   (1u << 0)
#define BNT_PDELAY_STATUS_B_VALID   (1u << 1)
#define BNT_A_LINK_DELAY            0x110u /* 2^-16 ns */
#define BNT_B_LINK_DELAY            0x114u
#define BNT_LINK_DELAY_RESET        0x00000000u
#define BNT_LINK_DELAY_MASK         0xFFFFFFFFu

/* BMCA AND SERVO */
#define BNT_BMCA_CTRL               0x120u
#define BNT_BMCA_CTRL_RESET         0x00000300u
#define BNT_BMCA_CTRL_MASK          0x00000F17u
#define BNT_BMCA_CTRL_PORT_EN(p)    (1u << (unsigned)(p))
#define BNT_BMCA_CTRL_PORT_EN_SHIFT 0u
#define BNT_BMCA_CTRL_PORT_EN_MASK  0x00000007u
#define BNT_BMCA_CTRL_SLAVE_ONLY    (1u << 4)
#define BNT_BMCA_CTRL_TIMEOUT_SHIFT 8u
#define BNT_BMCA_CTRL_TIMEOUT_MASK  0x00000F00u
#define BNT_DATASET_0               0x124u /* priority1, priority2, clockClass, clockAccuracy */
#define BNT_DATASET_0_RESET         0xFEF88080u
#define BNT_DATASET_0_MASK          0xFFFFFFFFu
#define BNT_DATASET_0_PRIORITY1_SHIFT 0u
#define BNT_DATASET_0_PRIORITY1_MASK  0x000000FFu
#define BNT_DATASET_0_PRIORITY2_SHIFT 8u
#define BNT_DATASET_0_PRIORITY2_MASK  0x0000FF00u
#define BNT_DATASET_0_CLOCK_CLASS_SHIFT 16u
#define BNT_DATASET_0_CLOCK_CLASS_MASK  0x00FF0000u
#define BNT_DATASET_0_CLOCK_ACCURACY_SHIFT 24u
#define BNT_DATASET_0_CLOCK_ACCURACY_MASK  0xFF000000u
#define BNT_DATASET_1               0x128u /* variance, timeSource */
#define BNT_DATASET_1_RESET         0x00A0FFFFu
#define BNT_DATASET_1_MASK          0x00FFFFFFu
#define BNT_DATASET_1_VARIANCE_SHIFT 0u
#define BNT_DATASET_1_VARIANCE_MASK  0x0000FFFFu
#define BNT_DATASET_1_TIME_SOURCE_SHIFT 16u
#define BNT_DATASET_1_TIME_SOURCE_MASK  0x00FF0000u
#define BNT_UTC_OFFSET              0x12Cu
#define BNT_UTC_OFFSET_RESET        37u
#define BNT_UTC_OFFSET_MASK         0x0000FFFFu
#define BNT_SYNC_INTERVAL           0x130u /* us */
#define BNT_SYNC_INTERVAL_RESET     125000u
#define BNT_SYNC_INTERVAL_MASK      0x00FFFFFFu
#define BNT_ANNOUNCE_INTERVAL       0x134u /* us */
#define BNT_ANNOUNCE_INTERVAL_RESET 1000000u
#define BNT_ANNOUNCE_INTERVAL_MASK  0x00FFFFFFu
#define BNT_SERVO_CTRL              0x140u
#define BNT_SERVO_CTRL_RESET        0x00000000u
#define BNT_SERVO_CTRL_MASK         0x00000001u
#define BNT_SERVO_CTRL_EN           (1u << 0)
#define BNT_SERVO_KP                0x144u /* per Sync, 2^-32 per unit */
#define BNT_SERVO_KP_RESET          0x80000000u
#define BNT_SERVO_KI                0x148u /* per Sync, 2^-32 per unit */
#define BNT_SERVO_KI_RESET          0x10000000u
#define BNT_SERVO_GAIN_MASK         0xFFFFFFFFu
#define BNT_STEP_THRESHOLD          0x14Cu /* ns */
#define BNT_STEP_THRESHOLD_RESET    20000u
#define BNT_STEP_THRESHOLD_MASK     0xFFFFFFFFu
#define BNT_COMBINE_WINDOW          0x150u /* us */
#define BNT_COMBINE_WINDOW_RESET    100u
#define BNT_COMBINE_WINDOW_MASK     0x00FFFFFFu
#define BNT_HOLDOVER_TIME           0x154u /* us */
#define BNT_HOLDOVER_TIME_RESET     3000000u
#define BNT_HOLDOVER_TIME_MASK      0x00FFFFFFu
#define BNT_PTP_STATUS              0x160u
#define BNT_PTP_STATUS_RESET        0x00000000u
#define BNT_PTP_STATUS_MASK         0x00070777u
#define BNT_PTP_STATUS_STATE(p)     (0x7u << (4u * (unsigned)(p)))
#define BNT_PTP_STATUS_STATE_SHIFT(p) (4u * (unsigned)(p))
#define BNT_PTP_STATUS_GM_VALID     (1u << 16)
#define BNT_PTP_STATUS_LOCK         (1u << 17)
#define BNT_PTP_STATUS_HOLDOVER     (1u << 18)
#define BNT_PORT_STATE_DISABLED     0u
#define BNT_PORT_STATE_LISTENING    1u
#define BNT_PORT_STATE_MASTER       2u
#define BNT_PORT_STATE_PASSIVE      3u
#define BNT_PORT_STATE_SLAVE        4u
#define BNT_PORT_STATE_PASSIVE_SLAVE 5u
#define BNT_GM_ID_LO                0x164u
#define BNT_GM_ID_HI                0x168u
#define BNT_PARENT_ID_LO            0x16Cu
#define BNT_PARENT_ID_HI            0x170u
#define BNT_ID_VALUE_RESET          0x00000000u /* GM_ID, PARENT_ID, PARENT_PORT */
#define BNT_ID_VALUE_MASK           0xFFFFFFFFu
#define BNT_PARENT_PORT             0x174u
#define BNT_PARENT_PORT_MASK        0x0000FFFFu
#define BNT_OFFSET(p)               (0x178u + 4u * (unsigned)(p)) /* signed ns */
#define BNT_OFFSET_RESET            0x00000000u
#define BNT_OFFSET_MASK             0xFFFFFFFFu
#define BNT_ADDEND_FRAC_NOW         0x184u
#define BNT_ADDEND_FRAC_NOW_RESET   0x9AAAAAABu
#define BNT_ADDEND_INT_NOW          0x188u
#define BNT_ADDEND_INT_NOW_RESET    2u
#define BNT_ADDEND_INT_NOW_MASK     0x0000000Fu

/* SUPERVISION AND NODE TABLE */
#define BNT_SUP_CTRL                0x190u
#define BNT_SUP_CTRL_RESET          0x00000000u
#define BNT_SUP_CTRL_MASK           0x00000001u
#define BNT_SUP_CTRL_SUP_EN         (1u << 0)
#define BNT_NODE_TICK               0x194u /* core cycles, 0 or at least 1,024 */
#define BNT_NODE_TICK_RESET         384000u
#define BNT_NODE_TICK_MASK          0x00FFFFFFu
#define BNT_LIFE_CHECK              0x198u /* ticks */
#define BNT_LIFE_CHECK_RESET        2000u
#define BNT_LIFE_CHECK_MASK         0x0000FFFFu
#define BNT_NODE_FORGET             0x19Cu /* ticks */
#define BNT_NODE_FORGET_RESET       60000u
#define BNT_NODE_FORGET_MASK        0x0000FFFFu
#define BNT_PATH_FORGET             0x1A0u /* ticks */
#define BNT_PATH_FORGET_RESET       6000u
#define BNT_PATH_FORGET_MASK        0x0000FFFFu

#define BNT_NT_CTRL                 0x1A4u /* write 1 to start, reads 0 */
#define BNT_NT_CTRL_RESET           0x00000000u
#define BNT_NT_CTRL_MASK            0x00000003u
#define BNT_NT_CTRL_READ_INDEX      (1u << 0)
#define BNT_NT_CTRL_READ_MAC        (1u << 1)
#define BNT_NT_INDEX                0x1A8u
#define BNT_NT_INDEX_RESET          0x00000000u
#define BNT_NT_INDEX_MASK           0x000000FFu
#define BNT_NT_KEY_LO               0x1ACu /* octet 2 in [31:24] to octet 5 in [7:0] */
#define BNT_NT_KEY_LO_RESET         0x00000000u
#define BNT_NT_KEY_LO_MASK          0xFFFFFFFFu
#define BNT_NT_KEY_HI               0x1B0u /* octet 0 in [15:8], octet 1 in [7:0] */
#define BNT_NT_KEY_HI_RESET         0x00000000u
#define BNT_NT_KEY_HI_MASK          0x0000FFFFu

#define BNT_NT_STATUS               0x1B4u
#define BNT_NT_STATUS_RESET         0x00000001u
#define BNT_NT_STATUS_MASK          0x003FFF03u
#define BNT_NT_STATUS_BUSY          (1u << 0)
#define BNT_NT_STATUS_FOUND         (1u << 1)
#define BNT_NT_STATUS_INDEX_SHIFT   8u
#define BNT_NT_STATUS_INDEX_MASK    0x0000FF00u
#define BNT_NT_STATUS_NODE_TYPE_SHIFT 16u
#define BNT_NT_STATUS_NODE_TYPE_MASK  0x00030000u
#define BNT_NT_STATUS_A_ALIVE       (1u << 18)
#define BNT_NT_STATUS_B_ALIVE       (1u << 19)
#define BNT_NT_STATUS_A_SEEN        (1u << 20)
#define BNT_NT_STATUS_B_SEEN        (1u << 21)
#define BNT_NODE_TYPE_DANH          0u
#define BNT_NODE_TYPE_DANP          1u
#define BNT_NODE_TYPE_VDAN          2u
#define BNT_NODE_TYPE_REDBOX        3u
#define BNT_NT_MAC_LO               0x1B8u /* octet 2 in [31:24] to octet 5 in [7:0] */
#define BNT_NT_MAC_LO_MASK          0xFFFFFFFFu
#define BNT_NT_MAC_HI               0x1BCu /* octet 0 in [15:8], octet 1 in [7:0] */
#define BNT_NT_MAC_HI_MASK          0x0000FFFFu
#define BNT_NT_COUNT(p)             (0x1C0u + 4u * (unsigned)(p)) /* p = 0 A, 1 B */
#define BNT_NT_COUNT_A              0x1C0u
#define BNT_NT_COUNT_B              0x1C4u
#define BNT_NT_COUNT_MASK           0xFFFFFFFFu
#define BNT_NT_AGE(p)               (0x1C8u + 4u * (unsigned)(p)) /* p = 0 A, 1 B */
#define BNT_NT_AGE_A                0x1C8u
#define BNT_NT_AGE_B                0x1CCu
#define BNT_NT_AGE_MASK             0x0001FFFFu
#define BNT_NT_RESULT_RESET         0x00000000u
#define BNT_NODE_COUNT              0x1D0u
#define BNT_NODE_COUNT_RESET        0x00000000u
#define BNT_NODE_COUNT_MASK         0x000001FFu
#define BNT_PROXY_COUNT             0x1D4u
#define BNT_PROXY_COUNT_RESET       0x00000000u
#define BNT_PROXY_COUNT_MASK        0x0000007Fu

/* INTERRUPTS */
#define BNT_IRQ_STATUS              0x100u /* write 1 to clear */
#define BNT_IRQ_STATUS_RESET        0x00000000u
#define BNT_IRQ_ENABLE              0x104u
#define BNT_IRQ_ENABLE_RESET        0x00000000u
#define BNT_IRQ_MASK                0x00FFFFFFu
#define BNT_IRQ_MODE_DONE           (1u << 0)
#define BNT_IRQ_LINK_A              (1u << 1)
#define BNT_IRQ_LINK_B              (1u << 2)
#define BNT_IRQ_ADM_DROP            (1u << 3)
#define BNT_IRQ_UNDERRUN            (1u << 4)
#define BNT_IRQ_TS_MISMATCH         (1u << 5)
#define BNT_IRQ_RX_ERROR            (1u << 6)
#define BNT_IRQ_FU_TIMEOUT          (1u << 7)
#define BNT_IRQ_PDELAY_LOST         (1u << 8)
#define BNT_IRQ_PTP_DROP            (1u << 9)
#define BNT_IRQ_GM_CHANGE           (1u << 10)
#define BNT_IRQ_STATE_CHANGE        (1u << 11)
#define BNT_IRQ_ANNOUNCE_TIMEOUT    (1u << 12)
#define BNT_IRQ_HOLDOVER            (1u << 13)
#define BNT_IRQ_NODE_ADDED          (1u << 14)
#define BNT_IRQ_NODE_REMOVED        (1u << 15)
#define BNT_IRQ_PATH_LOST           (1u << 16)
#define BNT_IRQ_NODE_TABLE_FULL     (1u << 17)
#define BNT_IRQ_TAIL_DROP           (1u << 18)
#define BNT_IRQ_TX_BAD              (1u << 19)
#define BNT_IRQ_MODE_DROP           (1u << 20)
#define BNT_IRQ_SERVO_STEP          (1u << 21)
#define BNT_IRQ_WRONG_LAN           (1u << 22)
#define BNT_IRQ_LSDU_ERR            (1u << 23)

/* COUNTERS (32-bit, wrapping, reset 0) */
#define BNT_NUM_PORTS               3u
#define BNT_PORT_A                  0u
#define BNT_PORT_B                  1u
#define BNT_PORT_C                  2u
#define BNT_NUM_PORT_CNT            16u
#define BNT_PORT_CNT(p, k)          (0x200u + 0x40u * (unsigned)(p) + 4u * (unsigned)(k))
#define BNT_CNT_RX_GOOD             0u
#define BNT_CNT_RX_FCS_ERR          1u
#define BNT_CNT_RX_ERR              2u
#define BNT_CNT_RX_ALIGN_ERR        3u
#define BNT_CNT_RX_RUNT             4u
#define BNT_CNT_RX_OVERSIZE         5u
#define BNT_CNT_RX_TRUNC            6u
#define BNT_CNT_RX_TS_MISMATCH      7u
#define BNT_CNT_RX_LSDU_ERR         8u
#define BNT_CNT_RX_WRONG_LAN        9u
#define BNT_CNT_RX_OWN_DROP         10u
#define BNT_CNT_RX_ADM_DROP         11u
#define BNT_CNT_TX_FRAMES           12u
#define BNT_CNT_TX_UNDERRUN         13u
#define BNT_CNT_TX_TAIL_DROP        14u
#define BNT_CNT_TX_BAD              15u

#define BNT_NUM_GLOBAL_CNT          4u
#define BNT_GLOBAL_CNT(k)           (0x2C0u + 4u * (unsigned)(k))
#define BNT_CNT_DUP_FWD_DISCARD     0u
#define BNT_CNT_DUP_DELIV_DISCARD   1u
#define BNT_CNT_MODE_DROP           2u
#define BNT_CNT_UNTAGGED_RX         3u

#define BNT_NUM_PTP_CNT             27u
#define BNT_PTP_CNT(k)              (0x2D0u + 4u * (unsigned)(k))
#define BNT_CNT_SYNC_HELD           0u
#define BNT_CNT_FU_MATCHED          1u
#define BNT_CNT_FU_TIMEOUT          2u
#define BNT_CNT_FU_UNMATCHED        3u
#define BNT_CNT_CTX_FULL            4u
#define BNT_CNT_HELD_FULL           5u
#define BNT_CNT_REPORT_CANCEL       6u
#define BNT_CNT_GEN_FRAMES          7u
#define BNT_CNT_PDELAY_REQ(p)       (8u + 5u * (unsigned)(p))
#define BNT_CNT_PDELAY_SAMPLE(p)    (9u + 5u * (unsigned)(p))
#define BNT_CNT_PDELAY_LOST(p)      (10u + 5u * (unsigned)(p))
#define BNT_CNT_PDELAY_RESP(p)      (11u + 5u * (unsigned)(p))
#define BNT_CNT_PDELAY_DROP(p)      (12u + 5u * (unsigned)(p))
#define BNT_CNT_SYNC_SENT           18u
#define BNT_CNT_ANNOUNCE_SENT       19u
#define BNT_CNT_ANNOUNCE_TIMEOUT    20u
#define BNT_CNT_STATE_CHANGE        21u
#define BNT_CNT_GM_CHANGE           22u
#define BNT_CNT_SERVO_SAMPLE        23u
#define BNT_CNT_SERVO_STEP          24u
#define BNT_CNT_SERVO_SLEW          25u
#define BNT_CNT_HOLDOVER            26u

#define BNT_NUM_LRE_CNT             4u
#define BNT_LRE_CNT(p, k)           (0x340u + 0x20u * (unsigned)(p) + 4u * (unsigned)(k))
#define BNT_CNT_LRE_ERRORS          0u
#define BNT_CNT_LRE_UNIQUE          1u
#define BNT_CNT_LRE_DUPLICATE       2u
#define BNT_CNT_LRE_MULTI           3u

#define BNT_NUM_NODE_CNT            7u
#define BNT_NODE_CNT(k)             (0x3A0u + 4u * (unsigned)(k))
#define BNT_CNT_SUP_SENT            0u
#define BNT_CNT_SUP_RX              1u
#define BNT_CNT_NODE_ADDED          2u
#define BNT_CNT_NODE_REMOVED        3u
#define BNT_CNT_NODE_TABLE_FULL     4u
#define BNT_CNT_PATH_LOST(p)        (5u + (unsigned)(p)) /* p = 0 A, 1 B */
#define BNT_CNT_A_PATH_LOST         5u
#define BNT_CNT_B_PATH_LOST         6u

#define BNT_CNT_RESET               0x00000000u

#endif /* BNT_NODE_REGS_H */

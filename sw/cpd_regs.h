#ifndef CPD_REGS_H
#define CPD_REGS_H

#include <stdint.h>

/* identification and scratch */
#define CPD_ID                     0x0000u
#define CPD_ID_VALUE               0x43504441u
#define CPD_BUILD                  0x0004u
#define CPD_BUILD_N(v)             ((v) & 0xFFu)
#define CPD_BUILD_E1S(v)           (((v) >> 16) & 0x3FFu)
#define CPD_SCRATCH                0x0008u

/* commit */
#define CPD_COMMIT                 0x0010u
#define CPD_COMMIT_GO              (1u << 0)
#define CPD_COMMIT_PENDING         (1u << 0)
#define CPD_COMMIT_FLIP_PENDING    (1u << 1)
#define CPD_COMMIT_BUSY(v)         (((v) >> 8) & 0x3Fu)
#define CPD_COMMIT_COUNT           0x0014u

/* indirect table access */
#define CPD_TBL_CTRL               0x0020u
#define CPD_TBL_CTRL_TABLE(t)      ((uint32_t)(t) & 0x1Fu)
#define CPD_TBL_CTRL_WRITE         (1u << 8)
#define CPD_TBL_CTRL_GO            (1u << 16)
#define CPD_TBL_CTRL_BUSY          (1u << 17)
#define CPD_TBL_CTRL_ERROR         (1u << 18)
#define CPD_TBL_CTRL_DONE          (1u << 19)
#define CPD_TBL_INDEX              0x0024u
#define CPD_TBL_WDATA              0x0028u
#define CPD_TBL_RDATA              0x002Cu

#define CPD_TBL_VC12_XC            0u
#define CPD_TBL_SNCP_CMD           1u
#define CPD_TBL_J2_TX              2u
#define CPD_TBL_J2_EXP             3u
#define CPD_TBL_LO_STS_A           4u
#define CPD_TBL_LO_STS_B           5u
#define CPD_TBL_J1_TX              6u
#define CPD_TBL_J1_EXP             7u
#define CPD_TBL_J1_RX              8u
#define CPD_TBL_GROUP              9u
#define CPD_TBL_DESYNC             10u
#define CPD_TBL_MAPPER             11u
#define CPD_TBL_COUNTERS           12u
#define CPD_TBL_HO_STS             13u
/* TBL_HO_STS word: status bits in the reverse order of HO_STS */
#define CPD_TBL_HO_STS_AIS         (1u << 7)
#define CPD_TBL_HO_STS_LOP         (1u << 6)
#define CPD_TBL_HO_STS_TIM         (1u << 5)
#define CPD_TBL_HO_STS_UNEQ        (1u << 4)
#define CPD_TBL_HO_STS_PLM         (1u << 3)
#define CPD_TBL_HO_STS_RDI         (1u << 2)
#define CPD_TBL_HO_STS_LOM         (1u << 1)
#define CPD_TBL_HO_STS_CONCAT      (1u << 0)
#define CPD_TBL_HO_STS_C2(v)       (((v) >> 8) & 0xFFu)
#define CPD_TBL_HO_STS_H4_ERR(v)   (((v) >> 16) & 0xFFFFu)
#define CPD_TBL_TUG3               14u
#define CPD_TBL_VC3_STS            15u
#define CPD_TBL_VC3_J1_TX          16u
#define CPD_TBL_VC3_J1_EXP         17u
#define CPD_TBL_VC3_J1_RX          18u
#define CPD_TBL_J2_EXP_LANE_B      (1u << 15)
#define CPD_TBL_LANE_B             (1u << 15)
#define CPD_J1_RX_INDEX(l, s, b)   ((((uint32_t)(l) & 0x1u) << 10) | (((uint32_t)(s) & 0xFu) << 6) | ((uint32_t)(b) & 0x3Fu))
#define CPD_J1_RX_BYTE(v)          ((v) & 0xFFu)
#define CPD_J1_RX_ACCEPTED         (1u << 8)
#define CPD_J1_RX_LEN64            (1u << 9)

/* group and TUG-3 tables, g = group, t = 3 x slot + k */
#define CPD_GROUP_INDEX(g)         ((uint32_t)(g) & 0x3Fu)
#define CPD_GROUP_MODE(v)          ((uint32_t)(v) & 0x3u)
#define CPD_GROUP_ADD(a)           (((uint32_t)(a) & 0xFFu) << 8)
#define CPD_GROUP_DROP_A(a)        (((uint32_t)(a) & 0xFFu) << 16)
#define CPD_GROUP_DROP_B(a)        (((uint32_t)(a) & 0xFFu) << 24)
#define CPD_GROUP_ADDR(slot, k)    ((1u << 7) | (((uint32_t)(slot) & 0xFu) << 2) | ((uint32_t)(k) & 0x3u))
#define CPD_GROUP_ADDR_ENABLE      (1u << 7)
#define CPD_TRIB_E1                0u
#define CPD_TRIB_E3                1u
#define CPD_TRIB_DS3               2u
#define CPD_TUG3_NUM(slot, k)      (3u * (uint32_t)(slot) + ((uint32_t)(k) & 0x3u))
#define CPD_TUG3_INDEX(t)          ((uint32_t)(t) & 0x3Fu)
#define CPD_TUG3_ADD_TU3           (1u << 0)
#define CPD_TUG3_A_TU3             (1u << 1)
#define CPD_TUG3_B_TU3             (1u << 2)

/* VC-3 status and traces, lane = 0 copy A or 1 copy B */
#define CPD_VC3_STS_INDEX(lane, t, w) ((((uint32_t)(lane) & 0x1u) << 15) | (2u * ((uint32_t)(t) & 0x3Fu)) | ((uint32_t)(w) & 0x1u))
#define CPD_VC3_STS_AIS            (1u << 0)
#define CPD_VC3_STS_LOP            (1u << 1)
#define CPD_VC3_STS_UNEQ           (1u << 2)
#define CPD_VC3_STS_TIM            (1u << 3)
#define CPD_VC3_STS_PLM            (1u << 4)
#define CPD_VC3_STS_B3_EXC         (1u << 5)
#define CPD_VC3_STS_B3_DEG         (1u << 6)
#define CPD_VC3_STS_RDI            (1u << 7)
#define CPD_VC3_STS_C2(v)          (((v) >> 8) & 0xFFu)
#define CPD_VC3_STS_MSP_HIT        (1u << 16)
#define CPD_VC3_STS_STATE(v)       (((v) >> 18) & 0x3u)
#define CPD_VC3_STS_STATE_NORM     0u
#define CPD_VC3_STS_STATE_AIS      1u
#define CPD_VC3_STS_STATE_LOP      2u
#define CPD_VC3_STS_PTR(v)         (((v) >> 20) & 0x3FFu)
#define CPD_VC3_STS_B3_COUNT(v)    ((v) & 0xFFFFu)
#define CPD_VC3_STS_REI_COUNT(v)   (((v) >> 16) & 0xFFFFu)
#define CPD_VC3_J1_TX_INDEX(g, b)  ((64u * ((uint32_t)(g) & 0x3Fu)) | ((uint32_t)(b) & 0x3Fu))
#define CPD_VC3_J1_INDEX(lane, t, b) ((((uint32_t)(lane) & 0x1u) << 15) | (64u * ((uint32_t)(t) & 0x3Fu)) | ((uint32_t)(b) & 0x3Fu))
#define CPD_VC3_J1_RX_BYTE(v)      ((v) & 0xFFu)
#define CPD_VC3_J1_RX_ACCEPTED     (1u << 8)
#define CPD_VC3_J1_RX_LEN64        (1u << 9)

/* transmit dcc, p = 0 west or 1 east, k = 0 dccr or 1 dccm */
#define CPD_DCC_TX_DATA(p, k)      (0x0040u + 16u * (p) + 8u * (k))
#define CPD_DCC_TX_LEVEL(p, k)     (0x0044u + 16u * (p) + 8u * (k))
#define CPD_DCC_TX_DEPTH           32u
#define CPD_DCC_IDLE               0x7Eu

/* configuration, shadow copy; the active copy reads at the same offset plus CPD_CFG_ACTIVE */
#define CPD_CFG_ACTIVE             0x0400u

#define CPD_FRAMER                 0x0100u
#define CPD_FRAMER_OOF_BAD(v)      ((uint32_t)(v) & 0xFu)
#define CPD_FRAMER_IF_GOOD(v)      (((uint32_t)(v) & 0xFu) << 4)
#define CPD_FRAMER_LOF_SET(v)      (((uint32_t)(v) & 0xFFu) << 8)
#define CPD_FRAMER_LOF_CLR(v)      (((uint32_t)(v) & 0xFFu) << 16)
#define CPD_FRAMER_LOS_BITS(v)     (((uint32_t)(v) & 0xFFu) << 24)

#define CPD_RXSOH_B2               0x0104u
#define CPD_RXSOH_B2_EXC_THR(v)    ((uint32_t)(v) & 0x3FFu)
#define CPD_RXSOH_B2_DEG_THR(v)    (((uint32_t)(v) & 0x3FFu) << 16)
#define CPD_RXSOH_CTRL             0x0108u
#define CPD_RXSOH_B2_WINDOW(v)     ((uint32_t)(v) & 0xFu)
#define CPD_RXSOH_J0_TIM_EN        (1u << 8)

#define CPD_J0_EXP(line, w)        (0x0110u + 16u * (line) + 4u * (w))

#define CPD_TX_CTRL(p)             (0x0140u + 64u * (p))
#define CPD_TX_FORCE_MS_AIS        (1u << 0)
#define CPD_TX_FORCE_MS_RDI        (1u << 1)
#define CPD_TX_AUTO_MS_RDI         (1u << 2)
#define CPD_TX_B1_INV              (1u << 3)
#define CPD_TX_B2_INV              (1u << 4)
#define CPD_TX_S1(v)               (((uint32_t)(v) & 0xFu) << 8)
#define CPD_TX_K(p)                (0x0144u + 64u * (p))
#define CPD_TX_K1(v)               ((uint32_t)(v) & 0xFFu)
#define CPD_TX_K2(v)               (((uint32_t)(v) & 0xFFu) << 8)
#define CPD_TX_OW(p)               (0x0148u + 64u * (p))
#define CPD_TX_E1(v)               ((uint32_t)(v) & 0xFFu)
#define CPD_TX_F1(v)               (((uint32_t)(v) & 0xFFu) << 8)
#define CPD_TX_E2(v)               (((uint32_t)(v) & 0xFFu) << 16)
#define CPD_TX_J0(p, w)            (0x0150u + 64u * (p) + 4u * (w))

#define CPD_HO_CTRL                0x01C0u
#define CPD_HO_C2_TX(v)            ((uint32_t)(v) & 0xFFu)
#define CPD_HO_C2_EXP(v)           (((uint32_t)(v) & 0xFFu) << 8)
#define CPD_HO_TIM_EN              (1u << 16)
#define CPD_HO_AIS_ON_TIM          (1u << 17)
#define CPD_HO_AIS_ON_UNEQ         (1u << 18)
#define CPD_HO_J1_LEN64            (1u << 19)
#define CPD_HO_B3_INV              0x01C4u

#define CPD_MSP                    0x01D0u
#define CPD_MSP_ENABLE             (1u << 0)
#define CPD_MSP_WORK_EAST          (1u << 1)
#define CPD_MSP_REVERTIVE          (1u << 2)
#define CPD_MSP_CMD(v)             (((uint32_t)(v) & 0x7u) << 4)
#define CPD_MSP_CMD_CLEAR          0u
#define CPD_MSP_CMD_LOCKOUT        1u
#define CPD_MSP_CMD_FORCED_P       2u
#define CPD_MSP_CMD_FORCED_W       3u
#define CPD_MSP_CMD_MANUAL_P       4u
#define CPD_MSP_CMD_MANUAL_W       5u
#define CPD_MSP_WTR                0x01E4u
#define CPD_MSP_WTR_FRAMES(v)      ((uint32_t)(v) & 0xFFFFFFu)

#define CPD_LO                     0x01D4u
#define CPD_LO_V5_LABEL_EXP(v)     ((uint32_t)(v) & 0x7u)
#define CPD_LO_TIM_EN              (1u << 4)
#define CPD_LO_AIS_ON_TIM          (1u << 5)
#define CPD_LO_AIS_ON_UNEQ         (1u << 6)
#define CPD_LO_EXC_THR(v)          (((uint32_t)(v) & 0xFFu) << 8)
#define CPD_LO_DEG_THR(v)          (((uint32_t)(v) & 0xFFu) << 16)

#define CPD_SNCP                   0x01D8u
#define CPD_SNCP_REVERTIVE         (1u << 8)
#define CPD_SNCP_SD_ENABLE         (1u << 9)
#define CPD_SNCP_TIM_SF            (1u << 10)
#define CPD_SNCP_HOLDOFF           0x01E8u
#define CPD_SNCP_HOLDOFF_FRAMES(v) ((uint32_t)(v) & 0xFFFFFu)
#define CPD_SNCP_WTR               0x01ECu
#define CPD_SNCP_WTR_FRAMES(v)     ((uint32_t)(v) & 0xFFFFFFu)

#define CPD_DESYNC                 0x01DCu
#define CPD_DESYNC_LEAK_RATE(v)    ((uint32_t)(v) & 0x7u)
#define CPD_DESYNC_ACQ_FRAMES(v)   (((uint32_t)(v) & 0xFFu) << 8)
#define CPD_DESYNC_KP_SHIFT(v)     (((uint32_t)(v) & 0xFu) << 16)
#define CPD_DESYNC_KI_SHIFT(v)     (((uint32_t)(v) & 0xFu) << 20)
#define CPD_DESYNC_ACQ_KP_SHIFT(v) (((uint32_t)(v) & 0xFu) << 24)
#define CPD_DESYNC_ACQ_KI_SHIFT(v) (((uint32_t)(v) & 0xFu) << 28)

#define CPD_MAPPER                 0x01E0u
#define CPD_MAPPER_LOSS_VISITS(v)  ((uint32_t)(v) & 0xFFu)

#define CPD_LO_J2_SEL              0x01F0u
#define CPD_LO_J2_SEL_M(v)         ((uint32_t)(v) & 0x3u)
#define CPD_LO_J2_SEL_L(v)         (((uint32_t)(v) & 0x7u) << 2)
#define CPD_LO_J2_SEL_K(v)         (((uint32_t)(v) & 0x3u) << 5)
#define CPD_LO_J2_SEL_SLOT(v)      (((uint32_t)(v) & 0xFu) << 8)
#define CPD_LO_J2_SEL_LANE_B       (1u << 16)

#define CPD_VC3                    0x01F4u
#define CPD_VC3_J1_LEN64           (1u << 0)

#define CPD_XC_TX(s)               (0x0200u + 4u * (s))
#define CPD_XC_A(s)                (0x0240u + 4u * (s))
#define CPD_XC_B(s)                (0x0280u + 4u * (s))
#define CPD_XC_SRC(v)              ((uint32_t)(v) & 0x7u)
#define CPD_XC_SLOT(v)             (((uint32_t)(v) & 0xFu) << 8)
#define CPD_XC_SRC_UNEQ            0u
#define CPD_XC_SRC_WEST            1u
#define CPD_XC_SRC_EAST            2u
#define CPD_XC_SRC_ADD             3u
#define CPD_XC_SRC_MSP             4u

/* alarm tree */
#define CPD_IRQ_SUMMARY            0x0800u
#define CPD_IRQ_ENABLE             0x0804u
#define CPD_IRQ_LINE_W             (1u << 0)
#define CPD_IRQ_LINE_E             (1u << 1)
#define CPD_IRQ_HO_W               (1u << 2)
#define CPD_IRQ_HO_E               (1u << 3)
#define CPD_IRQ_GLOBAL             (1u << 4)

#define CPD_LINE_STS(l)            (0x0810u + 16u * (l))
#define CPD_LINE_EVT(l)            (0x0814u + 16u * (l))
#define CPD_LINE_MASK(l)           (0x0818u + 16u * (l))
#define CPD_LINE_LOS               (1u << 0)
#define CPD_LINE_OOF               (1u << 1)
#define CPD_LINE_LOF               (1u << 2)
#define CPD_LINE_MS_AIS            (1u << 3)
#define CPD_LINE_MS_RDI            (1u << 4)
#define CPD_LINE_B2_EXC            (1u << 5)
#define CPD_LINE_B2_DEG            (1u << 6)
#define CPD_LINE_J0_TIM            (1u << 7)
#define CPD_LINE_RX_RESET          (1u << 8)
#define CPD_LINE_CLK_DEAD          (1u << 9)
#define CPD_LINE_K_CHANGE          (1u << 16)
#define CPD_LINE_S1_CHANGE         (1u << 17)
#define CPD_LINE_J0_CHANGE         (1u << 18)
#define CPD_LINE_DCCR_OVF          (1u << 19)
#define CPD_LINE_DCCM_OVF          (1u << 20)
#define CPD_LINE_OW_CHANGE         (1u << 21)

#define CPD_GLOBAL_STS             0x0830u
#define CPD_GLOBAL_EVT             0x0834u
#define CPD_GLOBAL_MASK            0x0838u
#define CPD_GLOBAL_MSP_EAST        (1u << 0)
#define CPD_GLOBAL_MSP_SWITCH      (1u << 8)
#define CPD_GLOBAL_SNCP_SWITCH     (1u << 9)
#define CPD_GLOBAL_TRIB_SEQ_ERR    (1u << 10)
#define CPD_GLOBAL_LO_CHANGE_A     (1u << 11)
#define CPD_GLOBAL_LO_CHANGE_B     (1u << 12)
#define CPD_GLOBAL_DESYNC_SLIP     (1u << 13)
#define CPD_GLOBAL_MAPPER_SLIP     (1u << 14)
#define CPD_GLOBAL_COMMIT_DONE     (1u << 15)
#define CPD_GLOBAL_J2_CHANGE       (1u << 16)
#define CPD_GLOBAL_VC3_CHANGE_A    (1u << 17)
#define CPD_GLOBAL_VC3_CHANGE_B    (1u << 18)

#define CPD_HO_SUMMARY             0x0840u
#define CPD_HO_MASK(l)             (0x0844u + 4u * (l))
#define CPD_HO_STS(l, s)           (0x0900u + 64u * (l) + 4u * (s))
#define CPD_HO_EVT(l, s)           (0x0980u + 64u * (l) + 4u * (s))
#define CPD_HO_AIS                 (1u << 0)
#define CPD_HO_LOP                 (1u << 1)
#define CPD_HO_TIM                 (1u << 2)
#define CPD_HO_UNEQ                (1u << 3)
#define CPD_HO_PLM                 (1u << 4)
#define CPD_HO_RDI                 (1u << 5)
#define CPD_HO_LOM                 (1u << 6)
#define CPD_HO_CONCAT              (1u << 7)
#define CPD_HO_SLIP                (1u << 8)

/* receive section status, l = 0 west or 1 east; read word 0 of a trace first */
#define CPD_RX_K(l)                (0x0A00u + 64u * (l))
#define CPD_RX_K1(v)               ((v) & 0xFFu)
#define CPD_RX_K2(v)               (((v) >> 8) & 0xFFu)
#define CPD_RX_S1(l)               (0x0A04u + 64u * (l))
#define CPD_RX_OW(l)               (0x0A08u + 64u * (l))
#define CPD_RX_OW_E1(v)            ((v) & 0xFFu)
#define CPD_RX_OW_F1(v)            (((v) >> 8) & 0xFFu)
#define CPD_RX_OW_E2(v)            (((v) >> 16) & 0xFFu)
#define CPD_RX_J0(l, w)            (0x0A10u + 64u * (l) + 4u * (w))
#define CPD_J2_RX(w)               (0x0A80u + 4u * (w))
#define CPD_J2_RX_STS              0x0A90u
#define CPD_J2_RX_ACCEPTED         (1u << 0)

/* performance counters, read through CPD_TBL_COUNTERS */
#define CPD_CNT_STATUS             0x0C00u
#define CPD_CNT_INTERVALS(v)       ((v) & 0xFFFFu)
#define CPD_CNT_SNAP_VALID         (1u << 16)
#define CPD_CNT_UPDATING           (1u << 17)
#define CPD_CNT_BANK_SNAP          0u
#define CPD_CNT_BANK_CURRENT       1u
#define CPD_CNT_BANK_TOTAL         2u
#define CPD_CNT_INDEX(bank, num)   ((((uint32_t)(bank) & 0x3u) << 14) | ((uint32_t)(num) & 0x3FFFu))

/* counter numbers for a build with n slots per line */
#define CPD_CNT_PER_LINE(n)        (3u + 5u * (n))
#define CPD_CNT_B1(n, l)           (CPD_CNT_PER_LINE(n) * (l) + 0u)
#define CPD_CNT_B2(n, l)           (CPD_CNT_PER_LINE(n) * (l) + 1u)
#define CPD_CNT_M1(n, l)           (CPD_CNT_PER_LINE(n) * (l) + 2u)
#define CPD_CNT_PTR_INC(n, l, s)   (CPD_CNT_PER_LINE(n) * (l) + 3u + (s))
#define CPD_CNT_PTR_DEC(n, l, s)   (CPD_CNT_PER_LINE(n) * (l) + 3u + (n) + (s))
#define CPD_CNT_PTR_NDF(n, l, s)   (CPD_CNT_PER_LINE(n) * (l) + 3u + 2u * (n) + (s))
#define CPD_CNT_B3(n, l, s)        (CPD_CNT_PER_LINE(n) * (l) + 3u + 3u * (n) + (s))
#define CPD_CNT_G1_REI(n, l, s)    (CPD_CNT_PER_LINE(n) * (l) + 3u + 4u * (n) + (s))
#define CPD_CNT_HOPP_SLIP(n, l, s) (2u * CPD_CNT_PER_LINE(n) + (n) * (l) + (s))
#define CPD_CNT_EVT_BASE(n)        (2u * CPD_CNT_PER_LINE(n) + 2u * (n))
#define CPD_CNT_MSP_SWITCH(n)      (CPD_CNT_EVT_BASE(n) + 0u)
#define CPD_CNT_SNCP_SWITCH(n)     (CPD_CNT_EVT_BASE(n) + 1u)
#define CPD_CNT_TRIB_SEQ_ERR(n)    (CPD_CNT_EVT_BASE(n) + 2u)
#define CPD_CNT_DESYNC_SLIP(n)     (CPD_CNT_EVT_BASE(n) + 3u)
#define CPD_CNT_MAPPER_SLIP(n)     (CPD_CNT_EVT_BASE(n) + 4u)
#define CPD_CNT_DCC_OVF(n, l, k)   (CPD_CNT_EVT_BASE(n) + 5u + 2u * (l) + (k))
#define CPD_CNT_VC3_BASE(n, l)     (15u + 12u * (n) + 15u * (n) * (l))
#define CPD_CNT_VC3_B3(n, l, t)    (CPD_CNT_VC3_BASE(n, l) + (t))
#define CPD_CNT_VC3_REI(n, l, t)   (CPD_CNT_VC3_BASE(n, l) + 3u * (n) + (t))
#define CPD_CNT_TU3_INC(n, l, t)   (CPD_CNT_VC3_BASE(n, l) + 6u * (n) + (t))
#define CPD_CNT_TU3_DEC(n, l, t)   (CPD_CNT_VC3_BASE(n, l) + 9u * (n) + (t))
#define CPD_CNT_TU3_NDF(n, l, t)   (CPD_CNT_VC3_BASE(n, l) + 12u * (n) + (t))
#define CPD_CNT_COUNT(n)           (15u + 42u * (n))

#endif

#ifndef RK_SCD_REGS_H
#define RK_SCD_REGS_H

#include <stdint.h>

/* GLOBAL */
#define RK_SCD_REG_ID            0x000u
#define RK_SCD_REG_VERSION       0x004u
#define RK_SCD_REG_STATUS        0x008u
#define RK_SCD_REG_IRQ_STATUS    0x010u
#define RK_SCD_REG_IRQ_ENABLE    0x014u
#define RK_SCD_REG_BUDGET_X      0x018u
#define RK_SCD_REG_BUDGET_Z      0x01Cu
#define RK_SCD_REG_DEADLINE      0x020u
#define RK_SCD_REG_FRAME_CLEAR   0x024u
#define RK_SCD_REG_STATS_CLEAR   0x028u

/* WEIGHTS AND PATCHES */
#define RK_SCD_REG_WEIGHT_CMD    0x030u
#define RK_SCD_REG_PATCH_CFG(p)  (0x040u + 4u * (uint32_t)(p))
#define RK_SCD_REG_PATCH_ACTIVE(p) (0x050u + 4u * (uint32_t)(p))
#define RK_SCD_NUM_PATCHES       4u

/* LOGICAL READOUT */
#define RK_SCD_REG_LOGICAL_REQ   0x060u
#define RK_SCD_REG_LOGICAL_RESP  0x064u

/* FRAME READ */
#define RK_SCD_REG_FRAME_ADDR    0x070u
#define RK_SCD_REG_FRAME_DATA    0x074u

/* COUNTERS */
#define RK_SCD_REG_CNT_DEFECTS_X          0x100u
#define RK_SCD_REG_CNT_DEFECTS_Z          0x104u
#define RK_SCD_REG_CNT_ESCALATIONS_X      0x108u
#define RK_SCD_REG_CNT_ESCALATIONS_Z      0x10Cu
#define RK_SCD_REG_CNT_OVERRUNS           0x110u
#define RK_SCD_REG_CNT_FAILED_WINDOWS     0x114u
#define RK_SCD_REG_CNT_LOST_ROUNDS        0x118u
#define RK_SCD_REG_CNT_DROPPED_PACKETS    0x11Cu
#define RK_SCD_REG_CNT_RING_OVERFLOWS     0x120u
#define RK_SCD_REG_CNT_LATE_WINDOWS       0x124u
#define RK_SCD_REG_CNT_COMMITTED_WINDOWS  0x128u
#define RK_SCD_REG_CNT_ENGINE_CYCLES_X    0x12Cu
#define RK_SCD_REG_CNT_ENGINE_CYCLES_Z    0x130u
#define RK_SCD_REG_CNT_TOTAL_CYCLES       0x134u
#define RK_SCD_REG_CNT_OUTSIDE_BITS       0x138u
#define RK_SCD_NUM_COUNTERS               15u
#define RK_SCD_COUNTER_MAX                0xFFFFFFFFu

/* LATENCY HISTOGRAM */
#define RK_SCD_REG_HIST(b)       (0x180u + 4u * (uint32_t)(b))
#define RK_SCD_HIST_BINS         16u
#define RK_SCD_HIST_BIN_SHIFT    7u

/* IDENTIFICATION */
#define RK_SCD_ID_VALUE          0x524B5343u
#define RK_SCD_VERSION_VALUE     0x00010000u

/* STATUS */
#define RK_SCD_STATUS_READY          (1u << 0)
#define RK_SCD_STATUS_WEIGHT_ERROR   (1u << 8)

/* IRQ_STATUS AND IRQ_ENABLE */
#define RK_SCD_IRQ_DROPPED_PACKET    (1u << 0)
#define RK_SCD_IRQ_LOST_ROUNDS       (1u << 1)
#define RK_SCD_IRQ_RING_OVERFLOW     (1u << 2)
#define RK_SCD_IRQ_OVERRUN           (1u << 3)
#define RK_SCD_IRQ_FAILED_WINDOW     (1u << 4)
#define RK_SCD_IRQ_LATE_WINDOW       (1u << 5)
#define RK_SCD_IRQ_WEIGHT_ERROR      (1u << 6)
#define RK_SCD_IRQ_LOGICAL_DONE      (1u << 7)
#define RK_SCD_IRQ_ALL               0xFFu

/* BUDGET_X, BUDGET_Z AND DEADLINE */
#define RK_SCD_CYCLES_MASK           0xFFFFu
#define RK_SCD_BUDGET_RESET          200u
#define RK_SCD_DEADLINE_RESET        1440u

/* FRAME_CLEAR AND STATS_CLEAR */
#define RK_SCD_FRAME_CLEAR_PATCH(p)  (1u << (p))
#define RK_SCD_FRAME_CLEAR_MASK      0xFu
#define RK_SCD_STATS_CLEAR_ALL       (1u << 0)

/* WEIGHT_CMD */
#define RK_SCD_WCMD_WEIGHT_SHIFT     0u
#define RK_SCD_WCMD_WEIGHT_MASK      (0x7u << RK_SCD_WCMD_WEIGHT_SHIFT)
#define RK_SCD_WCMD_LOCATION_SHIFT   8u
#define RK_SCD_WCMD_LOCATION_MASK    (0xFFu << RK_SCD_WCMD_LOCATION_SHIFT)
#define RK_SCD_WCMD_TIME             (1u << 16)
#define RK_SCD_WCMD_TYPE_Z           (1u << 17)
#define RK_SCD_WCMD_PATCH_SHIFT      20u
#define RK_SCD_WCMD_PATCH_MASK       (0x3u << RK_SCD_WCMD_PATCH_SHIFT)
#define RK_SCD_WEIGHT_MIN            1u
#define RK_SCD_WEIGHT_MAX            7u
#define RK_SCD_WEIGHT_RESET          2u
#define RK_SCD_PENDING_ENTRIES       16u
#define RK_SCD_SPACE_LOCATION(r, c)  ((((uint32_t)(r)) << 4) | (uint32_t)(c))
#define RK_SCD_TIME_LOCATION(i, jj)  ((((uint32_t)(i)) << 3) | (uint32_t)(jj))

/* PATCH_CFG AND PATCH_ACTIVE */
#define RK_SCD_CFG_ENABLE            (1u << 0)
#define RK_SCD_CFG_SINGLE_ROUND      (1u << 1)
#define RK_SCD_CFG_PREDECODER        (1u << 2)
#define RK_SCD_CFG_DISTANCE_SHIFT    4u
#define RK_SCD_CFG_DISTANCE_MASK     (0xFu << RK_SCD_CFG_DISTANCE_SHIFT)
#define RK_SCD_CFG_RADIUS_SHIFT      8u
#define RK_SCD_CFG_RADIUS_MASK       (0xFu << RK_SCD_CFG_RADIUS_SHIFT)
#define RK_SCD_CFG_BASIS_SHIFT       12u
#define RK_SCD_CFG_BASIS_MASK        (0x3u << RK_SCD_CFG_BASIS_SHIFT)
#define RK_SCD_CFG_BASIS_NONE        (0x0u << RK_SCD_CFG_BASIS_SHIFT)
#define RK_SCD_CFG_BASIS_X           (0x1u << RK_SCD_CFG_BASIS_SHIFT)
#define RK_SCD_CFG_BASIS_Z           (0x2u << RK_SCD_CFG_BASIS_SHIFT)
#define RK_SCD_DISTANCE_MIN          3u
#define RK_SCD_DISTANCE_MAX          15u
#define RK_SCD_CFG_RESET             (RK_SCD_DISTANCE_MIN << RK_SCD_CFG_DISTANCE_SHIFT)

/* LOGICAL_REQ */
#define RK_SCD_LREQ_PATCH_SHIFT      0u
#define RK_SCD_LREQ_PATCH_MASK       (0x3u << RK_SCD_LREQ_PATCH_SHIFT)
#define RK_SCD_LREQ_BASIS_X          (1u << 2)
#define RK_SCD_LREQ_RAW              (1u << 3)
#define RK_SCD_LREQ_ROUND_SHIFT      16u
#define RK_SCD_LREQ_ROUND_MASK       (0xFFFFu << RK_SCD_LREQ_ROUND_SHIFT)

/* LOGICAL_RESP */
#define RK_SCD_LRESP_VALID           (1u << 0)
#define RK_SCD_LRESP_RESULT          (1u << 1)
#define RK_SCD_LRESP_INVALID         (1u << 2)
#define RK_SCD_LRESP_EXPIRED         (1u << 3)
#define RK_SCD_LRESP_BUSY            (1u << 4)

/* FRAME_ADDR, FRAME_DATA bit b is data qubit word * 32 + b */
#define RK_SCD_FADDR_PATCH_SHIFT     0u
#define RK_SCD_FADDR_PATCH_MASK      (0x3u << RK_SCD_FADDR_PATCH_SHIFT)
#define RK_SCD_FADDR_FRAME_Z         (1u << 2)
#define RK_SCD_FADDR_WORD_SHIFT      3u
#define RK_SCD_FADDR_WORD_MASK       (0x7u << RK_SCD_FADDR_WORD_SHIFT)
#define RK_SCD_FRAME_WORDS           8u

#endif

#ifndef TT_REGS_H
#define TT_REGS_H

#include <stdint.h>

/* Offsets are bytes from the block base. Every register is 32 bits wide. */

/* DIRECT REGISTERS */
#define TT_ID                       0x0000u
#define TT_BUILD                    0x0004u
#define TT_STATUS                   0x0008u
#define TT_COMMIT                   0x000Cu
#define TT_THRESH                   0x0010u
#define TT_FREE                     0x0014u
#define TT_CNT_CLEAR                0x0018u
#define TT_VERSION                  0x001Cu
#define TT_COMMIT_AT                0x0020u
#define TT_LAST_EVNUM               0x0024u

#define TT_ID_VALUE                 0x54545031u

#define TT_BUILD_LAYERS_SHIFT       0u
#define TT_BUILD_LAYERS_MASK        0x0000000Fu
#define TT_BUILD_SEGS_M1_SHIFT      8u
#define TT_BUILD_SEGS_M1_MASK       0x0000FF00u
#define TT_BUILD_EVENTS_SHIFT       16u
#define TT_BUILD_EVENTS_MASK        0x003F0000u
#define TT_BUILD_EDGE_SEGS_SHIFT    24u
#define TT_BUILD_EDGE_SEGS_MASK     0x0F000000u

/* A driver refuses a block whose major version differs from its own */
#define TT_VERSION_MAJOR_SHIFT      16u
#define TT_VERSION_MAJOR_MASK       0x00FF0000u
#define TT_VERSION_MINOR_SHIFT      8u
#define TT_VERSION_MINOR_MASK       0x0000FF00u
#define TT_VERSION_PATCH_SHIFT      0u
#define TT_VERSION_PATCH_MASK       0x000000FFu
#define TT_VERSION_MAJOR            1u
#define TT_VERSION_MINOR            1u
#define TT_VERSION_PATCH            0u
#define TT_VERSION_VALUE            0x00010100u

#define TT_STATUS_ACTIVE_BANK       0x00000001u
#define TT_STATUS_SHADOW_LOCKED     0x00000002u
#define TT_STATUS_COMMIT_PENDING    0x00000004u
#define TT_STATUS_BUSY              0x00000008u
#define TT_STATUS_SCHEDULED         0x00000010u
#define TT_STATUS_LATE_COMMIT       0x00000020u
#define TT_STATUS_CFG_ID_SHIFT      8u
#define TT_STATUS_CFG_ID_MASK       0x0000FF00u

#define TT_COMMIT_REQUEST           0x00000001u
#define TT_CNT_CLEAR_ALL            0x00000001u

/* A banked write fails with PSLVERR while a scheduled commit is pending */
#define TT_COMMIT_AT_EVNUM_MASK     0x00FFFFFFu
#define TT_LAST_EVNUM_MASK          0x00FFFFFFu
#define TT_LAST_EVNUM_VALID         0x80000000u

#define TT_THRESH_SLOT_SHIFT        0u
#define TT_THRESH_SLOT_MASK         0x0000003Fu
#define TT_THRESH_QUEUE_SHIFT       8u
#define TT_THRESH_QUEUE_MASK        0x00007F00u
#define TT_THRESH_RESET             0x00000101u

#define TT_FREE_SLOTS_SHIFT         0u
#define TT_FREE_SLOTS_MASK          0x0000003Fu
#define TT_FREE_QUEUE_SHIFT         8u
#define TT_FREE_QUEUE_MASK          0x00007F00u

/* EVENT COUNTERS */
#define TT_EVENT_COUNTER(n)         (0x0040u + 4u * (uint32_t)(n))

enum tt_event_counter {
  TT_CNT_PRETRIGGERS = 0,
  TT_CNT_NOT_PROCESSED = 1,
  TT_CNT_OVERFLOW = 2,
  TT_CNT_LOST_L1 = 3,
  TT_CNT_LOST_L2 = 4,
  TT_CNT_STRAY_L1 = 5,
  TT_CNT_STRAY_L2 = 6,
  TT_CNT_LATE = 7,
  TT_CNT_TRIGGERS = 8,
  TT_CNT_MERGER_DROP = 9,
  TT_CNT_READOUTS = 10,
  TT_CNT_QUEUE_FULL = 11,
  TT_CNT_CEDED = 12,
  TT_CNT_LATE_COMMITS = 13,
  TT_CNT_XCHG_ERROR = 14,
  TT_EVENT_COUNTERS = 15
};

/* LINK COUNTERS */
#define TT_LINK_COUNTER(link, n)    (0x0100u + 32u * (uint32_t)(link) + 4u * (uint32_t)(n))

enum tt_link_counter {
  TT_LINK_CNT_WORDS = 0,
  TT_LINK_CNT_PARITY = 1,
  TT_LINK_CNT_FRAMING = 2,
  TT_LINK_CNT_STRAY = 3,
  TT_LINK_CNT_CAPACITY = 4,
  TT_LINK_CNT_TIMEOUT = 5,
  TT_LINK_COUNTERS = 6
};

/* EXCHANGE COUNTERS (side 0 lower, 1 upper neighbour) */
#define TT_XCHG_COUNTER(side, n)    (0x0300u + 64u * (uint32_t)(side) + 4u * (uint32_t)(n))

enum tt_xchg_counter {
  TT_XCNT_RECEIVED = 0,
  TT_XCNT_PARITY = 1,
  TT_XCNT_FRAMING = 2,
  TT_XCNT_COUNT = 3,
  TT_XCNT_CAPACITY = 4,
  TT_XCNT_STALE = 5,
  TT_XCNT_NEWER = 6,
  TT_XCNT_UNAWAITED = 7,
  TT_XCNT_MISSING = 8,
  TT_XCNT_TIMEOUT = 9,
  TT_XCNT_SATURATED = 10,
  TT_XCNT_SENT = 11,
  TT_XCNT_LEFT_TRUNCATED = 12,
  TT_XCNT_LEFT_DEADLINE = 13,
  TT_XCNT_MISMATCH = 14,
  TT_XCHG_COUNTERS = 15
};

#define TT_SIDE_LOWER               0u
#define TT_SIDE_UPPER               1u

/* BANKED REGISTERS (read and written in the shadow bank) */
#define TT_CFG_ID                   0x1000u
#define TT_LINK_ENABLE              0x1004u
#define TT_TIMEOUT                  0x1008u
#define TT_EVENT_LIMIT              0x100Cu
#define TT_BUDGET                   0x1010u
#define TT_PROJ(layer)              (0x1040u + 4u * (uint32_t)(layer))
#define TT_WINDOW(layer)            (0x1080u + 4u * (uint32_t)(layer))
#define TT_COND(k)                  (0x1100u + 16u * (uint32_t)(k))
#define TT_COND_QPT(k)              (0x1104u + 16u * (uint32_t)(k))
#define TT_COND_PRESCALE(k)         (0x1108u + 16u * (uint32_t)(k))
#define TT_ZSEL(layer, padrow)      (0x1400u + 64u * (uint32_t)(layer) + 4u * (uint32_t)(padrow))
#define TT_XCHG_ENABLE              0x1014u
#define TT_XCHG_DEADLINE            0x1018u
#define TT_EDGE(layer)              (0x1060u + 4u * (uint32_t)(layer))
#define TT_XFORM_OFS(side, layer)   (0x1200u + 64u * (uint32_t)(side) + 8u * (uint32_t)(layer))
#define TT_XFORM_MUL(side, layer)   (0x1204u + 64u * (uint32_t)(side) + 8u * (uint32_t)(layer))

#define TT_CFG_ID_MASK              0x000000FFu
#define TT_LINK_ENABLE_MASK         0x0000FFFFu
#define TT_TIMEOUT_RESET            256u
#define TT_EVENT_LIMIT_RESET        4096u
#define TT_BUDGET_RESET             192u
#define TT_TIMER_MASK               0x0000FFFFu

#define TT_PROJ_YPROJ_SHIFT         0u
#define TT_PROJ_YPROJ_MASK          0x00000FFFu
#define TT_PROJ_ALPHA_SHIFT         16u
#define TT_PROJ_ALPHA_MASK          0x0FFF0000u

#define TT_WINDOW_DY_SHIFT          0u
#define TT_WINDOW_DY_MASK           0x00000FFFu
#define TT_WINDOW_DA_SHIFT          16u
#define TT_WINDOW_DA_MASK           0x0FFF0000u

#define TT_COND_ENABLE              0x80000000u
#define TT_COND_PAIR                0x40000000u
#define TT_COND_CHARGE_SHIFT        28u
#define TT_COND_CHARGE_MASK         0x30000000u
#define TT_COND_PID_THR_SHIFT       8u
#define TT_COND_PID_THR_MASK        0x0000FF00u
#define TT_COND_MIN_COUNT_SHIFT     0u
#define TT_COND_MIN_COUNT_MASK      0x000000FFu

#define TT_CHARGE_ANY               0u
#define TT_CHARGE_POSITIVE          1u
#define TT_CHARGE_NEGATIVE          2u

#define TT_COND_QPT_MASK            0x0000FFFFu
#define TT_COND_PRESCALE_MASK       0x0000FFFFu

#define TT_XCHG_IN_LOWER            0x00000001u
#define TT_XCHG_IN_UPPER            0x00000002u
#define TT_XCHG_OUT_LOWER           0x00000004u
#define TT_XCHG_OUT_UPPER           0x00000008u
#define TT_XCHG_DEADLINE_MASK       0x0000FFFFu
#define TT_XCHG_DEADLINE_RESET      1024u

/* Both edges signed, empty bands at reset */
#define TT_EDGE_LO_SHIFT            0u
#define TT_EDGE_LO_MASK             0x00003FFFu
#define TT_EDGE_HI_SHIFT            16u
#define TT_EDGE_HI_MASK             0x3FFF0000u
#define TT_EDGE_RESET               0x10003000u

#define TT_XFORM_A_SHIFT            0u
#define TT_XFORM_A_MASK             0x00003FFFu
#define TT_XFORM_C_SHIFT            16u
#define TT_XFORM_C_MASK             0x00FF0000u
#define TT_XFORM_B_SHIFT            0u
#define TT_XFORM_B_MASK             0x0000FFFFu
#define TT_XFORM_K_SHIFT            16u
#define TT_XFORM_K_MASK             0x000F0000u

/* Channel c of a ZSEL entry: member bit and 3-bit subchannel */
#define TT_ZSEL_MEMBER(c)           (0x8u << (4u * (uint32_t)(c)))
#define TT_ZSEL_SUB_SHIFT(c)        (4u * (uint32_t)(c))
#define TT_ZSEL_SUB_MASK(c)         (0x7u << (4u * (uint32_t)(c)))

/* TABLES (shadow bank over the table bus, with two more wait states than a register) */
#define TT_TILT(layer, padrow)      (0x4000u + 64u * (uint32_t)(layer) + 4u * (uint32_t)(padrow))
#define TT_FIT(mask, j)             (0x8000u + 128u * (uint32_t)(mask) + 4u * (uint32_t)(j))
#define TT_FIT_A(mask, layer)       TT_FIT((mask), (layer))
#define TT_FIT_B(mask, layer)       TT_FIT((mask), 8u + (uint32_t)(layer))
#define TT_FIT_K(mask)              TT_FIT((mask), 16u)
#define TT_FIT_C2(mask)             TT_FIT((mask), 17u)
#define TT_TABLE_MASK               0x0000FFFFu

/* LIMITS */
#define TT_MAX_LAYERS               8u
#define TT_MAX_LINKS                16u
#define TT_PADROWS                  16u
#define TT_CHANNELS                 3u
#define TT_CONDITIONS               8u

#endif

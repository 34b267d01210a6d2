/* ============================================================================
 * bdt_regs.h : register offsets and fields of the di/dt governor
 * ============================================================================ */

#ifndef BDT_REGS_H
#define BDT_REGS_H

/* ============================================================================
 * First page
 * ============================================================================ */

#define BDT_ID                      0x000u
#define BDT_CTRL                    0x004u
#define BDT_STATUS                  0x008u
#define BDT_COMMIT_RESULT           0x00Cu
#define BDT_IRQ_STATUS              0x010u
#define BDT_IRQ_ENABLE              0x014u
#define BDT_AGING                   0x018u
#define BDT_MONITOR                 0x01Cu
#define BDT_ACCESS_FLAG0            0x020u
#define BDT_ACCESS_FLAG1            0x024u
#define BDT_HINT_FLAG0              0x028u
#define BDT_HINT_FLAG1              0x02Cu
#define BDT_SENSOR_FAULT            0x030u
#define BDT_SENSOR_THRESHOLD        0x040u
#define BDT_SENSOR_RANGE            0x044u
#define BDT_SENSOR_RUN              0x048u
#define BDT_SENSOR_STUCK            0x04Cu
#define BDT_SENSOR_MISSING          0x050u
#define BDT_SENSOR_KIND(i)          (0x060u + 0x4u * (i))
#define BDT_SUB_COUNT               0x070u
#define BDT_EFFECTIVE(r)            (0x080u + 0x4u * (r))

/* Flag words: module m is bit (m % 32) of word (m / 32) */
#define BDT_ACCESS_FLAG(m)          (BDT_ACCESS_FLAG0 + 0x4u * ((m) / 32u))
#define BDT_HINT_FLAG(m)            (BDT_HINT_FLAG0 + 0x4u * ((m) / 32u))
#define BDT_MODULE_BIT(m)           (1u << ((m) % 32u))

/* ============================================================================
 * Domain shadow, module settings and telemetry
 * ============================================================================ */

#define BDT_DOMAIN_BASE(d)          (0x400u + 0x40u * (d))
#define BDT_ORDER0(d)               (BDT_DOMAIN_BASE(d) + 0x00u)
#define BDT_ORDER1(d)               (BDT_DOMAIN_BASE(d) + 0x04u)
#define BDT_ENTRY(d, i)             (BDT_DOMAIN_BASE(d) + 0x08u + 0x4u * (i))
#define BDT_BUDGET(d)               (BDT_DOMAIN_BASE(d) + 0x14u)
#define BDT_WINDOW(d)               (BDT_DOMAIN_BASE(d) + 0x18u)
#define BDT_FALLBACK_BUDGET(d)      (BDT_DOMAIN_BASE(d) + 0x1Cu)
#define BDT_FALLBACK_WINDOW(d)      (BDT_DOMAIN_BASE(d) + 0x20u)

#define BDT_MODULE_CFG(m)           (0x800u + 0x4u * (m))

#define BDT_TELEMETRY_BASE(d)       (0xA00u + 0x10u * (d))
#define BDT_DENIED(d)               (BDT_TELEMETRY_BASE(d) + 0x0u)
#define BDT_THROTTLE(d)             (BDT_TELEMETRY_BASE(d) + 0x4u)
#define BDT_RAMP_UP(d)              (BDT_TELEMETRY_BASE(d) + 0x8u)
#define BDT_RAMP_DOWN(d)            (BDT_TELEMETRY_BASE(d) + 0xCu)

/* ============================================================================
 * Fields
 * ============================================================================ */

/* ID */
#define BDT_ID_MAGIC_SHIFT          24u
#define BDT_ID_MAGIC_MASK           0xFF000000u
#define BDT_ID_MAGIC                0xBDu
#define BDT_ID_MAJOR_SHIFT          20u
#define BDT_ID_MAJOR_MASK           0x00F00000u
#define BDT_ID_MINOR_SHIFT          16u
#define BDT_ID_MINOR_MASK           0x000F0000u
#define BDT_VERSION_MAJOR           1u
#define BDT_VERSION_MINOR           0u
#define BDT_ID_DOMAINS_SHIFT        8u
#define BDT_ID_DOMAINS_MASK         0x0000FF00u
#define BDT_ID_DROOP                (1u << 2)
#define BDT_ID_PROGRESSIVE          (1u << 1)
#define BDT_ID_PREEMPT              (1u << 0)

/* CTRL */
#define BDT_CTRL_COMMIT             (1u << 0)
#define BDT_CTRL_CLEAR              (1u << 1)

/* STATUS */
#define BDT_STATUS_BUSY             (1u << 0)
#define BDT_STATUS_HOLD             (1u << 1)

/* COMMIT_RESULT */
#define BDT_RESULT_CODE_SHIFT       0u
#define BDT_RESULT_CODE_MASK        0x0000000Fu
#define BDT_RESULT_DOMAIN_SHIFT     4u
#define BDT_RESULT_DOMAIN_MASK      0x000000F0u
#define BDT_RESULT_ENTRY_SHIFT      8u
#define BDT_RESULT_ENTRY_MASK       0x00000F00u
#define BDT_RESULT_MODULE_SHIFT     16u
#define BDT_RESULT_MODULE_MASK      0x003F0000u

/* Commit result codes */
#define BDT_COMMIT_NONE             0u
#define BDT_COMMIT_DONE             1u
#define BDT_COMMIT_ORDER            2u
#define BDT_COMMIT_WEIGHT_NORMAL    3u
#define BDT_COMMIT_WEIGHT_FALLBACK  4u
#define BDT_COMMIT_NO_DOMAIN        5u
#define BDT_COMMIT_SUB_COUNT        6u
#define BDT_COMMIT_WEIGHT_IN_USE    7u

/* IRQ_STATUS and IRQ_ENABLE */
#define BDT_IRQ_DONE                (1u << 0)
#define BDT_IRQ_REJECTED            (1u << 1)
#define BDT_IRQ_HINT_STUCK          (1u << 2)
#define BDT_IRQ_ACCESS_FLAGGED      (1u << 3)
#define BDT_IRQ_SENSOR_FAULT        (1u << 4)
#define BDT_IRQ_ALL                 0x0000001Fu

/* AGING */
#define BDT_AGING_THRESHOLD_SHIFT   0u
#define BDT_AGING_THRESHOLD_MASK    0x000000FFu

/* MONITOR: the stuck limit counts ticks of BDT_STUCK_TICK_CYCLES cycles */
#define BDT_MONITOR_CHATTER_SHIFT   0u
#define BDT_MONITOR_CHATTER_MASK    0x0000000Fu
#define BDT_MONITOR_STUCK_SHIFT     16u
#define BDT_MONITOR_STUCK_MASK      0x00FF0000u
#define BDT_STUCK_TICK_CYCLES       4096u

/* SENSOR_THRESHOLD */
#define BDT_SENSOR_LIGHT_SHIFT      0u
#define BDT_SENSOR_LIGHT_MASK       0x000000FFu
#define BDT_SENSOR_HEAVY_SHIFT      8u
#define BDT_SENSOR_HEAVY_MASK       0x0000FF00u
#define BDT_SENSOR_HYST_SHIFT       16u
#define BDT_SENSOR_HYST_MASK        0x00FF0000u

/* SENSOR_RANGE */
#define BDT_SENSOR_LOW_SHIFT        0u
#define BDT_SENSOR_LOW_MASK         0x000000FFu
#define BDT_SENSOR_HIGH_SHIFT       8u
#define BDT_SENSOR_HIGH_MASK        0x0000FF00u

/* SENSOR_RUN */
#define BDT_SENSOR_PERSIST_SHIFT    0u
#define BDT_SENSOR_PERSIST_MASK     0x00000007u
#define BDT_SENSOR_RELEASE_SHIFT    8u
#define BDT_SENSOR_RELEASE_MASK     0x0000FF00u

/* SENSOR_STUCK and SENSOR_MISSING */
#define BDT_SENSOR_COUNT_SHIFT      0u
#define BDT_SENSOR_COUNT_MASK       0x00000FFFu

/* SENSOR_KIND: domain d is byte (d % 4) of word (d / 4) */
#define BDT_SENSOR_KIND_SHIFT(d)    (8u * ((d) % 4u))
#define BDT_FAULT_PARITY            (1u << 0)
#define BDT_FAULT_ABOVE             (1u << 1)
#define BDT_FAULT_BELOW             (1u << 2)
#define BDT_FAULT_STUCK             (1u << 3)
#define BDT_FAULT_MISSING           (1u << 4)

/* ORDER0 and ORDER1: position p is nibble (p % 8) of word (p / 8) */
#define BDT_ORDER_SHIFT(p)          (4u * ((p) % 8u))
#define BDT_ORDER_MASK(p)           (0xFu << BDT_ORDER_SHIFT(p))

/* ENTRY0 to ENTRY2: entry e is byte (e % 4) of word (e / 4) */
#define BDT_ENTRY_SHIFT(e)          (8u * ((e) % 4u))
#define BDT_ENTRY_ENABLE            (1u << 7)
#define BDT_ENTRY_WEIGHT_MASK       0x0000001Fu

/* BUDGET and FALLBACK_BUDGET */
#define BDT_BUDGET_UP_SHIFT         0u
#define BDT_BUDGET_UP_MASK          0x000000FFu
#define BDT_BUDGET_DOWN_SHIFT       8u
#define BDT_BUDGET_DOWN_MASK        0x0000FF00u

/* WINDOW and FALLBACK_WINDOW */
#define BDT_WINDOW_UP_SHIFT         0u
#define BDT_WINDOW_UP_MASK          0x000003FFu
#define BDT_WINDOW_DOWN_SHIFT       16u
#define BDT_WINDOW_DOWN_MASK        0x03FF0000u

/* MODULE_CFG */
#define BDT_MODULE_IDLE_SHIFT       0u
#define BDT_MODULE_IDLE_MASK        0x000003FFu
#define BDT_MODULE_RESIDENCY_SHIFT  10u
#define BDT_MODULE_RESIDENCY_MASK   0x0000FC00u
#define BDT_MODULE_SETTLE_SHIFT     16u
#define BDT_MODULE_SETTLE_MASK      0x003F0000u
#define BDT_MODULE_DEGLITCH_SHIFT   22u
#define BDT_MODULE_DEGLITCH_MASK    0x00C00000u

/* SUB_COUNT: progressive row r is nibble r */
#define BDT_SUB_COUNT_SHIFT(r)      (4u * (r))
#define BDT_SUB_COUNT_MASK(r)       (0xFu << BDT_SUB_COUNT_SHIFT(r))

/* EFFECTIVE: weight in the module's j-th domain, ascending domain number */
#define BDT_EFFECTIVE_WEIGHT_SHIFT(j) (5u * (j))
#define BDT_EFFECTIVE_WEIGHT_MASK(j)  (0x1Fu << BDT_EFFECTIVE_WEIGHT_SHIFT(j))
#define BDT_EFFECTIVE_COUNT_SHIFT   20u
#define BDT_EFFECTIVE_COUNT_MASK    0x00F00000u

/* RAMP_UP and RAMP_DOWN */
#define BDT_RAMP_MASK               0x0000FFFFu

#endif /* BDT_REGS_H */

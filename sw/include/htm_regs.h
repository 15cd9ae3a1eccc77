#ifndef HTM_REGS_H
#define HTM_REGS_H

#include <stdint.h>

/* Byte offsets from the base of the block, field masks and shifts, reset values.
 * Reset values that depend on the build take the parameter as an argument. */

#define HTM_ID_VALUE 0x48544D31u

/* GLOBAL REGISTERS */
#define HTM_ID                0x0000u
#define HTM_CONFIG            0x0004u
#define HTM_CTRL              0x0008u
#define HTM_STATUS            0x000Cu
#define HTM_COMMIT            0x0010u
#define HTM_ERR_STATUS        0x0014u
#define HTM_ERR_ENABLE        0x0018u
#define HTM_FREE_CELLS        0x001Cu
#define HTM_EPOCH_LO          0x0020u
#define HTM_EPOCH_HI          0x0024u
#define HTM_GUARD_NS          0x0028u
#define HTM_NUM_SLOTS         0x002Cu
#define HTM_TIME_PER_BYTE     0x0030u
#define HTM_WIRE_OVERHEAD     0x0034u
#define HTM_PRESELECT_NS      0x0038u
#define HTM_HANDBACK_NS       0x003Cu
#define HTM_SHARED_FLOOR      0x0040u
#define HTM_MIN_SHARED        0x0044u
#define HTM_LOSSY_FLOOR       0x0048u
#define HTM_EPOCH_LO_ACT      0x0060u
#define HTM_EPOCH_HI_ACT      0x0064u
#define HTM_GUARD_NS_ACT      0x0068u
#define HTM_NUM_SLOTS_ACT     0x006Cu
#define HTM_SHARED_FLOOR_ACT  0x0070u
#define HTM_MIN_SHARED_ACT    0x0074u

/* CONFIG */
#define HTM_CONFIG_NUM_PORTS_SHIFT     0u
#define HTM_CONFIG_NUM_PORTS_MASK      0x0000001Fu
#define HTM_CONFIG_NUM_DESTS_M1_SHIFT  8u
#define HTM_CONFIG_NUM_DESTS_M1_MASK   0x0000FF00u
#define HTM_CONFIG_LOG2_CELLS_SHIFT    16u
#define HTM_CONFIG_LOG2_CELLS_MASK     0x000F0000u
#define HTM_CONFIG_NUM_BANKS_SHIFT     20u
#define HTM_CONFIG_NUM_BANKS_MASK      0x03F00000u
#define HTM_CONFIG_VALUE(ports, dests, log2_cells, banks) \
  ((uint32_t)(ports) | ((uint32_t)((dests) - 1u) << 8) | ((uint32_t)(log2_cells) << 16) | ((uint32_t)(banks) << 20))

/* CTRL */
#define HTM_CTRL_COUNTER_CLEAR  0x00000001u

/* STATUS */
#define HTM_STATUS_RUNNING     0x00000001u
#define HTM_STATUS_SLOT_SHIFT  8u
#define HTM_STATUS_SLOT_MASK   0x00003F00u

/* COMMIT, also the pending bits when read */
#define HTM_COMMIT_SCHEDULE    0x00000001u
#define HTM_COMMIT_REMAP       0x00000002u
#define HTM_COMMIT_THRESHOLDS  0x00000004u

/* ERR_STATUS and ERR_ENABLE */
#define HTM_ERR_DUP_ROW      0x00000001u
#define HTM_ERR_THR_REFUSED  0x00000002u
#define HTM_ERR_HEADROOM     0x00000004u
#define HTM_ERR_APB          0x00000008u
#define HTM_ERR_ALL          0x0000000Fu

/* FIELD MASKS OF THE GLOBAL REGISTERS */
#define HTM_NUM_SLOTS_MASK      0x0000007Fu
#define HTM_TIME_PER_BYTE_MASK  0x00FFFFFFu
#define HTM_WIRE_OVERHEAD_MASK  0x000000FFu
#define HTM_PRESELECT_NS_MASK   0x0000FFFFu
#define HTM_HANDBACK_NS_MASK    0x0000FFFFu
#define HTM_SHARED_FLOOR_MASK   0x0000FFFFu
#define HTM_MIN_SHARED_MASK     0x0000FFFFu
#define HTM_LOSSY_FLOOR_MASK    0x0000FFFFu

/* RESET VALUES OF THE GLOBAL REGISTERS */
#define HTM_CTRL_RESET            0u
#define HTM_STATUS_RESET          0u
#define HTM_COMMIT_RESET          0u
#define HTM_ERR_STATUS_RESET      0u
#define HTM_ERR_ENABLE_RESET      0u
#define HTM_FREE_CELLS_RESET(cells) ((uint32_t)(cells))
#define HTM_EPOCH_LO_RESET        0u
#define HTM_EPOCH_HI_RESET        0u
#define HTM_GUARD_NS_RESET        100u
#define HTM_NUM_SLOTS_RESET       0u
#define HTM_TIME_PER_BYTE_RESET   5243u
#define HTM_WIRE_OVERHEAD_RESET   20u
#define HTM_PRESELECT_NS_RESET    256u
#define HTM_HANDBACK_NS_RESET     1024u
#define HTM_SHARED_FLOOR_RESET(cells) ((uint32_t)(cells) / 128u)
#define HTM_MIN_SHARED_RESET(cells)   ((uint32_t)(cells) / 32u)
#define HTM_LOSSY_FLOOR_RESET(cells, ports, banks) \
  (2u * (uint32_t)(ports) * HTM_HEADROOM_RESET(cells, ports) / (uint32_t)(banks))

/* PER-CLASS REGISTERS, class c from 0 to 7 */
#define HTM_NUM_CLASSES 8u
#define HTM_PRIO(c)            (0x0100u + 0x20u * (uint32_t)(c) + 0x00u)
#define HTM_WDRR_QUANTUM(c)    (0x0100u + 0x20u * (uint32_t)(c) + 0x04u)
#define HTM_STARVE_NS(c)       (0x0100u + 0x20u * (uint32_t)(c) + 0x08u)
#define HTM_PAUSE_QUANTA(c)    (0x0100u + 0x20u * (uint32_t)(c) + 0x0Cu)
#define HTM_LOSSLESS(c)        (0x0200u + 0x20u * (uint32_t)(c) + 0x10u)
#define HTM_XOFF_THR(c)        (0x0200u + 0x20u * (uint32_t)(c) + 0x14u)
#define HTM_XON_THR(c)         (0x0200u + 0x20u * (uint32_t)(c) + 0x18u)
#define HTM_ALPHA_HEADROOM(c)  (0x0200u + 0x20u * (uint32_t)(c) + 0x1Cu)
#define HTM_LOSSLESS_ACT(c)       (0x0300u + 0x20u * (uint32_t)(c) + 0x10u)
#define HTM_XOFF_THR_ACT(c)       (0x0300u + 0x20u * (uint32_t)(c) + 0x14u)
#define HTM_XON_THR_ACT(c)        (0x0300u + 0x20u * (uint32_t)(c) + 0x18u)
#define HTM_ALPHA_HEADROOM_ACT(c) (0x0300u + 0x20u * (uint32_t)(c) + 0x1Cu)

#define HTM_PRIO_MASK          0x00000007u
#define HTM_WDRR_QUANTUM_MASK  0x0000FFFFu
#define HTM_PAUSE_QUANTA_MASK  0x0000FFFFu
#define HTM_LOSSLESS_MASK      0x00000001u
#define HTM_XOFF_THR_MASK      0x0000FFFFu
#define HTM_XON_THR_MASK       0x0000FFFFu
#define HTM_ALPHA_SHIFT        0u
#define HTM_ALPHA_MASK         0x0000000Fu
#define HTM_HEADROOM_SHIFT     16u
#define HTM_HEADROOM_MASK      0xFFFF0000u

#define HTM_PRIO_RESET(c)          ((uint32_t)(c))
#define HTM_WDRR_QUANTUM_RESET     9216u
#define HTM_STARVE_NS_RESET        0u
#define HTM_PAUSE_QUANTA_RESET     0xFFFFu
#define HTM_LOSSLESS_RESET(c)      (((c) == 3u || (c) == 4u) ? 1u : 0u)
#define HTM_XOFF_THR_RESET(cells)  ((uint32_t)(cells) / 32u)
#define HTM_XON_THR_RESET(cells)   ((uint32_t)(cells) / 32u * 3u / 4u)
#define HTM_ALPHA_RESET            4u
#define HTM_HEADROOM_CAP           480u
#define HTM_HEADROOM_RESET(cells, ports) \
  (((uint32_t)(cells) / (4u * (uint32_t)(ports)) < HTM_HEADROOM_CAP) ? \
   (uint32_t)(cells) / (4u * (uint32_t)(ports)) : HTM_HEADROOM_CAP)
#define HTM_ALPHA_HEADROOM_RESET(cells, ports) \
  ((HTM_HEADROOM_RESET(cells, ports) << HTM_HEADROOM_SHIFT) | HTM_ALPHA_RESET)

/* REMAP TABLE, destination d below NUM_DESTS */
#define HTM_REMAP(d)      (0x0800u + 4u * (uint32_t)(d))
#define HTM_REMAP_ACT(d)  (0x0A00u + 4u * (uint32_t)(d))
#define HTM_REMAP_ROW_MASK(row_bits) ((1u << (row_bits)) - 1u)
#define HTM_REMAP_RESET(d) ((uint32_t)(d))

/* SCHEDULE TABLE, slot s from 0 to 63, uplink u below NUM_PORTS */
#define HTM_NUM_SLOTS_MAX 64u
#define HTM_SLOT_DURATION_NS(s)      (0x4000u + 0x80u * (uint32_t)(s))
#define HTM_SLOT_ENTRY(s, u)         (0x4000u + 0x80u * (uint32_t)(s) + 0x04u + 4u * (uint32_t)(u))
#define HTM_SLOT_DURATION_NS_ACT(s)  (0x6000u + 0x80u * (uint32_t)(s))
#define HTM_SLOT_ENTRY_ACT(s, u)     (0x6000u + 0x80u * (uint32_t)(s) + 0x04u + 4u * (uint32_t)(u))
#define HTM_SLOT_ENTRY_VALID         0x80000000u
#define HTM_SLOT_ENTRY_DEST_MASK(dest_bits) ((1u << (dest_bits)) - 1u)
#define HTM_SLOT_RESET               0u

/* COMMIT TIMING */
#define HTM_HB_MARGIN_NS      32u  /* the commit lead is the largest of 64 ns, PRESELECT_NS and HANDBACK_NS + this */
#define HTM_SCHED_COPY_CYCLES 80u  /* longest wait of a shadow access or COMMIT write after a schedule commit */

/* INGRESS PORT COUNTERS, port p below NUM_PORTS */
#define HTM_PORT_COUNTERS(p)    (0x1000u + 0x40u * (uint32_t)(p))
#define HTM_RX_FRAMES(p)        (HTM_PORT_COUNTERS(p) + 0x00u)
#define HTM_RX_BYTES_LO(p)      (HTM_PORT_COUNTERS(p) + 0x04u)
#define HTM_RX_BYTES_HI(p)      (HTM_PORT_COUNTERS(p) + 0x08u)
#define HTM_DROP_ERROR(p)       (HTM_PORT_COUNTERS(p) + 0x0Cu)
#define HTM_DROP_RUNT(p)        (HTM_PORT_COUNTERS(p) + 0x10u)
#define HTM_DROP_OVERSIZE(p)    (HTM_PORT_COUNTERS(p) + 0x14u)
#define HTM_DROP_DEST(p)        (HTM_PORT_COUNTERS(p) + 0x18u)
#define HTM_DROP_LOSSY_SOP(p)   (HTM_PORT_COUNTERS(p) + 0x1Cu)
#define HTM_DROP_LOSSY_MID(p)   (HTM_PORT_COUNTERS(p) + 0x20u)
#define HTM_DROP_HEADROOM(p)    (HTM_PORT_COUNTERS(p) + 0x24u)
#define HTM_DROP_NOBUF(p)       (HTM_PORT_COUNTERS(p) + 0x28u)
#define HTM_XOFF_EVENTS(p)      (HTM_PORT_COUNTERS(p) + 0x2Cu)

/* OUTPUT COUNTERS, uplink o below NUM_PORTS, packet path at o = NUM_PORTS */
#define HTM_OUT_COUNTERS(o)     (0x1800u + 0x20u * (uint32_t)(o))
#define HTM_TX_FRAMES(o)        (HTM_OUT_COUNTERS(o) + 0x00u)
#define HTM_TX_BYTES_LO(o)      (HTM_OUT_COUNTERS(o) + 0x04u)
#define HTM_TX_BYTES_HI(o)      (HTM_OUT_COUNTERS(o) + 0x08u)
#define HTM_TRUNCATED(o)        (HTM_OUT_COUNTERS(o) + 0x0Cu)
#define HTM_REWOUND(o)          (HTM_OUT_COUNTERS(o) + 0x10u)

/* GLOBAL COUNTERS */
#define HTM_COMMITS  0x1C00u
#define HTM_DUP_ROW  0x1C04u
#define HTM_STARVED  0x1C08u

#define HTM_COUNTER_RESET 0u

#endif /* HTM_REGS_H */

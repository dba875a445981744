/* ============================================================================
 * tg_regs.h : Tanager-WCOJ registers and memory formats
 * ============================================================================ */

#ifndef TG_REGS_H
#define TG_REGS_H

/* ============================================================================
 * Global registers
 * ============================================================================ */
#define TG_ID                     0x000u
#define TG_VERSION                0x004u
#define TG_BUILD0                 0x008u
#define TG_BUILD1                 0x00Cu
#define TG_CTRL                   0x010u
#define TG_STATUS                 0x014u
#define TG_IRQ_STATUS             0x018u
#define TG_IRQ_ENABLE             0x01Cu
#define TG_DESC_BASE_LO           0x020u
#define TG_DESC_BASE_HI           0x024u
#define TG_DESC_SIZE              0x028u
#define TG_DESC_PROD              0x02Cu
#define TG_DESC_CONS              0x030u
#define TG_CMPL_BASE_LO           0x040u
#define TG_CMPL_BASE_HI           0x044u
#define TG_CMPL_SIZE              0x048u
#define TG_CMPL_PROD              0x04Cu
#define TG_CMPL_CONS              0x050u

#define TG_ID_VALUE               0x54475743u
#define TG_VERSION_VALUE          0x00010000u

/* BUILD0 and BUILD1 */
#define TG_BUILD0_LANES_MASK      0x000000FFu
#define TG_BUILD0_LANES_SHIFT     0
#define TG_BUILD0_CTX_MASK        0x0000FF00u
#define TG_BUILD0_CTX_SHIFT       8
#define TG_BUILD0_BLOCK_IDS_MASK  0x00FF0000u
#define TG_BUILD0_BLOCK_IDS_SHIFT 16
#define TG_BUILD0_LEVELS_MASK     0xFF000000u
#define TG_BUILD0_LEVELS_SHIFT    24
#define TG_BUILD1_CACHE_KIB_MASK  0x0000FFFFu
#define TG_BUILD1_CACHE_KIB_SHIFT 0
#define TG_BUILD1_QUERIES_MASK    0x000F0000u
#define TG_BUILD1_QUERIES_SHIFT   16
#define TG_BUILD1_ATOMS_MASK      0x00F00000u
#define TG_BUILD1_ATOMS_SHIFT     20
#define TG_BUILD1_RELATIONS_MASK  0xFF000000u
#define TG_BUILD1_RELATIONS_SHIFT 24

/* CTRL */
#define TG_CTRL_ENABLE            0x00000001u
#define TG_CTRL_INVALIDATE        0x00000002u

/* STATUS */
#define TG_STATUS_BUSY            0x00000001u
#define TG_STATUS_FATAL           0x00000002u
#define TG_STATUS_INVALIDATING    0x00000004u
#define TG_STATUS_SLOT_BUSY_MASK  0x000000F0u
#define TG_STATUS_SLOT_BUSY_SHIFT 4

/* IRQ_STATUS and IRQ_ENABLE */
#define TG_IRQ_COMPLETION         0x00000001u
#define TG_IRQ_FATAL              0x00000002u

/* Ring registers */
#define TG_BASE_LO_MASK           0xFFFFFFC0u
#define TG_BASE_HI_MASK           0x0000FFFFu
#define TG_SIZE_MASK              0x0000001Fu
#define TG_RING_LOG2_MAX          16

/* ============================================================================
 * Lane and query slot registers
 * ============================================================================ */
#define TG_LANE_BUSY_LO(l)        (0x100u + 8u * (l))
#define TG_LANE_BUSY_HI(l)        (0x104u + 8u * (l))

#define TG_SLOTS                  4
#define TG_SLOT_BASE(q)           (0x200u + 0x40u * (q))
#define TG_Q_STATE(q)             (TG_SLOT_BASE(q) + 0x00u)
#define TG_Q_ABORT(q)             (TG_SLOT_BASE(q) + 0x04u)
#define TG_OUT_PROD(q)            (TG_SLOT_BASE(q) + 0x08u)
#define TG_OUT_CONS(q)            (TG_SLOT_BASE(q) + 0x0Cu)
#define TG_CYCLES_LO(q)           (TG_SLOT_BASE(q) + 0x10u)
#define TG_CYCLES_HI(q)           (TG_SLOT_BASE(q) + 0x14u)
#define TG_READS_LO(q)            (TG_SLOT_BASE(q) + 0x18u)
#define TG_READS_HI(q)            (TG_SLOT_BASE(q) + 0x1Cu)
#define TG_COUNT_LO(q)            (TG_SLOT_BASE(q) + 0x20u)
#define TG_COUNT_HI(q)            (TG_SLOT_BASE(q) + 0x24u)

/* Q_STATE */
#define TG_Q_STATE_STATE_MASK     0x00000007u
#define TG_Q_STATE_STATE_SHIFT    0
#define TG_Q_STATE_STATUS_MASK    0x000000F0u
#define TG_Q_STATE_STATUS_SHIFT   4
#define TG_Q_STATE_TAG_MASK       0xFFFF0000u
#define TG_Q_STATE_TAG_SHIFT      16

/* Q_ABORT */
#define TG_Q_ABORT_ABORT          0x00000001u

/* Slot states */
#define TG_SLOT_FREE              0
#define TG_SLOT_LOAD              1
#define TG_SLOT_RUN               2
#define TG_SLOT_DRAIN             3
#define TG_SLOT_FLUSH             4
#define TG_SLOT_RECORD            5

/* ============================================================================
 * Status and descriptor fault codes
 * ============================================================================ */
#define TG_ST_OK                  0
#define TG_ST_LIMIT               1
#define TG_ST_ABORTED             2
#define TG_ST_MEM_ERROR           3
#define TG_ST_WRITE_ERROR         4
#define TG_ST_LIST_ORDER          5
#define TG_ST_BOUNDS              6
#define TG_ST_DESC_FAULT          7

#define TG_FAULT_NONE             0
#define TG_FAULT_OPCODE           1
#define TG_FAULT_FORM             2
#define TG_FAULT_NVARS            3
#define TG_FAULT_NREL             4
#define TG_FAULT_PLAN             5
#define TG_FAULT_ATOM_REL         6
#define TG_FAULT_ATOM_SRC         7
#define TG_FAULT_ATOM_COUNT       8
#define TG_FAULT_RING             9
#define TG_FAULT_LIMIT            10
#define TG_FAULT_ALIGN            11
#define TG_FAULT_RANGE            12
#define TG_FAULT_READ             13
#define TG_FAULT_MASK             14
#define TG_FAULT_OPENS            15
#define TG_FAULT_FORMAT           16

/* ============================================================================
 * Descriptor, 64 bytes, little-endian
 * ============================================================================ */
#define TG_DESC_BYTES             64
#define TG_DESC_OPCODE            0x00 /* 1 byte */
#define TG_DESC_FORM              0x01 /* 1 byte */
#define TG_DESC_FLAGS             0x02 /* 1 byte */
#define TG_DESC_NVARS             0x03 /* 1 byte */
#define TG_DESC_NREL              0x04 /* 1 byte */
#define TG_DESC_PLAN_LINES        0x05 /* 1 byte */
#define TG_DESC_TAG               0x06 /* 2 bytes */
#define TG_DESC_LIMIT             0x08 /* 8 bytes */
#define TG_DESC_ROOT_LO           0x10 /* 8 bytes */
#define TG_DESC_ROOT_HI           0x18 /* 8 bytes */
#define TG_DESC_PLAN_ADDR         0x20 /* 8 bytes */
#define TG_DESC_OUT_BASE          0x28 /* 8 bytes */
#define TG_DESC_OUT_LOG2          0x30 /* 1 byte */

#define TG_OPCODE_JOIN            0x01
#define TG_FORM_TUPLES            0
#define TG_FORM_COUNT             1
#define TG_FORM_GROUPED           2
#define TG_FLAG_ORDERED           0x01
#define TG_FLAG_ROOT_RANGE        0x02
#define TG_OUT_LOG2_MAX           24
#define TG_PLAN_LINES(nvars)      (4 + ((nvars) + 1) / 2)

/* ============================================================================
 * Plan records, 32 bytes each
 * ============================================================================ */
#define TG_PLAN_REL(r)            (32 * (r))
#define TG_PLAN_VAR(v)            (256 + 32 * (v))

#define TG_REL_OFF_BASE           0x00 /* 8 bytes */
#define TG_REL_NBR_BASE           0x08 /* 8 bytes */
#define TG_REL_N                  0x10 /* 8 bytes */
#define TG_REL_E                  0x18 /* 5 bytes */
#define TG_REL_FORMAT             0x1D /* 1 byte */

#define TG_VAR_NATOMS             0x00 /* 1 byte */
#define TG_VAR_GT_MASK            0x01 /* 1 byte */
#define TG_VAR_LT_MASK            0x02 /* 1 byte */
#define TG_VAR_NE_MASK            0x03 /* 1 byte */
#define TG_VAR_ATOM(i)            (0x04 + (i)) /* 1 byte each */
#define TG_VAR_FLAGS              0x08 /* 1 byte */
#define TG_VAR_LABEL_BASE         0x10 /* 8 bytes */
#define TG_VAR_LABEL_N            0x18 /* 8 bytes */

#define TG_ATOM_REL_MASK          0x07
#define TG_ATOM_REL_SHIFT         0
#define TG_ATOM_SRC_MASK          0x70
#define TG_ATOM_SRC_SHIFT         4
#define TG_ATOM(rel, src)         ((((src) & 7) << 4) | ((rel) & 7))
#define TG_VAR_FLAG_LABEL         0x01

#define TG_FORMAT_PLAIN           0
#define TG_FORMAT_PACKED          1
#define TG_PACKED_E_LIMIT         (1ull << 34)

/* ============================================================================
 * Packed line, 512 bits, bit i in bit (i mod 8) of byte i/8
 * ============================================================================ */
#define TG_PACK_HEADER_BITS       43
#define TG_PACK_BLOCKS_MAX        4
#define TG_PACK_BLOCK_IDS         16
#define TG_PACK_WIDTH_MAX         32
#define TG_PACK_BLOCKS_MASK       0x7u /* header bits 2:0 */
#define TG_PACK_COUNT_LSB(j)      (3 + 10 * (j)) /* IDs less one, 4 bits */
#define TG_PACK_WIDTH_LSB(j)      (7 + 10 * (j)) /* delta width, 6 bits */

/* ============================================================================
 * Completion record, 64 bytes
 * ============================================================================ */
#define TG_CMPL_BYTES             64
#define TG_CMPL_TAG               0x00 /* 2 bytes */
#define TG_CMPL_SLOT              0x02 /* 1 byte */
#define TG_CMPL_STATUS            0x03 /* 1 byte */
#define TG_CMPL_FAULT             0x04 /* 1 byte */
#define TG_CMPL_COUNT             0x08 /* 8 bytes */
#define TG_CMPL_CYCLES            0x10 /* 8 bytes */
#define TG_CMPL_READS             0x18 /* 8 bytes */
#define TG_CMPL_ERR_ADDR          0x20 /* 8 bytes */
#define TG_CMPL_DESC_INDEX        0x28 /* 4 bytes */
#define TG_CMPL_OUT_LINES         0x2C /* 4 bytes */
#define TG_CMPL_SLOT_NONE         0xFF

/* ============================================================================
 * Group record of the grouped count form, 16 bytes
 * ============================================================================ */
#define TG_GROUP_BYTES            16
#define TG_GROUP_KEY              0x00 /* 4 bytes */
#define TG_GROUP_COUNT            0x08 /* 8 bytes */

#endif /* TG_REGS_H */

/* ==========================================================================
 * zf_regs.h
 * Zapalerin-FEC register map for software
 * ========================================================================== */

#ifndef ZF_REGS_H
#define ZF_REGS_H

/* ==========================================================================
 * Offsets
 * ========================================================================== */

#define ZF_ID                   0x000u
#define ZF_CTRL                 0x004u
#define ZF_LOF_TIME             0x008u
#define ZF_STATUS               0x00Cu
#define ZF_IRQ_STATUS           0x010u
#define ZF_IRQ_ENABLE           0x014u
#define ZF_SNAPSHOT             0x018u
#define ZF_INT_ERROR            0x01Cu
#define ZF_COUNTER(index)       (0x100u + 4u * (unsigned)(index))

#define ZF_ID_VALUE             0x5A460100u
#define ZF_ID_BLOCK_SHIFT       16u
#define ZF_ID_MAJOR_SHIFT       8u
#define ZF_ID_MINOR_SHIFT       0u

/* ==========================================================================
 * CTRL
 * ========================================================================== */

#define ZF_CTRL_DECODE_EN       (1u << 0)
#define ZF_CTRL_ITERATIONS_SHIFT 1u
#define ZF_CTRL_ITERATIONS_MASK (7u << ZF_CTRL_ITERATIONS_SHIFT)
#define ZF_CTRL_DESCRAMBLE_EN   (1u << 4)
#define ZF_CTRL_SCRAMBLE_EN     (1u << 5)
#define ZF_CTRL_TX_FEC_EN       (1u << 6)
#define ZF_CTRL_RESET           0x0000007Du

/* ==========================================================================
 * STATUS
 * ========================================================================== */

#define ZF_STATUS_IN_FRAME      (1u << 0)
#define ZF_STATUS_OOF           (1u << 1)
#define ZF_STATUS_LOF           (1u << 2)
#define ZF_STATUS_MFAS_LOCK     (1u << 3)
#define ZF_STATUS_TX_LOCKED     (1u << 4)

/* ==========================================================================
 * Interrupt causes, IRQ_STATUS and IRQ_ENABLE
 * ========================================================================== */

#define ZF_IRQ_OOF              (1u << 0)
#define ZF_IRQ_LOF              (1u << 1)
#define ZF_IRQ_RELOCK           (1u << 2)
#define ZF_IRQ_TX_SOF_ERR       (1u << 3)
#define ZF_IRQ_UNCORRECTABLE    (1u << 4)
#define ZF_IRQ_SATURATED        (1u << 5)
#define ZF_IRQ_INTERNAL_ERROR   (1u << 6)

/* ==========================================================================
 * Internal error causes, INT_ERROR
 * ========================================================================== */

#define ZF_INT_ERROR_STORE_FULL (1u << 0)
#define ZF_INT_ERROR_GROUP_FULL (1u << 1)
#define ZF_INT_ERROR_QUEUE_FULL (1u << 2)
#define ZF_INT_ERROR_FLIP_LATE  (1u << 3)

/* ==========================================================================
 * Counter indices
 * ========================================================================== */

#define ZF_CNT_CORR_ONES        0u
#define ZF_CNT_CORR_ZEROS       1u
#define ZF_CNT_UNCORR_INNER     2u
#define ZF_CNT_UNCORR_OUTER     3u
#define ZF_CNT_CORR_ITER(iter)  (3u + (unsigned)(iter))   /* iterations 1..6 */
#define ZF_CNT_CHIEN_DEFER      10u
#define ZF_CNT_FLIP_DEFER       11u
#define ZF_CNT_BLK_DECODED      12u
#define ZF_CNT_BLK_UNDECODED    13u
#define ZF_CNT_BLK_CUT          14u
#define ZF_CNT_BLK_CLEAN        15u
#define ZF_CNT_NUM              16u

#endif

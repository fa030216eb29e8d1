/* Babaco-NVMe register map */

#ifndef BNV_REGS_H
#define BNV_REGS_H

#include <stdint.h>

/* Field helpers */
#define BNV_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define BNV_FIELD_PREP(name, val) ((((uint32_t)(val)) << name##_SHIFT) & name##_MASK)

/* ------------------------------------------------------------------------ */
/* BAR0, seen by the host                                                   */
/* ------------------------------------------------------------------------ */

#define BNV_BAR0_CAP   0x0000u /* 64-bit */
#define BNV_BAR0_VS    0x0008u
#define BNV_BAR0_INTMS 0x000Cu
#define BNV_BAR0_INTMC 0x0010u
#define BNV_BAR0_CC    0x0014u
#define BNV_BAR0_CSTS  0x001Cu
#define BNV_BAR0_AQA   0x0024u
#define BNV_BAR0_ASQ   0x0028u /* 64-bit */
#define BNV_BAR0_ACQ   0x0030u /* 64-bit */

/* CAP */
#define BNV_CAP_MQES_SHIFT   0
#define BNV_CAP_MQES_MASK    0x000000000000FFFFull
#define BNV_CAP_CQR_SHIFT    16
#define BNV_CAP_CQR_MASK     0x0000000000010000ull
#define BNV_CAP_AMS_SHIFT    17
#define BNV_CAP_AMS_MASK     0x0000000000060000ull
#define BNV_CAP_AMS_WRR      0x0000000000020000ull
#define BNV_CAP_TO_SHIFT     24
#define BNV_CAP_TO_MASK      0x00000000FF000000ull
#define BNV_CAP_DSTRD_SHIFT  32
#define BNV_CAP_DSTRD_MASK   0x0000000F00000000ull
#define BNV_CAP_NSSRS_SHIFT  36
#define BNV_CAP_NSSRS_MASK   0x0000001000000000ull
#define BNV_CAP_CSS_SHIFT    37
#define BNV_CAP_CSS_MASK     0x00001FE000000000ull
#define BNV_CAP_CSS_NVM      0x0000002000000000ull
#define BNV_CAP_MPSMIN_SHIFT 48
#define BNV_CAP_MPSMIN_MASK  0x000F000000000000ull
#define BNV_CAP_MPSMAX_SHIFT 52
#define BNV_CAP_MPSMAX_MASK  0x00F0000000000000ull

/* VS */
#define BNV_VS_VALUE 0x00020000u

/* CC */
#define BNV_CC_EN_SHIFT     0
#define BNV_CC_EN_MASK      0x00000001u
#define BNV_CC_CSS_SHIFT    4
#define BNV_CC_CSS_MASK     0x00000070u
#define BNV_CC_MPS_SHIFT    7
#define BNV_CC_MPS_MASK     0x00000780u
#define BNV_CC_AMS_SHIFT    11
#define BNV_CC_AMS_MASK     0x00003800u
#define BNV_CC_AMS_RR       0u
#define BNV_CC_AMS_WRR      1u
#define BNV_CC_SHN_SHIFT    14
#define BNV_CC_SHN_MASK     0x0000C000u
#define BNV_CC_SHN_NORMAL   1u
#define BNV_CC_SHN_ABRUPT   2u
#define BNV_CC_IOSQES_SHIFT 16
#define BNV_CC_IOSQES_MASK  0x000F0000u
#define BNV_CC_IOCQES_SHIFT 20
#define BNV_CC_IOCQES_MASK  0x00F00000u

/* CSTS */
#define BNV_CSTS_RDY_SHIFT  0
#define BNV_CSTS_RDY_MASK   0x00000001u
#define BNV_CSTS_CFS_SHIFT  1
#define BNV_CSTS_CFS_MASK   0x00000002u
#define BNV_CSTS_SHST_SHIFT 2
#define BNV_CSTS_SHST_MASK  0x0000000Cu
#define BNV_CSTS_SHST_NORMAL   0u
#define BNV_CSTS_SHST_OCCURRING 1u
#define BNV_CSTS_SHST_COMPLETE 2u

/* AQA */
#define BNV_AQA_ASQS_SHIFT 0
#define BNV_AQA_ASQS_MASK  0x00000FFFu
#define BNV_AQA_ACQS_SHIFT 16
#define BNV_AQA_ACQS_MASK  0x0FFF0000u

/* Doorbells, queue y = 0..128 */
#define BNV_BAR0_DB_BASE     0x1000u
#define BNV_BAR0_SQ_TAIL(y)  (BNV_BAR0_DB_BASE + (2u * (y)) * 4u)
#define BNV_BAR0_CQ_HEAD(y)  (BNV_BAR0_DB_BASE + (2u * (y) + 1u) * 4u)
#define BNV_DB_VALUE_MASK    0x0000FFFFu
#define BNV_NUM_QUEUES       129u

/* MSI-X table and PBA, vector v = 0..128 */
#define BNV_BAR0_MSIX_TABLE    0x2000u
#define BNV_BAR0_MSIX_ENTRY(v) (BNV_BAR0_MSIX_TABLE + 16u * (v))
#define BNV_BAR0_MSIX_PBA      0x3000u
#define BNV_MSIX_VECTORS       129u

/* ------------------------------------------------------------------------ */
/* Firmware port                                                            */
/* ------------------------------------------------------------------------ */

/* Register file */
#define BNV_FW_ID          0x0000u
#define BNV_FW_ID_VALUE    0x424E5631u
#define BNV_FW_CTRL        0x0004u
#define BNV_FW_STATUS      0x0008u
#define BNV_FW_IRQ_STATUS  0x000Cu
#define BNV_FW_IRQ_ENABLE  0x0010u

/* FW_CTRL */
#define BNV_FW_CTRL_SET_RDY 0x00000001u
#define BNV_FW_CTRL_CLR_RDY 0x00000002u

/* FW_STATUS */
#define BNV_FW_STATUS_CC_EN      0x00000001u
#define BNV_FW_STATUS_RDY        0x00000002u
#define BNV_FW_STATUS_STOPPING   0x00000004u
#define BNV_FW_STATUS_SHUTTING   0x00000008u
#define BNV_FW_STATUS_SHST_SHIFT 4
#define BNV_FW_STATUS_SHST_MASK  0x00000030u
#define BNV_FW_STATUS_CFS        0x00000040u

/* IRQ_STATUS and IRQ_ENABLE */
#define BNV_IRQ_ADMIN_SQE  0x00000001u
#define BNV_IRQ_EN_CHANGED 0x00000002u
#define BNV_IRQ_SHUTDOWN   0x00000004u
#define BNV_IRQ_EXCEPTION  0x00000008u

/* Admin mailbox */
#define BNV_FW_MBOX_SQ_COUNT   0x0020u
#define BNV_FW_MBOX_SQ_POP     0x0024u
#define BNV_FW_MBOX_SQ_DATA(d) (0x0040u + 4u * (d)) /* d = 0..15 */
#define BNV_FW_MBOX_CQ_DW0     0x0080u
#define BNV_FW_MBOX_CQ_DW1     0x0084u
#define BNV_FW_MBOX_CQ_DW3     0x0088u
#define BNV_FW_MBOX_CQ_PUSH    0x008Cu
#define BNV_FW_MBOX_CQ_SPACE   0x0090u
#define BNV_MBOX_DEPTH         4u

/* MBOX_CQ_DW3, CQE DW3 layout */
#define BNV_CQE_CID_SHIFT 0
#define BNV_CQE_CID_MASK  0x0000FFFFu
#define BNV_CQE_SC_SHIFT  17
#define BNV_CQE_SC_MASK   0x01FE0000u
#define BNV_CQE_SCT_SHIFT 25
#define BNV_CQE_SCT_MASK  0x0E000000u
#define BNV_CQE_M_SHIFT   30
#define BNV_CQE_M_MASK    0x40000000u
#define BNV_CQE_DNR_SHIFT 31
#define BNV_CQE_DNR_MASK  0x80000000u

/* Command table */
#define BNV_FW_MDTS 0x0100u

/* ABORT, a write starts a request unless ABORT_STATUS.BUSY is set */
#define BNV_FW_ABORT            0x0104u
#define BNV_ABORT_SQID_SHIFT    0
#define BNV_ABORT_SQID_MASK     0x000000FFu
#define BNV_ABORT_CID_SHIFT     16
#define BNV_ABORT_CID_MASK      0xFFFF0000u

/* ABORT_STATUS, DONE and NOT_ABORTED hold until the next request */
#define BNV_FW_ABORT_STATUS     0x0108u
#define BNV_ABORT_STATUS_BUSY        0x00000001u
#define BNV_ABORT_STATUS_DONE        0x00000002u
#define BNV_ABORT_STATUS_NOT_ABORTED 0x00000004u
#define BNV_ABORT_ANSWER_CYCLES 64u

/* Status codes of cancelled commands, SCT 0h and DNR clear */
#define BNV_SC_ABORT_REQUESTED  0x07u
#define BNV_SC_ABORT_SQ_DELETED 0x08u

/* Back-end scheduler */
#define BNV_FW_SLOT_RELEASE 0x0140u

/* Exception path */
#define BNV_FW_WD_TIMEOUT       0x0180u
#define BNV_FW_WD_TIMEOUT_RESET 0x01000000u
#define BNV_FW_ERRLOG_COUNT     0x0184u
#define BNV_FW_ERRLOG_W0        0x0188u
#define BNV_FW_ERRLOG_W1        0x018Cu
#define BNV_FW_ERRLOG_LBA_LO    0x0190u
#define BNV_FW_ERRLOG_LBA_HI    0x0194u
#define BNV_FW_ERRLOG_POP       0x0198u
#define BNV_FW_EVENT_STATUS     0x019Cu
#define BNV_FW_EVENT_ENABLE     0x01A0u
#define BNV_FW_EVENT_COUNT      0x01A4u

/* ERRLOG_COUNT */
#define BNV_ERRLOG_COUNT_SHIFT    0
#define BNV_ERRLOG_COUNT_MASK     0x0000001Fu
#define BNV_ERRLOG_OVERFLOW_SHIFT 31
#define BNV_ERRLOG_OVERFLOW_MASK  0x80000000u
#define BNV_ERRLOG_DEPTH          16u

/* ERRLOG_W0 */
#define BNV_ERRLOG_SQID_SHIFT  0
#define BNV_ERRLOG_SQID_MASK   0x000000FFu
#define BNV_ERRLOG_INDEX_SHIFT 8
#define BNV_ERRLOG_INDEX_MASK  0x0000FF00u
#define BNV_ERRLOG_CID_SHIFT   16
#define BNV_ERRLOG_CID_MASK    0xFFFF0000u

/* ERRLOG_W1 */
#define BNV_ERRLOG_SC_SHIFT   0
#define BNV_ERRLOG_SC_MASK    0x000000FFu
#define BNV_ERRLOG_SCT_SHIFT  8
#define BNV_ERRLOG_SCT_MASK   0x00000700u
#define BNV_ERRLOG_M_SHIFT    14
#define BNV_ERRLOG_M_MASK     0x00004000u
#define BNV_ERRLOG_DNR_SHIFT  15
#define BNV_ERRLOG_DNR_MASK   0x00008000u
#define BNV_ERRLOG_NS_SHIFT   16
#define BNV_ERRLOG_NS_MASK    0x001F0000u
#define BNV_ERRLOG_KIND_SHIFT 24
#define BNV_ERRLOG_KIND_MASK  0x03000000u

/* ERRLOG_W1.KIND */
#define BNV_ERRLOG_KIND_COMMAND 0u
#define BNV_ERRLOG_KIND_DATA    1u
#define BNV_ERRLOG_KIND_CQE     2u
#define BNV_ERRLOG_KIND_MSIX    3u

/* EVENT_STATUS and EVENT_ENABLE */
#define BNV_EVT_BE_TIMEOUT     0x00000001u
#define BNV_EVT_DRAM_ERR       0x00000002u
#define BNV_EVT_HOST_FETCH_ERR 0x00000004u
#define BNV_EVT_HOST_WR_ERR    0x00000008u
#define BNV_EVT_STALE_DRAM_RSP 0x00000010u
#define BNV_EVT_STALE_HOST_RSP 0x00000020u
#define BNV_EVT_STALE_BE_DATA  0x00000040u
#define BNV_EVT_STALE_BE_RSP   0x00000080u
#define BNV_EVT_INV_CQ_DB      0x00000100u
#define BNV_EVT_INV_SQ_DB      0x00000200u
#define BNV_EVT_ALL            0x000003FFu

/* Completion engine */
#define BNV_FW_COAL              0x01C0u
#define BNV_COAL_THR_SHIFT       0
#define BNV_COAL_THR_MASK        0x000000FFu
#define BNV_COAL_TIME_SHIFT      8
#define BNV_COAL_TIME_MASK       0x0000FF00u
#define BNV_FW_COAL_DISABLE(v)   (0x01C4u + 4u * ((v) / 32u))
#define BNV_COAL_DISABLE_BIT(v)  (1u << ((v) % 32u))

/* Allocation tracker */
#define BNV_FW_BITMAP_BASE_LO    0x0200u
#define BNV_FW_BITMAP_BASE_HI    0x0204u
#define BNV_FW_DMRL              0x0208u
#define BNV_DMRL_MASK            0x000000FFu
#define BNV_FW_DMRSL             0x020Cu
#define BNV_FW_DMSL_LO           0x0210u
#define BNV_FW_DMSL_HI           0x0214u
#define BNV_FW_DSM_CTRL          0x0218u
#define BNV_DSM_CTRL_SUPPORT_VARIANTS 0x00000001u
#define BNV_FW_TRK_CTRL          0x021Cu
#define BNV_TRK_CTRL_RELOAD      0x00000001u
#define BNV_TRK_CTRL_FLUSH       0x00000002u
#define BNV_FW_TRK_STATUS        0x0220u
#define BNV_TRK_STATUS_RELOAD_BUSY    0x00000001u
#define BNV_TRK_STATUS_FLUSH_BUSY     0x00000002u
#define BNV_TRK_STATUS_FATAL          0x00000004u
#define BNV_TRK_STATUS_RELOAD_REFUSED 0x00000008u
#define BNV_TRK_STATUS_ENTRIES_SHIFT  8
#define BNV_TRK_STATUS_ENTRIES_MASK   0x0001FF00u
#define BNV_FW_FMT_SLBA_LO       0x0224u
#define BNV_FW_FMT_SLBA_HI       0x0228u
#define BNV_FW_FMT_NLB_LO        0x022Cu
#define BNV_FW_FMT_NLB_HI        0x0230u
#define BNV_FW_FMT_CTRL          0x0234u
#define BNV_FMT_CTRL_NSID_SHIFT  0
#define BNV_FMT_CTRL_NSID_MASK   0x0000003Fu
#define BNV_FMT_CTRL_HINT        0x00000100u
#define BNV_FMT_CTRL_START       0x80000000u
#define BNV_FW_FMT_STATUS        0x0238u
#define BNV_FMT_STATUS_BUSY      0x00000001u
#define BNV_FMT_STATUS_DONE      0x00000002u
#define BNV_FMT_STATUS_ERROR_SHIFT 2
#define BNV_FMT_STATUS_ERROR_MASK  0x0000000Cu
#define BNV_FMT_STATUS_NSWR      0x00000010u
#define BNV_FMT_ERROR_NONE       0u
#define BNV_FMT_ERROR_NAMESPACE  1u
#define BNV_FMT_ERROR_RANGE      2u
#define BNV_FMT_PIECE_BLOCKS     0x80000000u
#define BNV_FW_FAIL_STATUS       0x023Cu
#define BNV_FAIL_STATUS_LINE_VALID_MASK 0x0000000Fu
#define BNV_FAIL_STATUS_OVERFLOW 0x00000100u
#define BNV_FW_FAIL_LINE_LO(i)   (0x02C0u + 8u * (i)) /* i = 0..3 */
#define BNV_FW_FAIL_LINE_HI(i)   (0x02C4u + 8u * (i))
#define BNV_FAIL_LINES           4u
#define BNV_FW_RULE80_MASK(i)    (0x0240u + 8u * (i)) /* i = 0..15 */
#define BNV_FW_RULE80_VALUE(i)   (0x0244u + 8u * (i))
#define BNV_RULE80_ENTRIES       16u
#define BNV_FW_RO82_START_LO(j)  (0x0300u + 16u * (j)) /* j = 0..7 */
#define BNV_FW_RO82_START_HI(j)  (0x0304u + 16u * (j))
#define BNV_FW_RO82_END_LO(j)    (0x0308u + 16u * (j))
#define BNV_FW_RO82_END_HI(j)    (0x030Cu + 16u * (j))
#define BNV_RO82_ENTRIES         8u

/* SQ table, entry y = 0..128 */
#define BNV_FW_SQT_BASE          0x1000u
#define BNV_FW_SQT_BASE_LO(y)    (BNV_FW_SQT_BASE + 16u * (y) + 0x0u)
#define BNV_FW_SQT_BASE_HI(y)    (BNV_FW_SQT_BASE + 16u * (y) + 0x4u)
#define BNV_FW_SQT_CFG(y)        (BNV_FW_SQT_BASE + 16u * (y) + 0x8u)
#define BNV_FW_SQT_CTRL(y)       (BNV_FW_SQT_BASE + 16u * (y) + 0xCu)
#define BNV_SQT_SIZE_SHIFT       0
#define BNV_SQT_SIZE_MASK        0x0000FFFFu
#define BNV_SQT_CQID_SHIFT       16
#define BNV_SQT_CQID_MASK        0x00FF0000u
#define BNV_SQT_PRIO_SHIFT       24
#define BNV_SQT_PRIO_MASK        0x03000000u
#define BNV_SQT_PRIO_URGENT      0u
#define BNV_SQT_PRIO_HIGH        1u
#define BNV_SQT_PRIO_MEDIUM      2u
#define BNV_SQT_PRIO_LOW         3u
#define BNV_SQT_CTRL_ENABLE      0x00000001u
#define BNV_SQT_CTRL_BUSY        0x00000002u
#define BNV_SQT_CTRL_HEAD_SHIFT  16
#define BNV_SQT_CTRL_HEAD_MASK   0xFFFF0000u
#define BNV_FW_ARB               0x1FF0u
#define BNV_ARB_BURST_SHIFT      0
#define BNV_ARB_BURST_MASK       0x00000007u
/* Weighted round robin, also selected by CC.AMS 001b */
#define BNV_ARB_WRR_SHIFT        7
#define BNV_ARB_WRR_MASK         0x00000080u
#define BNV_ARB_LOW_SHIFT        8
#define BNV_ARB_LOW_MASK         0x0000FF00u
#define BNV_ARB_MEDIUM_SHIFT     16
#define BNV_ARB_MEDIUM_MASK      0x00FF0000u
#define BNV_ARB_HIGH_SHIFT       24
#define BNV_ARB_HIGH_MASK        0xFF000000u

/* CQ table, entry y = 0..128 */
#define BNV_FW_CQT_BASE          0x2000u
#define BNV_FW_CQT_BASE_LO(y)    (BNV_FW_CQT_BASE + 16u * (y) + 0x0u)
#define BNV_FW_CQT_BASE_HI(y)    (BNV_FW_CQT_BASE + 16u * (y) + 0x4u)
#define BNV_FW_CQT_CFG(y)        (BNV_FW_CQT_BASE + 16u * (y) + 0x8u)
#define BNV_FW_CQT_CTRL(y)       (BNV_FW_CQT_BASE + 16u * (y) + 0xCu)
#define BNV_CQT_SIZE_SHIFT       0
#define BNV_CQT_SIZE_MASK        0x0000FFFFu
#define BNV_CQT_IV_SHIFT         16
#define BNV_CQT_IV_MASK          0x00FF0000u
#define BNV_CQT_IEN_SHIFT        24
#define BNV_CQT_IEN_MASK         0x01000000u
#define BNV_CQT_CTRL_ENABLE      0x00000001u
#define BNV_CQT_CTRL_TAIL_SHIFT  16
#define BNV_CQT_CTRL_TAIL_MASK   0xFFFF0000u

/* Namespace table, entry n = 0..31 holds NSID n + 1 */
#define BNV_FW_NST_BASE          0x3000u
#define BNV_FW_NST_NSZE_LO(n)    (BNV_FW_NST_BASE + 32u * (n) + 0x00u)
#define BNV_FW_NST_NSZE_HI(n)    (BNV_FW_NST_BASE + 32u * (n) + 0x04u)
#define BNV_FW_NST_BASE_LO(n)    (BNV_FW_NST_BASE + 32u * (n) + 0x08u)
#define BNV_FW_NST_BASE_HI(n)    (BNV_FW_NST_BASE + 32u * (n) + 0x0Cu)
#define BNV_FW_NST_FORMAT(n)     (BNV_FW_NST_BASE + 32u * (n) + 0x10u)
#define BNV_NST_NSZE_HI_MASK     0x000000FFu
#define BNV_NST_BASE_HI_MASK     0x0000000Fu
#define BNV_NST_LBADS4K          0x00000001u
#define BNV_NST_META8            0x00000002u
#define BNV_NST_EXT_LBA          0x00000004u
#define BNV_NST_PI_TYPE_SHIFT    4
#define BNV_NST_PI_TYPE_MASK     0x00000030u
#define BNV_NST_PI_FIRST         0x00000040u
#define BNV_NST_DRB_SHIFT        8
#define BNV_NST_DRB_MASK         0x00000700u
#define BNV_NST_DULBE            0x00001000u
#define BNV_NST_ACTIVE           0x80000000u
#define BNV_NUM_NAMESPACES       32u

#endif /* BNV_REGS_H */

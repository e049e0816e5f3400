/* Samburu-NVMe register map */

#ifndef SMB_REGS_H
#define SMB_REGS_H

#include <stdint.h>

/* Field access */
#define SMB_FIELD_GET(F, v) (((uint32_t)(v) & F##_MASK) >> F##_SHIFT)
#define SMB_FIELD_PUT(F, x) (((uint32_t)(x) << F##_SHIFT) & F##_MASK)

/* ---------------------------------------------------------------- */
/* Host BAR0                                                         */
/* ---------------------------------------------------------------- */

#define SMB_BAR_SIZE             0x4000u

#define SMB_BAR_CAP_LO           0x0000u
#define SMB_BAR_CAP_HI           0x0004u
#define SMB_BAR_VS               0x0008u
#define SMB_BAR_INTMS            0x000Cu
#define SMB_BAR_INTMC            0x0010u
#define SMB_BAR_CC               0x0014u
#define SMB_BAR_CSTS             0x001Cu
#define SMB_BAR_NSSR             0x0020u
#define SMB_BAR_AQA              0x0024u
#define SMB_BAR_ASQ_LO           0x0028u
#define SMB_BAR_ASQ_HI           0x002Cu
#define SMB_BAR_ACQ_LO           0x0030u
#define SMB_BAR_ACQ_HI           0x0034u

/* Doorbells */
#define SMB_NQ                   129u
#define SMB_BAR_DB_BASE          0x1000u
#define SMB_BAR_DB_END           0x1408u
#define SMB_BAR_SQTDBL(y)        (SMB_BAR_DB_BASE + 8u * (uint32_t)(y))
#define SMB_BAR_CQHDBL(y)        (SMB_BAR_DB_BASE + 8u * (uint32_t)(y) + 4u)
#define SMB_DB_VALUE_SHIFT       0
#define SMB_DB_VALUE_MASK        0x0000FFFFu

/* MSI-X table and PBA */
#define SMB_NVEC                 128u
#define SMB_BAR_MSIX_TABLE       0x2000u
#define SMB_BAR_MSIX_PBA         0x3000u
#define SMB_MSIX_ENTRY_SIZE      16u
#define SMB_BAR_MSIX_ADDR_LO(v)  (SMB_BAR_MSIX_TABLE + 16u * (uint32_t)(v))
#define SMB_BAR_MSIX_ADDR_HI(v)  (SMB_BAR_MSIX_TABLE + 16u * (uint32_t)(v) + 4u)
#define SMB_BAR_MSIX_DATA(v)     (SMB_BAR_MSIX_TABLE + 16u * (uint32_t)(v) + 8u)
#define SMB_BAR_MSIX_CTRL(v)     (SMB_BAR_MSIX_TABLE + 16u * (uint32_t)(v) + 12u)
#define SMB_BAR_MSIX_PBA_WORD(k) (SMB_BAR_MSIX_PBA + 4u * (uint32_t)(k))
#define SMB_MSIX_ADDR_LO_MASK    0xFFFFFFFCu
#define SMB_MSIX_CTRL_MASKED_SHIFT 0
#define SMB_MSIX_CTRL_MASKED_MASK  0x00000001u
#define SMB_MSIX_CTRL_RESET      0x00000001u
#define SMB_MSIX_PBA_RESET       0x00000000u

/* CAP */
#define SMB_CAP_MQES_SHIFT       0
#define SMB_CAP_MQES_MASK        0x0000FFFFu
#define SMB_CAP_CQR_SHIFT        16
#define SMB_CAP_CQR_MASK         0x00010000u
#define SMB_CAP_AMS_SHIFT        17
#define SMB_CAP_AMS_MASK         0x00060000u
#define SMB_CAP_TO_SHIFT         24
#define SMB_CAP_TO_MASK          0xFF000000u
/* CAP_HI fields, bit positions within the upper word */
#define SMB_CAP_DSTRD_SHIFT      0
#define SMB_CAP_DSTRD_MASK       0x0000000Fu
#define SMB_CAP_NSSRS_SHIFT      4
#define SMB_CAP_NSSRS_MASK       0x00000010u
#define SMB_CAP_CSS_SHIFT        5
#define SMB_CAP_CSS_MASK         0x00001FE0u
#define SMB_CAP_MPSMIN_SHIFT     16
#define SMB_CAP_MPSMIN_MASK      0x000F0000u
#define SMB_CAP_MPSMAX_SHIFT     20
#define SMB_CAP_MPSMAX_MASK      0x00F00000u
#define SMB_CAP_LO_RESET         0x14033FFFu
#define SMB_CAP_HI_RESET         0x00000820u
#define SMB_CAP_CSS_NVM          0x01u
#define SMB_CAP_CSS_IOCS         0x40u

/* VS */
#define SMB_VS_MNR_SHIFT         8
#define SMB_VS_MNR_MASK          0x0000FF00u
#define SMB_VS_MJR_SHIFT         16
#define SMB_VS_MJR_MASK          0xFFFF0000u
#define SMB_VS_RESET             0x00020000u

/* CC */
#define SMB_CC_EN_SHIFT          0
#define SMB_CC_EN_MASK           0x00000001u
#define SMB_CC_CSS_SHIFT         4
#define SMB_CC_CSS_MASK          0x00000070u
#define SMB_CC_MPS_SHIFT         7
#define SMB_CC_MPS_MASK          0x00000780u
#define SMB_CC_AMS_SHIFT         11
#define SMB_CC_AMS_MASK          0x00003800u
#define SMB_CC_SHN_SHIFT         14
#define SMB_CC_SHN_MASK          0x0000C000u
#define SMB_CC_IOSQES_SHIFT      16
#define SMB_CC_IOSQES_MASK       0x000F0000u
#define SMB_CC_IOCQES_SHIFT      20
#define SMB_CC_IOCQES_MASK       0x00F00000u
#define SMB_CC_RESET             0x00000000u
#define SMB_CC_AMS_RR            0u
#define SMB_CC_AMS_WRR           1u
#define SMB_CC_CSS_NVM           0u
#define SMB_CC_CSS_ALL           6u

/* CSTS */
#define SMB_CSTS_RDY_SHIFT       0
#define SMB_CSTS_RDY_MASK        0x00000001u
#define SMB_CSTS_CFS_SHIFT       1
#define SMB_CSTS_CFS_MASK        0x00000002u
#define SMB_CSTS_SHST_SHIFT      2
#define SMB_CSTS_SHST_MASK       0x0000000Cu
#define SMB_CSTS_RESET           0x00000000u
#define SMB_SHST_NORMAL          0u
#define SMB_SHST_BUSY            1u
#define SMB_SHST_DONE            2u

/* AQA, ASQ, ACQ */
#define SMB_AQA_ASQS_SHIFT       0
#define SMB_AQA_ASQS_MASK        0x00000FFFu
#define SMB_AQA_ACQS_SHIFT       16
#define SMB_AQA_ACQS_MASK        0x0FFF0000u
#define SMB_AQA_RESET            0x00000000u
#define SMB_ASQ_LO_MASK          0xFFFFF000u
#define SMB_ACQ_LO_MASK          0xFFFFF000u
#define SMB_ASQ_RESET            0x00000000u
#define SMB_ACQ_RESET            0x00000000u

/* ---------------------------------------------------------------- */
/* Firmware APB port                                                 */
/* ---------------------------------------------------------------- */

#define SMB_APB_ID               0x0000u
#define SMB_APB_IRQ_STATUS       0x0004u
#define SMB_APB_IRQ_ENABLE       0x0008u
#define SMB_APB_CTRL_STATUS      0x000Cu
#define SMB_APB_QSC_DROP         0x0010u
#define SMB_APB_MBX_STATUS       0x0100u
#define SMB_APB_MBX_TAG          0x0104u
#define SMB_APB_MBX_POP          0x0108u
#define SMB_APB_MBX_SQE(i)       (0x0140u + 4u * (uint32_t)(i))
#define SMB_APB_QOP_BASE_LO      0x0200u
#define SMB_APB_QOP_BASE_HI      0x0204u
#define SMB_APB_QOP_SIZE         0x0208u
#define SMB_APB_QOP_ATTR         0x020Cu
#define SMB_APB_QOP_CMD          0x0210u
#define SMB_APB_QOP_STATUS       0x0214u
#define SMB_APB_NS_BASE          0x0400u
#define SMB_APB_NS_SIZE_LO(n)    (SMB_APB_NS_BASE + 16u * (uint32_t)(n))
#define SMB_APB_NS_SIZE_HI(n)    (SMB_APB_NS_BASE + 16u * (uint32_t)(n) + 4u)
#define SMB_APB_NS_FMT(n)        (SMB_APB_NS_BASE + 16u * (uint32_t)(n) + 8u)
#define SMB_APB_NS_ZONE(n)       (SMB_APB_NS_BASE + 16u * (uint32_t)(n) + 12u)
#define SMB_APB_DATA_BASE_LO     0x0500u
#define SMB_APB_DATA_BASE_HI     0x0504u
#define SMB_APB_META_BASE_LO     0x0508u
#define SMB_APB_META_BASE_HI     0x050Cu
#define SMB_APB_PACE_DEPTH       0x0510u
#define SMB_APB_CMD_TIMEOUT      0x0514u
#define SMB_APB_SWEEP_INTERVAL   0x0518u
#define SMB_APB_ZASL             0x051Cu
#define SMB_APB_COAL             0x0520u
#define SMB_APB_ARB              0x0524u
#define SMB_APB_COAL_DISABLE(k)  (0x0530u + 4u * (uint32_t)(k))
#define SMB_APB_COPY_CTRL        0x0540u
#define SMB_APB_MOVE_TAG         0x0600u
#define SMB_APB_MOVE_OFFSET      0x0604u
#define SMB_APB_MOVE_LEN         0x0608u
#define SMB_APB_MOVE_CMD         0x060Cu
#define SMB_APB_MOVE_DONE        0x0610u
#define SMB_APB_MOVE_BUFLEN      0x0614u
#define SMB_APB_CPL_TAG          0x0700u
#define SMB_APB_CPL_DW0          0x0704u
#define SMB_APB_CPL_STATUS       0x0708u
#define SMB_APB_ABORT_REQ        0x0800u
#define SMB_APB_ABORT_ANS        0x0804u
#define SMB_APB_ELOG_STATUS      0x0900u
#define SMB_APB_ELOG_DATA0       0x0904u
#define SMB_APB_ELOG_DATA1       0x0908u
#define SMB_APB_ELOG_POP         0x090Cu
#define SMB_APB_COPY_BASE        0x0C00u
#define SMB_APB_COPY_LIMITS(n)   (SMB_APB_COPY_BASE + 8u * (uint32_t)(n))
#define SMB_APB_COPY_MCL(n)      (SMB_APB_COPY_BASE + 8u * (uint32_t)(n) + 4u)

#define SMB_NNS                  16u
#define SMB_MBX_DEPTH            16u
#define SMB_MOVE_DONE_DEPTH      16u
#define SMB_AER_OUTSTANDING_MAX  8u
#define SMB_ADMIN_OPC_AER        0x0Cu

/* ID */
#define SMB_ID_RESET             0x534D4201u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define SMB_IRQ_MBX_SHIFT        0
#define SMB_IRQ_MBX_MASK         0x00000001u
#define SMB_IRQ_MOVE_DONE_SHIFT  1
#define SMB_IRQ_MOVE_DONE_MASK   0x00000002u
#define SMB_IRQ_ABORT_ANS_SHIFT  2
#define SMB_IRQ_ABORT_ANS_MASK   0x00000004u
#define SMB_IRQ_ELOG_SHIFT       3
#define SMB_IRQ_ELOG_MASK        0x00000008u
#define SMB_IRQ_QOP_DONE_SHIFT   4
#define SMB_IRQ_QOP_DONE_MASK    0x00000010u
#define SMB_IRQ_CC_CHANGE_SHIFT  5
#define SMB_IRQ_CC_CHANGE_MASK   0x00000020u
#define SMB_IRQ_ALL_MASK         0x0000003Fu
#define SMB_IRQ_W1C_MASK         0x00000036u
#define SMB_IRQ_STATUS_RESET     0x00000000u
#define SMB_IRQ_ENABLE_RESET     0x00000000u

/* CTRL_STATUS */
#define SMB_CTRL_CC_EN_SHIFT     0
#define SMB_CTRL_CC_EN_MASK      0x00000001u
#define SMB_CTRL_RDY_SHIFT       1
#define SMB_CTRL_RDY_MASK        0x00000002u
#define SMB_CTRL_CFS_SHIFT       2
#define SMB_CTRL_CFS_MASK        0x00000004u
#define SMB_CTRL_SHST_SHIFT      4
#define SMB_CTRL_SHST_MASK       0x00000030u
#define SMB_CTRL_SHN_SHIFT       8
#define SMB_CTRL_SHN_MASK        0x00000300u
#define SMB_CTRL_STATUS_RESET    0x00000000u

/* QSC_DROP, what the last quiesce dropped */
#define SMB_QSC_DROP_MBX_SHIFT   0
#define SMB_QSC_DROP_MBX_MASK    0x0000001Fu
#define SMB_QSC_DROP_QOP_SHIFT   8
#define SMB_QSC_DROP_QOP_MASK    0x00000100u
#define SMB_QSC_DROP_MOVE_SHIFT  9
#define SMB_QSC_DROP_MOVE_MASK   0x00000200u
#define SMB_QSC_DROP_ABORT_SHIFT 10
#define SMB_QSC_DROP_ABORT_MASK  0x00000400u
#define SMB_QSC_DROP_RESET       0x00000000u

/* Admin mailbox */
#define SMB_MBX_COUNT_SHIFT      0
#define SMB_MBX_COUNT_MASK       0x0000001Fu
#define SMB_MBX_TAG_SHIFT        0
#define SMB_MBX_TAG_MASK         0x000003FFu
#define SMB_MBX_STATUS_RESET     0x00000000u

/* Queue operations */
#define SMB_QOP_SIZE_SHIFT       0
#define SMB_QOP_SIZE_MASK        0x00003FFFu
#define SMB_QOP_ATTR_CQID_SHIFT  0
#define SMB_QOP_ATTR_CQID_MASK   0x000000FFu
#define SMB_QOP_ATTR_PRIO_SHIFT  8
#define SMB_QOP_ATTR_PRIO_MASK   0x00000300u
#define SMB_QOP_ATTR_VECTOR_SHIFT 16
#define SMB_QOP_ATTR_VECTOR_MASK 0x007F0000u
#define SMB_QOP_ATTR_IEN_SHIFT   24
#define SMB_QOP_ATTR_IEN_MASK    0x01000000u
#define SMB_QOP_CMD_OP_SHIFT     0
#define SMB_QOP_CMD_OP_MASK      0x00000007u
#define SMB_QOP_CMD_QID_SHIFT    8
#define SMB_QOP_CMD_QID_MASK     0x0000FF00u
#define SMB_QOP_STATUS_BUSY_SHIFT 0
#define SMB_QOP_STATUS_BUSY_MASK 0x00000001u
#define SMB_QOP_STATUS_DONE_SHIFT 1
#define SMB_QOP_STATUS_DONE_MASK 0x00000002u
#define SMB_QOP_STATUS_ST_SHIFT  4
#define SMB_QOP_STATUS_ST_MASK   0x00000070u
#define SMB_QOP_STATUS_RESET     0x00000000u

#define SMB_QOP_CREATE_CQ        1u
#define SMB_QOP_CREATE_SQ        2u
#define SMB_QOP_DELETE_SQ        3u
#define SMB_QOP_DELETE_CQ        4u
#define SMB_QOPST_OK             0u
#define SMB_QOPST_INVALID_QID    1u
#define SMB_QOPST_INVALID_CQ     2u
#define SMB_QOPST_INVALID_SIZE   3u
#define SMB_QOPST_CQ_IN_USE      4u
#define SMB_QOPST_INVALID_VEC    5u
#define SMB_QOPST_CANCELLED      6u

#define SMB_PRIO_URGENT          0u
#define SMB_PRIO_HIGH            1u
#define SMB_PRIO_MEDIUM          2u
#define SMB_PRIO_LOW             3u

/* Namespace table */
#define SMB_NS_FMT_VALID_SHIFT   0
#define SMB_NS_FMT_VALID_MASK    0x00000001u
#define SMB_NS_FMT_LBA4K_SHIFT   1
#define SMB_NS_FMT_LBA4K_MASK    0x00000002u
#define SMB_NS_FMT_MS_SHIFT      2
#define SMB_NS_FMT_MS_MASK       0x0000000Cu
#define SMB_NS_FMT_MS8_SHIFT     2
#define SMB_NS_FMT_MS8_MASK      0x00000004u
#define SMB_NS_FMT_PITYPE_SHIFT  4
#define SMB_NS_FMT_PITYPE_MASK   0x00000030u
#define SMB_NS_FMT_PIF_SHIFT     6
#define SMB_NS_FMT_PIF_MASK      0x000000C0u
#define SMB_NS_FMT_STS_SHIFT     8
#define SMB_NS_FMT_STS_MASK      0x00007F00u
#define SMB_NS_ZONE_ZONED_SHIFT  0
#define SMB_NS_ZONE_ZONED_MASK   0x00000001u
#define SMB_NS_ZONE_ZSZE_SHIFT   8
#define SMB_NS_ZONE_ZSZE_MASK    0x00003F00u
#define SMB_NS_ZONE_ZDES_SHIFT   16
#define SMB_NS_ZONE_ZDES_MASK    0x00FF0000u

/* Metadata size field */
#define SMB_NS_MS_NONE           0u
#define SMB_NS_MS_8              1u
#define SMB_NS_MS_16             2u

/* Protection information formats and their storage tag size limits */
#define SMB_NS_PIF_16            0u
#define SMB_NS_PIF_32            1u
#define SMB_NS_PIF_64            2u
#define SMB_NS_STS_MAX_16        32u
#define SMB_NS_STS_MIN_32        16u
#define SMB_NS_STS_MAX_32        64u
#define SMB_NS_STS_MAX_64        48u
#define SMB_NS_RESET             0x00000000u

/* Buffer DRAM bases */
#define SMB_DATA_BASE_LO_MASK    0xFFFE0000u
#define SMB_META_BASE_LO_MASK    0xFFFFF000u
#define SMB_BASE_HI_MASK         0x000000FFu
#define SMB_DATA_BASE_RESET      0x00000000u
#define SMB_META_BASE_RESET      0x00000000u

/* Pacing, timeouts and sweep */
#define SMB_PACE_DEPTH_SHIFT     0
#define SMB_PACE_DEPTH_MASK      0x0000FFFFu
#define SMB_PACE_DEPTH_RESET     0x00000020u
#define SMB_CMD_TIMEOUT_RESET    0x00000000u
#define SMB_SWEEP_INTERVAL_SHIFT 0
#define SMB_SWEEP_INTERVAL_MASK  0x0000FFFFu
#define SMB_SWEEP_INTERVAL_RESET 0x00000400u

/* Zone Append size limit, 2^n x 4 KiB for n = 1 to 4, else MDTS */
#define SMB_ZASL_SHIFT           0
#define SMB_ZASL_MASK            0x0000000Fu
#define SMB_ZASL_RESET           0x00000000u

/* Interrupt coalescing */
#define SMB_COAL_THRESHOLD_SHIFT 0
#define SMB_COAL_THRESHOLD_MASK  0x000000FFu
#define SMB_COAL_TIME_SHIFT      8
#define SMB_COAL_TIME_MASK       0x0000FF00u
#define SMB_COAL_RESET           0x00000000u
#define SMB_COAL_DISABLE_RESET   0x00000000u

/* Arbitration */
#define SMB_ARB_BURST_SHIFT      0
#define SMB_ARB_BURST_MASK       0x00000007u
#define SMB_ARB_LPW_SHIFT        8
#define SMB_ARB_LPW_MASK         0x0000FF00u
#define SMB_ARB_MPW_SHIFT        16
#define SMB_ARB_MPW_MASK         0x00FF0000u
#define SMB_ARB_HPW_SHIFT        24
#define SMB_ARB_HPW_MASK         0xFF000000u
#define SMB_ARB_RESET            0x00000000u

/* Copy, enabled with its entry formats, and the limits of each namespace */
#define SMB_COPY_CTRL_EN_SHIFT   0
#define SMB_COPY_CTRL_EN_MASK    0x00000001u
#define SMB_COPY_CTRL_FMT0_SHIFT 1
#define SMB_COPY_CTRL_FMT0_MASK  0x00000002u
#define SMB_COPY_CTRL_FMT1_SHIFT 2
#define SMB_COPY_CTRL_FMT1_MASK  0x00000004u
#define SMB_COPY_CTRL_RESET      0x00000000u
#define SMB_COPY_MSSRL_SHIFT     0
#define SMB_COPY_MSSRL_MASK      0x0000FFFFu
#define SMB_COPY_MSRC_SHIFT      16
#define SMB_COPY_MSRC_MASK       0x00FF0000u
#define SMB_COPY_MCL_SHIFT       0
#define SMB_COPY_MCL_MASK        0x000001FFu
#define SMB_COPY_MCL_MAX         256u
#define SMB_COPY_MCL_MAX_4K      32u
#define SMB_COPY_RESET           0x00000000u

/* Firmware data moves */
#define SMB_MOVE_TAG_SHIFT       0
#define SMB_MOVE_TAG_MASK        0x000003FFu
#define SMB_MOVE_OFFSET_SHIFT    0
#define SMB_MOVE_OFFSET_MASK     0x0003FFFFu
#define SMB_MOVE_LEN_SHIFT       0
#define SMB_MOVE_LEN_MASK        0x0003FFFFu
#define SMB_MOVE_BUFLEN_SHIFT    0
#define SMB_MOVE_BUFLEN_MASK     0x0003FFFFu
#define SMB_MOVE_BUFLEN_RESET    0x00000000u
#define SMB_MOVE_ALIGN           4u
#define SMB_MOVE_CMD_DIR_SHIFT   0
#define SMB_MOVE_CMD_DIR_MASK    0x00000001u
#define SMB_MOVE_CMD_BUSY_SHIFT  15
#define SMB_MOVE_CMD_BUSY_MASK   0x00008000u
#define SMB_MOVE_DIR_TO_HOST     0u
#define SMB_MOVE_DIR_FROM_HOST   1u
#define SMB_MOVE_DONE_TAG_SHIFT  0
#define SMB_MOVE_DONE_TAG_MASK   0x000003FFu
#define SMB_MOVE_DONE_ST_SHIFT   16
#define SMB_MOVE_DONE_ST_MASK    0x07FF0000u
#define SMB_MOVE_DONE_VALID_SHIFT 31
#define SMB_MOVE_DONE_VALID_MASK 0x80000000u

/* Firmware completions */
#define SMB_CPL_TAG_SHIFT        0
#define SMB_CPL_TAG_MASK         0x000003FFu
#define SMB_CPL_SC_SHIFT         0
#define SMB_CPL_SC_MASK          0x000000FFu
#define SMB_CPL_SCT_SHIFT        8
#define SMB_CPL_SCT_MASK         0x00000700u
#define SMB_CPL_BUSY_SHIFT       15
#define SMB_CPL_BUSY_MASK        0x00008000u

/* Abort */
#define SMB_ABORT_SQID_SHIFT     0
#define SMB_ABORT_SQID_MASK      0x000000FFu
#define SMB_ABORT_BUSY_SHIFT     15
#define SMB_ABORT_BUSY_MASK      0x00008000u
#define SMB_ABORT_CID_SHIFT      16
#define SMB_ABORT_CID_MASK       0xFFFF0000u
#define SMB_ABORT_ANS_FOUND_SHIFT 0
#define SMB_ABORT_ANS_FOUND_MASK 0x00000001u
#define SMB_ABORT_ANS_VALID_SHIFT 31
#define SMB_ABORT_ANS_VALID_MASK 0x80000000u

/* Error log */
#define SMB_ELOG_VALID_SHIFT     0
#define SMB_ELOG_VALID_MASK      0x00000001u
#define SMB_ELOG_CODE_SHIFT      0
#define SMB_ELOG_CODE_MASK       0x000000FFu
#define SMB_ELOG_QID_SHIFT       8
#define SMB_ELOG_QID_MASK        0x0000FF00u
#define SMB_ELOG_TAG_SHIFT       16
#define SMB_ELOG_TAG_MASK        0x03FF0000u

#define SMB_EVC_DB_INVALID_REG   0x01u
#define SMB_EVC_DB_INVALID_VALUE 0x02u
#define SMB_EVC_SQE_RETRY        0x10u
#define SMB_EVC_SQE_FATAL        0x11u
#define SMB_EVC_LIST_RETRY       0x12u
#define SMB_EVC_LIST_FAIL        0x13u
#define SMB_EVC_COPY_LIST_RETRY  0x14u
#define SMB_EVC_COPY_LIST_FAIL   0x15u
#define SMB_EVC_H2D_ROLLBACK     0x20u
#define SMB_EVC_H2D_FAIL         0x21u
#define SMB_EVC_HOST_WRITE_ERR   0x22u
#define SMB_EVC_DRAM_WRITE_ERR   0x23u
#define SMB_EVC_DRAM_READ_ERR    0x24u
#define SMB_EVC_PI_READ_ERR      0x25u
#define SMB_EVC_H2D_PI_ROLLBACK  0x26u
#define SMB_EVC_H2D_PI_FAIL      0x27u
#define SMB_EVC_COPY_PI_FAIL     0x28u
#define SMB_EVC_CQE_WRITE_ERR    0x30u
#define SMB_EVC_MSIX_WRITE_ERR   0x31u
#define SMB_EVC_BE_TIMEOUT       0x40u
#define SMB_EVC_CID_UNINDEXED    0x41u
#define SMB_EVC_PARITY           0x50u
#define SMB_EVC_ADMIT_ERROR      0x60u
#define SMB_EVC_ELOG_LOST        0x7Fu

#endif

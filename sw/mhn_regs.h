/* ========================================================================== */
/* mhn_regs.h : Register offsets, fields and reset values                     */
/* ========================================================================== */

#ifndef MHN_REGS_H
#define MHN_REGS_H

/* -------------------------------------------------------------------------- */
/* Offsets (bytes, 32-bit registers)                                          */
/* -------------------------------------------------------------------------- */

#define MHN_ID_OFFSET              0x000u
#define MHN_STRAPS_OFFSET          0x004u
#define MHN_CTRL_OFFSET            0x008u
#define MHN_STATUS_OFFSET          0x00Cu
#define MHN_IRQ_STATUS_OFFSET      0x010u
#define MHN_IRQ_ENABLE_OFFSET      0x014u
#define MHN_OFFLINE_LO_OFFSET      0x018u
#define MHN_OFFLINE_HI_OFFSET      0x01Cu
#define MHN_PURGE_TARGET_OFFSET    0x020u
#define MHN_REQERR_SEEN_OFFSET     0x030u
#define MHN_REQERR_INFO_OFFSET     0x034u
#define MHN_REQERR_ADDR_LO_OFFSET  0x038u
#define MHN_REQERR_ADDR_HI_OFFSET  0x03Cu
#define MHN_UNEXP_INFO_OFFSET      0x040u
#define MHN_UNEXP_COUNT_OFFSET     0x044u
#define MHN_WERR_ADDR_LO_OFFSET    0x048u
#define MHN_WERR_ADDR_HI_OFFSET    0x04Cu
#define MHN_ECC_LOG_OFFSET         0x050u
#define MHN_CNT_REQ_OFFSET         0x060u
#define MHN_CNT_RETRY_OFFSET       0x064u
#define MHN_CNT_BINV_OVF_OFFSET    0x068u
#define MHN_CNT_BINV_OTHER_OFFSET  0x06Cu
#define MHN_CNT_VIC_HIT_OFFSET     0x070u
#define MHN_TRK_HWM_OFFSET         0x074u

/* -------------------------------------------------------------------------- */
/* Reset values                                                               */
/* -------------------------------------------------------------------------- */

/* STRAPS resets to the strap pins and has no fixed value */
#define MHN_ID_RESET               0x4D484E01u
#define MHN_CTRL_RESET             0x00000001u
#define MHN_STATUS_RESET           0x00000000u
#define MHN_IRQ_STATUS_RESET       0x00000000u
#define MHN_IRQ_ENABLE_RESET       0x00000000u
#define MHN_OFFLINE_LO_RESET       0x00000000u
#define MHN_OFFLINE_HI_RESET       0x00000000u
#define MHN_PURGE_TARGET_RESET     0x00000000u
#define MHN_REQERR_SEEN_RESET      0x00000000u
#define MHN_REQERR_INFO_RESET      0x00000000u
#define MHN_REQERR_ADDR_LO_RESET   0x00000000u
#define MHN_REQERR_ADDR_HI_RESET   0x00000000u
#define MHN_UNEXP_INFO_RESET       0x00000000u
#define MHN_UNEXP_COUNT_RESET      0x00000000u
#define MHN_WERR_ADDR_LO_RESET     0x00000000u
#define MHN_WERR_ADDR_HI_RESET     0x00000000u
#define MHN_ECC_LOG_RESET          0x00000000u
#define MHN_CNT_REQ_RESET          0x00000000u
#define MHN_CNT_RETRY_RESET        0x00000000u
#define MHN_CNT_BINV_OVF_RESET     0x00000000u
#define MHN_CNT_BINV_OTHER_RESET   0x00000000u
#define MHN_CNT_VIC_HIT_RESET      0x00000000u
#define MHN_TRK_HWM_RESET          0x00000000u

/* -------------------------------------------------------------------------- */
/* ID                                                                         */
/* -------------------------------------------------------------------------- */

#define MHN_ID_VALUE                      0x4D484E01u

/* -------------------------------------------------------------------------- */
/* STRAPS                                                                     */
/* -------------------------------------------------------------------------- */

#define MHN_STRAPS_SLICE_SHIFT            0u
#define MHN_STRAPS_SLICE_MASK             0x0000001Fu
#define MHN_STRAPS_NODE_ID_SHIFT          8u
#define MHN_STRAPS_NODE_ID_MASK           0x00007F00u

/* -------------------------------------------------------------------------- */
/* CTRL                                                                       */
/* -------------------------------------------------------------------------- */

#define MHN_CTRL_VIC_EN_SHIFT             0u
#define MHN_CTRL_VIC_EN_MASK              0x00000001u
/* Write 1 to start a purge; reads 0 */
#define MHN_CTRL_PURGE_START_SHIFT        1u
#define MHN_CTRL_PURGE_START_MASK         0x00000002u

/* -------------------------------------------------------------------------- */
/* STATUS                                                                     */
/* -------------------------------------------------------------------------- */

#define MHN_STATUS_SCRUB_DONE_SHIFT       0u
#define MHN_STATUS_SCRUB_DONE_MASK        0x00000001u
#define MHN_STATUS_PURGE_BUSY_SHIFT       1u
#define MHN_STATUS_PURGE_BUSY_MASK        0x00000002u

/* -------------------------------------------------------------------------- */
/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE                               */
/* -------------------------------------------------------------------------- */

#define MHN_IRQ_REQ_ERR_SHIFT             0u
#define MHN_IRQ_REQ_ERR_MASK              0x00000001u
#define MHN_IRQ_UNEXP_SHIFT               1u
#define MHN_IRQ_UNEXP_MASK                0x00000002u
#define MHN_IRQ_MEM_WERR_SHIFT            2u
#define MHN_IRQ_MEM_WERR_MASK             0x00000004u
#define MHN_IRQ_ECC_UNCORR_SHIFT          3u
#define MHN_IRQ_ECC_UNCORR_MASK           0x00000008u
#define MHN_IRQ_RETIRE_OVF_SHIFT          4u
#define MHN_IRQ_RETIRE_OVF_MASK           0x00000010u
#define MHN_IRQ_PURGE_REFUSED_SHIFT       5u
#define MHN_IRQ_PURGE_REFUSED_MASK        0x00000020u
#define MHN_IRQ_ALL_MASK                  0x0000003Fu

/* -------------------------------------------------------------------------- */
/* OFFLINE_LO, OFFLINE_HI and PURGE_TARGET                                    */
/* -------------------------------------------------------------------------- */

/* Bit c of OFFLINE_LO is core c, bit c of OFFLINE_HI is core 32 + c */
#define MHN_OFFLINE_CORES_PER_REG         32u
#define MHN_PURGE_TARGET_CORE_SHIFT       0u
#define MHN_PURGE_TARGET_CORE_MASK        0x0000003Fu

/* -------------------------------------------------------------------------- */
/* Field-check error log                                                      */
/* -------------------------------------------------------------------------- */

/* Kinds, one REQERR_SEEN bit each (write 1 to clear) */
#define MHN_REQERR_KIND_OPCODE            0u
#define MHN_REQERR_KIND_CLASS             1u
#define MHN_REQERR_KIND_SOURCE            2u
#define MHN_REQERR_KIND_ADDRESS           3u
#define MHN_REQERR_KIND_ATOMIC            4u
#define MHN_REQERR_KIND_CREDIT            5u
#define MHN_REQERR_KIND_OFFLINE           6u
#define MHN_REQERR_SEEN_MASK              0x0000007Fu

#define MHN_REQERR_INFO_KIND_SHIFT        0u
#define MHN_REQERR_INFO_KIND_MASK         0x00000007u
#define MHN_REQERR_INFO_SOURCE_SHIFT      8u
#define MHN_REQERR_INFO_SOURCE_MASK       0x00007F00u
#define MHN_REQERR_INFO_OPCODE_SHIFT      16u
#define MHN_REQERR_INFO_OPCODE_MASK       0x001F0000u
#define MHN_REQERR_INFO_VALID_SHIFT       31u
#define MHN_REQERR_INFO_VALID_MASK        0x80000000u

/* REQERR_ADDR_HI holds address bits 47:32 */
#define MHN_REQERR_ADDR_HI_SHIFT          0u
#define MHN_REQERR_ADDR_HI_MASK           0x0000FFFFu

/* -------------------------------------------------------------------------- */
/* Unexpected flit log                                                        */
/* -------------------------------------------------------------------------- */

#define MHN_UNEXP_INFO_SOURCE_SHIFT       8u
#define MHN_UNEXP_INFO_SOURCE_MASK        0x00007F00u
#define MHN_UNEXP_INFO_TXN_ID_SHIFT       16u
#define MHN_UNEXP_INFO_TXN_ID_MASK        0x00FF0000u
#define MHN_UNEXP_INFO_OPCODE_SHIFT       24u
#define MHN_UNEXP_INFO_OPCODE_MASK        0x0F000000u
#define MHN_UNEXP_INFO_IS_DAT_SHIFT       30u
#define MHN_UNEXP_INFO_IS_DAT_MASK        0x40000000u
#define MHN_UNEXP_INFO_VALID_SHIFT        31u
#define MHN_UNEXP_INFO_VALID_MASK         0x80000000u

/* -------------------------------------------------------------------------- */
/* Memory write error log                                                     */
/* -------------------------------------------------------------------------- */

#define MHN_WERR_ADDR_HI_ADDR_SHIFT       0u
#define MHN_WERR_ADDR_HI_ADDR_MASK        0x0000FFFFu
#define MHN_WERR_ADDR_HI_BRESP_SHIFT      16u
#define MHN_WERR_ADDR_HI_BRESP_MASK       0x00030000u
#define MHN_WERR_ADDR_HI_VALID_SHIFT      31u
#define MHN_WERR_ADDR_HI_VALID_MASK       0x80000000u

/* -------------------------------------------------------------------------- */
/* ECC log                                                                    */
/* -------------------------------------------------------------------------- */

#define MHN_ECC_LOG_WAY_SHIFT             0u
#define MHN_ECC_LOG_WAY_MASK              0x0000000Fu
#define MHN_ECC_LOG_SET_SHIFT             16u
#define MHN_ECC_LOG_SET_MASK              0x07FF0000u
#define MHN_ECC_LOG_VALID_SHIFT           31u
#define MHN_ECC_LOG_VALID_MASK            0x80000000u

/* -------------------------------------------------------------------------- */
/* Counters and high-water mark (any write clears them)                       */
/* -------------------------------------------------------------------------- */

#define MHN_TRK_HWM_SHIFT                 0u
#define MHN_TRK_HWM_MASK                  0x0000007Fu

#endif /* MHN_REGS_H */

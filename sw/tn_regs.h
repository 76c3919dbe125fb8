/* Trefoil-NVMe register map: BAR0 (host) and APB (firmware) */
#ifndef TN_REGS_H
#define TN_REGS_H

#define TN_BIT(n) (1u << (n))
#define TN_FIELD_GET(reg, name) (((reg) & name##_MASK) >> name##_SHIFT)
#define TN_FIELD_PREP(val, name) (((unsigned)(val) << name##_SHIFT) & name##_MASK)

/* ------------------------------------------------------------------ */
/* BAR0                                                               */
/* ------------------------------------------------------------------ */

#define TN_BAR0_SIZE 0x4000u

#define TN_CAP_LO 0x0000u
#define TN_CAP_HI 0x0004u
#define TN_VS 0x0008u
#define TN_INTMS 0x000Cu
#define TN_INTMC 0x0010u
#define TN_CC 0x0014u
#define TN_CSTS 0x001Cu
#define TN_NSSR 0x0020u
#define TN_AQA 0x0024u
#define TN_ASQ_LO 0x0028u
#define TN_ASQ_HI 0x002Cu
#define TN_ACQ_LO 0x0030u
#define TN_ACQ_HI 0x0034u

/* CAP low word */
#define TN_CAP_MQES_SHIFT 0
#define TN_CAP_MQES_MASK 0x0000FFFFu
#define TN_CAP_CQR_SHIFT 16
#define TN_CAP_CQR_MASK 0x00010000u
#define TN_CAP_AMS_SHIFT 17
#define TN_CAP_AMS_MASK 0x00060000u
#define TN_CAP_TO_SHIFT 24
#define TN_CAP_TO_MASK 0xFF000000u

/* CAP high word */
#define TN_CAP_DSTRD_SHIFT 0
#define TN_CAP_DSTRD_MASK 0x0000000Fu
#define TN_CAP_NSSRS_SHIFT 4
#define TN_CAP_NSSRS_MASK 0x00000010u
#define TN_CAP_CSS_SHIFT 5
#define TN_CAP_CSS_MASK 0x00001FE0u
#define TN_CAP_BPS_SHIFT 13
#define TN_CAP_BPS_MASK 0x00002000u
#define TN_CAP_MPSMIN_SHIFT 16
#define TN_CAP_MPSMIN_MASK 0x000F0000u
#define TN_CAP_MPSMAX_SHIFT 20
#define TN_CAP_MPSMAX_MASK 0x00F00000u

#define TN_VS_VALUE 0x00020000u

/* CC */
#define TN_CC_EN_SHIFT 0
#define TN_CC_EN_MASK 0x00000001u
#define TN_CC_CSS_SHIFT 4
#define TN_CC_CSS_MASK 0x00000070u
#define TN_CC_MPS_SHIFT 7
#define TN_CC_MPS_MASK 0x00000780u
#define TN_CC_AMS_SHIFT 11
#define TN_CC_AMS_MASK 0x00003800u
#define TN_CC_SHN_SHIFT 14
#define TN_CC_SHN_MASK 0x0000C000u
#define TN_CC_IOSQES_SHIFT 16
#define TN_CC_IOSQES_MASK 0x000F0000u
#define TN_CC_IOCQES_SHIFT 20
#define TN_CC_IOCQES_MASK 0x00F00000u

#define TN_CC_AMS_RR 0u
#define TN_CC_AMS_WRR_URGENT 1u
#define TN_CC_SHN_NONE 0u
#define TN_CC_SHN_NORMAL 1u
#define TN_CC_SHN_ABRUPT 2u

/* CSTS */
#define TN_CSTS_RDY_SHIFT 0
#define TN_CSTS_RDY_MASK 0x00000001u
#define TN_CSTS_CFS_SHIFT 1
#define TN_CSTS_CFS_MASK 0x00000002u
#define TN_CSTS_SHST_SHIFT 2
#define TN_CSTS_SHST_MASK 0x0000000Cu
#define TN_CSTS_NSSRO_SHIFT 4
#define TN_CSTS_NSSRO_MASK 0x00000010u
#define TN_CSTS_PP_SHIFT 5
#define TN_CSTS_PP_MASK 0x00000020u

#define TN_CSTS_SHST_NORMAL 0u
#define TN_CSTS_SHST_OCCURRING 1u
#define TN_CSTS_SHST_COMPLETE 2u

/* AQA, sizes are 0-based */
#define TN_AQA_ASQS_SHIFT 0
#define TN_AQA_ASQS_MASK 0x00000FFFu
#define TN_AQA_ACQS_SHIFT 16
#define TN_AQA_ACQS_MASK 0x0FFF0000u

/* Doorbells, 4-byte stride */
#define TN_DB_BASE 0x1000u
#define TN_SQ_TDBL(qid) (TN_DB_BASE + 8u * (qid))
#define TN_CQ_HDBL(qid) (TN_DB_BASE + 8u * (qid) + 4u)

/* MSI-X table and pending bits */
#define TN_MSIX_TABLE 0x2000u
#define TN_MSIX_ENTRY(vec) (TN_MSIX_TABLE + 16u * (vec))
#define TN_MSIX_ADDR_LO 0x0u
#define TN_MSIX_ADDR_HI 0x4u
#define TN_MSIX_DATA 0x8u
#define TN_MSIX_VCTRL 0xCu
#define TN_MSIX_VCTRL_MASK_BIT TN_BIT(0)
#define TN_MSIX_PBA 0x3000u
#define TN_MSIX_PBA_WORD(vec) (TN_MSIX_PBA + 4u * ((vec) >> 5))
#define TN_MSIX_PBA_BIT(vec) TN_BIT((vec) & 31u)

/* ------------------------------------------------------------------ */
/* APB                                                                */
/* ------------------------------------------------------------------ */

/* Global registers */
#define TN_ID 0x0000u
#define TN_EVT_STATUS 0x0004u
#define TN_EVT_ENABLE 0x0008u
#define TN_DBERR_INFO 0x000Cu
#define TN_SLOT_BASE_LO 0x0010u
#define TN_SLOT_BASE_HI 0x0014u
#define TN_SLOT_COUNT 0x0018u
#define TN_ARB 0x001Cu
#define TN_COAL 0x0020u
#define TN_COAL_TICK 0x0024u
#define TN_PWR 0x0028u
#define TN_CSTS_VIEW 0x002Cu
#define TN_CC_VIEW 0x0030u
#define TN_SGL_SUPPORT 0x0034u

#define TN_ID_VALUE 0x544E0100u

/* SGL_SUPPORT, the SGLS value for Identify Controller */
#define TN_SGL_SUPPORT_DWORD_GRANULAR 0x00000002u
#define TN_SGL_SUPPORT_LONGER_SGL TN_BIT(18)
#define TN_SGL_SUPPORT_VALUE 0x00040002u

/* EVT_STATUS and EVT_ENABLE bits */
#define TN_EVT_INV_DB TN_BIT(0)
#define TN_EVT_ADMIN_CMD TN_BIT(1)
#define TN_EVT_XFER_DONE TN_BIT(2)
#define TN_EVT_SQE_RD_ERR TN_BIT(3)
#define TN_EVT_HOST_WR_ERR TN_BIT(4)
#define TN_EVT_STRAY TN_BIT(5)
#define TN_EVT_ENABLED TN_BIT(6)
#define TN_EVT_RESET_QUIET TN_BIT(7)
#define TN_EVT_SHUTDOWN_QUIET TN_BIT(8)
#define TN_EVT_ABORT_DONE TN_BIT(9)
#define TN_EVT_MB_REFUSED TN_BIT(10)

/* DBERR_INFO */
#define TN_DBERR_VALUE_SHIFT 0
#define TN_DBERR_VALUE_MASK 0x0000FFFFu
#define TN_DBERR_QID_SHIFT 16
#define TN_DBERR_QID_MASK 0x00FF0000u
#define TN_DBERR_CQ_SHIFT 24
#define TN_DBERR_CQ_MASK 0x01000000u
#define TN_DBERR_REASON_SHIFT 25
#define TN_DBERR_REASON_MASK 0x06000000u

#define TN_DBERR_NO_QUEUE 0u
#define TN_DBERR_RANGE 1u
#define TN_DBERR_CQ_HEAD 2u

/* SLOT_BASE */
#define TN_SLOT_BASE_LO_MASK 0xFFFFF000u
#define TN_SLOT_BASE_HI_MASK 0x000000FFu

/* ARB */
#define TN_ARB_AB_SHIFT 0
#define TN_ARB_AB_MASK 0x00000007u
#define TN_ARB_LPW_SHIFT 8
#define TN_ARB_LPW_MASK 0x0000FF00u
#define TN_ARB_MPW_SHIFT 16
#define TN_ARB_MPW_MASK 0x00FF0000u
#define TN_ARB_HPW_SHIFT 24
#define TN_ARB_HPW_MASK 0xFF000000u

/* COAL and COAL_TICK */
#define TN_COAL_THR_SHIFT 0
#define TN_COAL_THR_MASK 0x000000FFu
#define TN_COAL_TIME_SHIFT 8
#define TN_COAL_TIME_MASK 0x0000FF00u
#define TN_COAL_TICK_MASK 0x0000FFFFu

/* PWR */
#define TN_PWR_HYST_SHIFT 0
#define TN_PWR_HYST_MASK 0x0000000Fu
#define TN_PWR_IDLE_THR_SHIFT 16
#define TN_PWR_IDLE_THR_MASK 0xFFFF0000u

/* Sequencer */
#define TN_CTL_STATUS 0x0100u
#define TN_CTL_ACK 0x0104u
#define TN_CTL_FATAL 0x0108u

#define TN_CTL_STATUS_STATE_SHIFT 0
#define TN_CTL_STATUS_STATE_MASK 0x0000000Fu
#define TN_CTL_STATUS_RESET_WAIT TN_BIT(4)
#define TN_CTL_STATUS_SHUTDOWN_WAIT TN_BIT(5)

#define TN_CTL_STATE_OFF 0u
#define TN_CTL_STATE_LOAD 1u
#define TN_CTL_STATE_FAILED 2u
#define TN_CTL_STATE_READY 3u
#define TN_CTL_STATE_SHUT_DRAIN 4u
#define TN_CTL_STATE_SHUT_ACK 5u
#define TN_CTL_STATE_SHUT_DONE 6u
#define TN_CTL_STATE_RESET_CANCEL 7u
#define TN_CTL_STATE_RESET_DRAIN 8u
#define TN_CTL_STATE_RESET_ACK 9u
#define TN_CTL_STATE_CLEAR 10u
#define TN_CTL_STATE_FLR_DONE 11u

#define TN_CTL_ACK_RESET TN_BIT(0)
#define TN_CTL_ACK_SHUTDOWN TN_BIT(1)
#define TN_CTL_FATAL_SET TN_BIT(0)

/* Abort slots */
#define TN_ABORT_SLOTS 4u
#define TN_ABORT_CTRL(n) (0x0110u + 16u * (n))
#define TN_ABORT_ID(n) (0x0114u + 16u * (n))

#define TN_ABORT_CTRL_ARM TN_BIT(0)
#define TN_ABORT_CTRL_RELEASE TN_BIT(1)
#define TN_ABORT_CTRL_ARMED TN_BIT(0)
#define TN_ABORT_CTRL_CLOSED TN_BIT(1)
#define TN_ABORT_CTRL_ABORTED TN_BIT(2)

#define TN_ABORT_ID_CID_SHIFT 0
#define TN_ABORT_ID_CID_MASK 0x0000FFFFu
#define TN_ABORT_ID_SQID_SHIFT 16
#define TN_ABORT_ID_SQID_MASK 0x00FF0000u

/* Per-vector coalescing disable, one bit per vector */
#define TN_VEC_CD(k) (0x0200u + 4u * (k))
#define TN_VEC_CD_WORD(vec) TN_VEC_CD((vec) >> 5)
#define TN_VEC_CD_BIT(vec) TN_BIT((vec) & 31u)

/* Namespace table, entry n describes NSID n + 1 */
#define TN_NS_ENTRY(n) (0x0400u + 16u * (n))
#define TN_NS_SIZE_LO 0x0u
#define TN_NS_SIZE_HI 0x4u
#define TN_NS_CFG 0x8u
#define TN_NS_CFG_ACTIVE TN_BIT(0)
#define TN_NS_CFG_4K TN_BIT(1)

/* Admin mailbox */
#define TN_MB_POP 0x0800u
#define TN_MB_SEL 0x0804u
#define TN_MB_HOLD 0x0808u
#define TN_MB_STATUS 0x080Cu
#define TN_XFER_ADDR_LO 0x0810u
#define TN_XFER_ADDR_HI 0x0814u
#define TN_XFER_OFFSET 0x0818u
#define TN_XFER_CTRL 0x081Cu
#define TN_XFER_DONE 0x0820u
#define TN_CPL_DW0 0x0824u
#define TN_CPL_CTRL 0x0828u
#define TN_XFER_TOTAL 0x082Cu
#define TN_MB_REFUSE 0x0830u
#define TN_MB_SQE(i) (0x0840u + 4u * (i))

#define TN_MB_TAG_MASK 0x000003FFu
#define TN_MB_POP_VALID TN_BIT(31)
#define TN_MB_HOLD_SET TN_BIT(31)

#define TN_MB_STATUS_QUEUED_SHIFT 0
#define TN_MB_STATUS_QUEUED_MASK 0x000007FFu
#define TN_MB_STATUS_HELD_SHIFT 16
#define TN_MB_STATUS_HELD_MASK 0x07FF0000u
#define TN_MB_STATUS_XFER_FULL TN_BIT(31)

#define TN_XFER_OFFSET_MASK 0x003FFFFFu
#define TN_XFER_TOTAL_MASK 0x003FFFFFu
#define TN_XFER_CTRL_TAG_SHIFT 0
#define TN_XFER_CTRL_TAG_MASK 0x000003FFu
#define TN_XFER_CTRL_LEN_SHIFT 13
#define TN_XFER_CTRL_LEN_MASK 0x03FFE000u
#define TN_XFER_CTRL_H2C TN_BIT(31)

#define TN_XFER_DONE_VALID TN_BIT(31)
#define TN_XFER_DONE_ERROR TN_BIT(30)

#define TN_CPL_CTRL_TAG_SHIFT 0
#define TN_CPL_CTRL_TAG_MASK 0x000003FFu
#define TN_CPL_CTRL_STATUS_SHIFT 17
#define TN_CPL_CTRL_STATUS_MASK 0xFFFE0000u

#define TN_MB_REFUSE_TAG_SHIFT 0
#define TN_MB_REFUSE_TAG_MASK 0x000003FFu
#define TN_MB_REFUSE_REQ_SHIFT 12
#define TN_MB_REFUSE_REQ_MASK 0x00003000u
#define TN_MB_REFUSE_REQ_XFER 1u
#define TN_MB_REFUSE_REQ_CPL 2u
#define TN_MB_REFUSE_REQ_HOLD 3u
#define TN_MB_REFUSE_MORE TN_BIT(30)
#define TN_MB_REFUSE_VALID TN_BIT(31)

/* Queue tables, field f of queue q */
#define TN_QT_SQ(q, f) (0x4000u + 0x20u * (q) + 4u * (f))
#define TN_QT_CQ(q, f) (0x6000u + 0x20u * (q) + 4u * (f))

#define TN_QT_BASE_LO 0u
#define TN_QT_BASE_HI 1u
#define TN_QT_SIZE 2u
#define TN_QT_CFG 3u
#define TN_QT_SQ_TAIL 4u
#define TN_QT_SQ_ISSUE_HEAD 5u
#define TN_QT_SQ_HEAD 6u
#define TN_QT_SQ_OUTSTANDING 7u
#define TN_QT_CQ_HEAD 4u
#define TN_QT_CQ_TAIL 5u
#define TN_QT_CQ_PHASE 6u
#define TN_QT_CQ_INFLIGHT 7u

#define TN_QT_SQ_CFG_CQID_SHIFT 0
#define TN_QT_SQ_CFG_CQID_MASK 0x000000FFu
#define TN_QT_SQ_CFG_PRIO_SHIFT 8
#define TN_QT_SQ_CFG_PRIO_MASK 0x00000300u
#define TN_QT_CQ_CFG_VECTOR_SHIFT 0
#define TN_QT_CQ_CFG_VECTOR_MASK 0x000000FFu
#define TN_QT_CQ_CFG_IEN TN_BIT(8)
#define TN_QT_CFG_EXISTS TN_BIT(16)
#define TN_QT_CQ_PHASE_BIT TN_BIT(0)
#define TN_QT_CQ_WAITING TN_BIT(1)

#endif /* TN_REGS_H */

#ifndef BMX_REGS_H
#define BMX_REGS_H

/* register offsets */
#define BMX_REG_ID           0x000u
#define BMX_REG_CTRL         0x004u
#define BMX_REG_STATUS       0x008u
#define BMX_REG_IRQ_STATUS   0x00Cu
#define BMX_REG_IRQ_ENABLE   0x010u
#define BMX_REG_RING_BASE_LO 0x014u
#define BMX_REG_RING_BASE_HI 0x018u
#define BMX_REG_RING_SIZE    0x01Cu
#define BMX_REG_RING_TAIL    0x020u
#define BMX_REG_RING_HEAD    0x024u
#define BMX_REG_COMP_BASE_LO 0x028u
#define BMX_REG_COMP_BASE_HI 0x02Cu
#define BMX_REG_ERROR_INFO   0x030u
#define BMX_REG_JOB_COUNT    0x034u

#define BMX_ID_VALUE 0x424D0100u

/* CTRL */
#define BMX_CTRL_ENABLE (1u << 0)
#define BMX_CTRL_RESUME (1u << 1)

/* STATUS */
#define BMX_STATUS_BUSY       (1u << 0)
#define BMX_STATUS_HALTED     (1u << 1)
#define BMX_STATUS_CODE_SHIFT 8
#define BMX_STATUS_CODE_MASK  (0xFFu << BMX_STATUS_CODE_SHIFT)

/* IRQ_STATUS and IRQ_ENABLE */
#define BMX_IRQ_DONE  (1u << 0)
#define BMX_IRQ_ERROR (1u << 1)

/* ring and completion bases */
#define BMX_RING_BASE_LO_MASK 0xFFFFFFC0u
#define BMX_COMP_BASE_LO_MASK 0xFFFFFFE0u
#define BMX_BASE_HI_MASK      0x0000FFFFu
#define BMX_RING_SIZE_MASK    0x1Fu
#define BMX_RING_SIZE_MIN     1u
#define BMX_RING_SIZE_MAX     16u
#define BMX_RING_INDEX_MASK   0xFFFFu

/* ERROR_INFO */
#define BMX_ERROR_INFO_INDEX_MASK 0xFFFFu
#define BMX_ERROR_INFO_RESP_SHIFT 16
#define BMX_ERROR_INFO_RESP_MASK  (0x3u << BMX_ERROR_INFO_RESP_SHIFT)

/* axi responses */
#define BMX_RESP_OKAY   0u
#define BMX_RESP_EXOKAY 1u
#define BMX_RESP_SLVERR 2u
#define BMX_RESP_DECERR 3u

/* descriptor words */
#define BMX_DESC_BYTES 64u
#define BMX_DESC_WORDS 16u

#define BMX_DESC_CTL        0
#define BMX_DESC_MN         1
#define BMX_DESC_K_A_HI     2
#define BMX_DESC_A_LO       3
#define BMX_DESC_A_STRIDE   4
#define BMX_DESC_B_LO       5
#define BMX_DESC_B_C_HI     6
#define BMX_DESC_C_LO       7
#define BMX_DESC_B_STRIDE   8
#define BMX_DESC_C_STRIDE   9
#define BMX_DESC_SA_LO      10
#define BMX_DESC_SA_SB_HI   11
#define BMX_DESC_SB_LO      12
#define BMX_DESC_CS_LO      13
#define BMX_DESC_CS_BIAS_HI 14
#define BMX_DESC_BIAS_LO    15

/* words holding two 16-bit fields: low field in bits 15:0, high field in bits 31:16 */
#define BMX_DESC_LOW_MASK   0xFFFFu
#define BMX_DESC_HIGH_SHIFT 16

/* control word */
#define BMX_CTL_IN_FMT_SHIFT  0
#define BMX_CTL_IN_FMT_MASK   (0x7u << BMX_CTL_IN_FMT_SHIFT)
#define BMX_CTL_OUT_FMT_SHIFT 4
#define BMX_CTL_OUT_FMT_MASK  (0x7u << BMX_CTL_OUT_FMT_SHIFT)
#define BMX_CTL_TRANS_A       (1u << 8)
#define BMX_CTL_TRANS_B       (1u << 9)
#define BMX_CTL_RELU          (1u << 10)
#define BMX_CTL_C_IN          (1u << 11)
#define BMX_CTL_COL_SCALE     (1u << 12)
#define BMX_CTL_BIAS          (1u << 13)
#define BMX_CTL_FENCE         (1u << 14)
#define BMX_CTL_RESERVED_MASK 0xFFFF8088u

/* input formats */
#define BMX_IN_INT8  0u
#define BMX_IN_E4M3  1u
#define BMX_IN_E5M2  2u
#define BMX_IN_MXFP4 3u

/* output formats */
#define BMX_OUT_FP32  0u
#define BMX_OUT_INT32 1u
#define BMX_OUT_BF16  2u
#define BMX_OUT_E4M3  3u
#define BMX_OUT_INT8  4u

#define BMX_DIM_MAX 65535u

/* completion record */
#define BMX_REC_BYTES       32u
#define BMX_REC_INDEX_MASK  0x0000FFFFu
#define BMX_REC_CODE_SHIFT  16
#define BMX_REC_CODE_MASK   (0xFFu << BMX_REC_CODE_SHIFT)
#define BMX_REC_VALID       (1u << 31)
#define BMX_REC_WORD_STATUS 0
#define BMX_REC_WORD_COUNT  1

/* error codes */
#define BMX_ERR_NONE         0x00u
#define BMX_ERR_ZERO_DIM     0x01u
#define BMX_ERR_RESERVED     0x02u
#define BMX_ERR_C_STRIDE     0x03u
#define BMX_ERR_EXTENT       0x04u
#define BMX_ERR_DESC_READ    0x10u
#define BMX_ERR_OPERAND_READ 0x11u
#define BMX_ERR_SCALE_READ   0x12u
#define BMX_ERR_VECTOR_READ  0x13u
#define BMX_ERR_C_READ       0x14u
#define BMX_ERR_C_WRITE      0x15u
#define BMX_ERR_RECORD_WRITE 0xFFu

#endif

#ifndef BMX_ATT_REGS_H
#define BMX_ATT_REGS_H

/* the register map, register bits, responses and completion record are the
   matrix engine's, apart from the identifier and the ring base alignment */
#include "bmx_regs.h"

#define BMX_ATT_ID_VALUE 0x42410001u

#define BMX_ATT_RING_BASE_LO_MASK 0xFFFFFF80u

/* descriptor words */
#define BMX_ATT_DESC_BYTES 128u
#define BMX_ATT_DESC_WORDS 32u

#define BMX_ATT_DESC_CTL          0
#define BMX_ATT_DESC_SHAPE        1
#define BMX_ATT_DESC_LSEQ         2
#define BMX_ATT_DESC_S            3
#define BMX_ATT_DESC_L            4
#define BMX_ATT_DESC_SCALE        5
#define BMX_ATT_DESC_V_SCALE      6
#define BMX_ATT_DESC_TABLE_LO     8
#define BMX_ATT_DESC_TABLE_HI     9
#define BMX_ATT_DESC_K_LO         10
#define BMX_ATT_DESC_K_HI         11
#define BMX_ATT_DESC_V_LO         12
#define BMX_ATT_DESC_V_HI         13
#define BMX_ATT_DESC_PAGE_STRIDE  14
#define BMX_ATT_DESC_TOKEN_STRIDE 15
#define BMX_ATT_DESC_Q_LO         16
#define BMX_ATT_DESC_Q_HI         17
#define BMX_ATT_DESC_Q_HEAD       18
#define BMX_ATT_DESC_Q_TOKEN      19
#define BMX_ATT_DESC_O_LO         20
#define BMX_ATT_DESC_O_HI         21
#define BMX_ATT_DESC_O_HEAD       22
#define BMX_ATT_DESC_O_TOKEN      23
#define BMX_ATT_DESC_STATS_LO     24
#define BMX_ATT_DESC_STATS_HI     25
#define BMX_ATT_DESC_NEW_K_LO     26
#define BMX_ATT_DESC_NEW_K_HI     27
#define BMX_ATT_DESC_NEW_V_LO     28
#define BMX_ATT_DESC_NEW_V_HI     29
#define BMX_ATT_DESC_NEW_STRIDE   30

/* control word */
#define BMX_ATT_CTL_KV_FMT_SHIFT  0
#define BMX_ATT_CTL_KV_FMT_MASK   (0x3u << BMX_ATT_CTL_KV_FMT_SHIFT)
#define BMX_ATT_CTL_OUT_BF16      (1u << 4)
#define BMX_ATT_CTL_PARTIAL       (1u << 5)
#define BMX_ATT_CTL_CAUSAL        (1u << 6)
#define BMX_ATT_CTL_APPEND        (1u << 7)
#define BMX_ATT_CTL_FENCE         (1u << 8)
#define BMX_ATT_CTL_RESERVED_MASK 0xFFFFFE0Cu

#define BMX_ATT_KV_BF16 0u
#define BMX_ATT_KV_E4M3 1u
#define BMX_ATT_KV_E5M2 2u

/* shape word: G, T, D code (64 << code), P code (16 << code) */
#define BMX_ATT_SHAPE_G_SHIFT         0
#define BMX_ATT_SHAPE_G_MASK          (0x1Fu << BMX_ATT_SHAPE_G_SHIFT)
#define BMX_ATT_SHAPE_T_SHIFT         8
#define BMX_ATT_SHAPE_T_MASK          (0x1Fu << BMX_ATT_SHAPE_T_SHIFT)
#define BMX_ATT_SHAPE_D_SHIFT         16
#define BMX_ATT_SHAPE_D_MASK          (0x3u << BMX_ATT_SHAPE_D_SHIFT)
#define BMX_ATT_SHAPE_P_SHIFT         20
#define BMX_ATT_SHAPE_P_MASK          (0x7u << BMX_ATT_SHAPE_P_SHIFT)
#define BMX_ATT_SHAPE_RESERVED_MASK   0xFF8CE0E0u
#define BMX_ATT_D_64                  0u
#define BMX_ATT_D_128                 1u
#define BMX_ATT_D_256                 2u
#define BMX_ATT_P_CODE_MAX            4u

/* lengths and positions, 20 bits each */
#define BMX_ATT_LEN_MASK          0x000FFFFFu
#define BMX_ATT_LEN_RESERVED_MASK 0xFFF00000u

#define BMX_ATT_ROWS_MAX  16u
#define BMX_ATT_BLOCK     16u
#define BMX_ATT_ALIGN     32u
#define BMX_ATT_STATS_ROW 8u

/* error codes */
#define BMX_ATT_ERR_NONE         0x00u
#define BMX_ATT_ERR_SHAPE        0x01u
#define BMX_ATT_ERR_RESERVED     0x02u
#define BMX_ATT_ERR_STRIDE       0x03u
#define BMX_ATT_ERR_EXTENT       0x04u
#define BMX_ATT_ERR_NO_POSITION  0x05u
#define BMX_ATT_ERR_DESC_READ    0x10u
#define BMX_ATT_ERR_TABLE_READ   0x11u
#define BMX_ATT_ERR_Q_READ       0x12u
#define BMX_ATT_ERR_K_READ       0x13u
#define BMX_ATT_ERR_V_READ       0x14u
#define BMX_ATT_ERR_APPEND_READ  0x15u
#define BMX_ATT_ERR_PAGE         0x16u
#define BMX_ATT_ERR_O_WRITE      0x18u
#define BMX_ATT_ERR_STATS_WRITE  0x19u
#define BMX_ATT_ERR_APPEND_WRITE 0x1Au
#define BMX_ATT_ERR_RECORD_WRITE 0xFFu

#endif

`ifndef BMX_ATT_DEFS_VH
`define BMX_ATT_DEFS_VH

`include "bmx_defs.vh"

// job geometry
`define BMX_ATT_ROWS 16
`define BMX_ATT_ROW_W 4
`define BMX_ATT_ROWS_W 5
`define BMX_ATT_LANES 8
`define BMX_ATT_LANE_W 3
`define BMX_ATT_BLOCK 16
`define BMX_ATT_BLOCK_W 4
`define BMX_ATT_DIM_MAX 256
`define BMX_ATT_DIM_W 9
`define BMX_ATT_SLICE 16
`define BMX_ATT_SLICES_W 4
`define BMX_ATT_POS_W 20
`define BMX_ATT_PAGE_NUM_W 32
`define BMX_ATT_BLOCKS_W 16

// contexts: two jobs hold a q buffer and an accumulator buffer each
`define BMX_ATT_CTXS 2
`define BMX_ATT_CTX_W 1

// block floating point
`define BMX_ATT_SIG_W 16
`define BMX_ATT_SIG_FRAC 14
`define BMX_ATT_EXP_W 9
`define BMX_ATT_CLASS_W 2
`define BMX_ATT_DOT_W 40
`define BMX_ATT_P_W 17
`define BMX_ATT_P_FRAC 16
`define BMX_ATT_PSUM_W 21
`define BMX_ATT_PV_W 38
`define BMX_ATT_DELTA_W 21

// exp2 table, 65 entries of 2^(20 - i/64)
`define BMX_ATT_EXP2_INDEX_W 6
`define BMX_ATT_EXP2_FRAC_W 10
`define BMX_ATT_EXP2_W 21
`define BMX_ATT_EXP2_LIMIT 20

// reciprocal seed table, 128 entries
`define BMX_ATT_RCP_INDEX_W 7
`define BMX_ATT_RCP_SEED_W 16
`define BMX_ATT_RCP_W 34

// element and score classes
`define BMX_ATT_CLASS_FINITE 2'd0
`define BMX_ATT_CLASS_PINF 2'd1
`define BMX_ATT_CLASS_NINF 2'd2
`define BMX_ATT_CLASS_NAN 2'd3

// kv rings: 1024 beats each, stored as 512 pairs of beats
`define BMX_ATT_RING_BEATS 1024
`define BMX_ATT_RING_AW 10
`define BMX_ATT_SLOTS 8
`define BMX_ATT_SLOT_W 3
`define BMX_ATT_ROW_BEATS_W 5

// a beat is written into a ring within this many cycles of rw_valid, and a
// block is announced no earlier than this many cycles after its last rdone
`define BMX_ATT_KV_COMMIT 4

// read latency of the ring and accumulator read ports, request to data
`define BMX_ATT_KV_RD_LAT 3
`define BMX_ATT_ACC_RD_LAT 2

// q buffer, one word of 16 dimensions per beat, 256 words per context
`define BMX_ATT_Q_AW 9
`define BMX_ATT_Q_ROW_WORDS 16

// accumulator, one word of 8 fp32 values, 512 words per context
`define BMX_ATT_ACC_AW 9
`define BMX_ATT_ACC_ROW_WORDS 32
`define BMX_ATT_ACC_LANES 8

// block table queue in the walker
`define BMX_ATT_TABLE_ENTRIES 128
`define BMX_ATT_TABLE_AW 7

// append staging in the output unit, two rows of up to 16 beats
`define BMX_ATT_APPEND_BEATS 32
`define BMX_ATT_APPEND_AW 5

// read bursts in flight per id in this engine's axi master
`define BMX_ATT_RD_BURSTS_PER_ID 8

// read destinations
`define BMX_ATT_DEST_DESC 3'd0
`define BMX_ATT_DEST_TABLE 3'd1
`define BMX_ATT_DEST_Q 3'd2
`define BMX_ATT_DEST_K 3'd3
`define BMX_ATT_DEST_V 3'd4
`define BMX_ATT_DEST_APPEND 3'd5

// kv formats (control bits 1:0)
`define BMX_ATT_KV_FMT_W 2
`define BMX_ATT_KV_BF16 2'd0
`define BMX_ATT_KV_E4M3 2'd1
`define BMX_ATT_KV_E5M2 2'd2

// head dimension and page size codes
`define BMX_ATT_D_CODE_W 2
`define BMX_ATT_D_64 2'd0
`define BMX_ATT_D_128 2'd1
`define BMX_ATT_D_256 2'd2
`define BMX_ATT_P_CODE_W 3
`define BMX_ATT_P_16 3'd0
`define BMX_ATT_P_256 3'd4

// descriptor control word
`define BMX_ATT_CTL_KV_FMT 1:0
`define BMX_ATT_CTL_OUT_BF16 4
`define BMX_ATT_CTL_PARTIAL 5
`define BMX_ATT_CTL_CAUSAL 6
`define BMX_ATT_CTL_APPEND 7
`define BMX_ATT_CTL_FENCE 8
`define BMX_ATT_CTL_RESERVED_MASK 32'hFFFF_FE0C

// descriptor, word w at bits 32*w+31:32*w of the 1024-bit descriptor
`define BMX_ATT_DESC_W 1024
`define BMX_ATT_DESC_BYTES 128
`define BMX_ATT_DESC_CTL 31:0
`define BMX_ATT_DESC_G 36:32
`define BMX_ATT_DESC_T 44:40
`define BMX_ATT_DESC_D 49:48
`define BMX_ATT_DESC_P 54:52
`define BMX_ATT_DESC_SHAPE_RESERVED_MASK 32'hFF8C_E0E0
`define BMX_ATT_DESC_LSEQ 83:64
`define BMX_ATT_DESC_S 115:96
`define BMX_ATT_DESC_L 147:128
`define BMX_ATT_DESC_LEN_RESERVED_MASK 32'hFFF0_0000
`define BMX_ATT_DESC_SCALE 191:160
`define BMX_ATT_DESC_V_SCALE 223:192
`define BMX_ATT_DESC_WORD7 255:224
`define BMX_ATT_DESC_TABLE_LO 287:256
`define BMX_ATT_DESC_TABLE_HI 319:288
`define BMX_ATT_DESC_K_LO 351:320
`define BMX_ATT_DESC_K_HI 383:352
`define BMX_ATT_DESC_V_LO 415:384
`define BMX_ATT_DESC_V_HI 447:416
`define BMX_ATT_DESC_PAGE_STRIDE 479:448
`define BMX_ATT_DESC_TOKEN_STRIDE 511:480
`define BMX_ATT_DESC_Q_LO 543:512
`define BMX_ATT_DESC_Q_HI 575:544
`define BMX_ATT_DESC_Q_HEAD_STRIDE 607:576
`define BMX_ATT_DESC_Q_TOKEN_STRIDE 639:608
`define BMX_ATT_DESC_O_LO 671:640
`define BMX_ATT_DESC_O_HI 703:672
`define BMX_ATT_DESC_O_HEAD_STRIDE 735:704
`define BMX_ATT_DESC_O_TOKEN_STRIDE 767:736
`define BMX_ATT_DESC_STATS_LO 799:768
`define BMX_ATT_DESC_STATS_HI 831:800
`define BMX_ATT_DESC_NEW_K_LO 863:832
`define BMX_ATT_DESC_NEW_K_HI 895:864
`define BMX_ATT_DESC_NEW_V_LO 927:896
`define BMX_ATT_DESC_NEW_V_HI 959:928
`define BMX_ATT_DESC_NEW_STRIDE 991:960
`define BMX_ATT_DESC_WORD31 1023:992
`define BMX_ATT_ADDR_HI_RESERVED_MASK 32'hFFFF_0000

// register map: the matrix engine's offsets, with its own identifier
`define BMX_ATT_ID_VALUE 32'h4241_0001

// error codes
`define BMX_ATT_ERR_SHAPE 8'h01
`define BMX_ATT_ERR_RESERVED 8'h02
`define BMX_ATT_ERR_STRIDE 8'h03
`define BMX_ATT_ERR_EXTENT 8'h04
`define BMX_ATT_ERR_NO_POSITION 8'h05
`define BMX_ATT_ERR_DESC_READ 8'h10
`define BMX_ATT_ERR_TABLE_READ 8'h11
`define BMX_ATT_ERR_Q_READ 8'h12
`define BMX_ATT_ERR_K_READ 8'h13
`define BMX_ATT_ERR_V_READ 8'h14
`define BMX_ATT_ERR_APPEND_READ 8'h15
`define BMX_ATT_ERR_PAGE 8'h16
`define BMX_ATT_ERR_O_WRITE 8'h18
`define BMX_ATT_ERR_STATS_WRITE 8'h19
`define BMX_ATT_ERR_APPEND_WRITE 8'h1A
`define BMX_ATT_ERR_RECORD_WRITE 8'hFF

// write kinds, for the error code of a failed write response
`define BMX_ATT_WKIND_W 2
`define BMX_ATT_WKIND_O 2'd0
`define BMX_ATT_WKIND_STATS 2'd1
`define BMX_ATT_WKIND_APPEND 2'd2

// fp32 constants
`define BMX_ATT_FP32_QNAN 32'h7FC0_0000
`define BMX_ATT_FP32_NEG_INF 32'hFF80_0000
`define BMX_ATT_FP32_ONE 32'h3F80_0000
`define BMX_ATT_BF16_QNAN 16'h7FC0

`endif

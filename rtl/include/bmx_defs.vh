`ifndef BMX_DEFS_VH
`define BMX_DEFS_VH

// array and group geometry
`define BMX_ROWS 32
`define BMX_COLS 32
`define BMX_GROUP 32
`define BMX_GSUM_W 54
`define BMX_ACC_W 32
`define BMX_CODE_W 8
`define BMX_GRP_FMT_W 2
`define BMX_SCALE_W 8
`define BMX_MAG_W 7
`define BMX_MAG_SHIFT_W 3

// memory port
`define BMX_ADDR_W 48
`define BMX_DATA_W 256
`define BMX_STRB_W 32
`define BMX_ID_W 4
`define BMX_LEN_W 8
`define BMX_RD_IDS 16
`define BMX_RD_BURSTS_PER_ID 4
`define BMX_WR_BURSTS 8
`define BMX_MAX_BURST 16
`define BMX_BEAT_BYTES 32
`define BMX_BEAT_OFFSET_W 5
`define BMX_BYTES_W 13
`define BMX_PAGE_W 12
`define BMX_REQ_BEATS_W 8
`define BMX_BURST_LEN_W 4
`define BMX_RESP_W 2
`define BMX_AXI_SIZE_W 3
`define BMX_AXI_BURST_W 2
`define BMX_AXI_CACHE_W 4
`define BMX_AXI_PROT_W 3
`define BMX_AXI_SIZE_32B 3'd5
`define BMX_AXI_BURST_INCR 2'b01
`define BMX_AXI_CACHE_NORMAL 4'b0011
`define BMX_AXI_PROT_DATA 3'b000
`define BMX_RESP_OKAY 2'b00
`define BMX_RESP_EXOKAY 2'b01
`define BMX_RESP_SLVERR 2'b10
`define BMX_RESP_DECERR 2'b11
`define BMX_RESP_ERROR_BIT 1

// register port
`define BMX_REG_ADDR_W 12
`define BMX_REG_DATA_W 32
`define BMX_REG_STRB_W 4

// jobs in flight inside the engine
`define BMX_JOB_W 2
`define BMX_JOBS 4
`define BMX_INDEX_W 16
`define BMX_ERR_W 8

// scratchpad
`define BMX_SPAD_BANKS 16
`define BMX_HALF_BANKS 8
`define BMX_BANK_WORDS 256
`define BMX_BANK_AW 8
`define BMX_A_BANK_OFFSET 3'd0
`define BMX_B_BANK_OFFSET 3'd4
`define BMX_KP_MAX 256
`define BMX_HALF_BANK_W 3
`define BMX_HALF_STATE_W 2
`define BMX_HALF_FREE 2'd0
`define BMX_HALF_LOADING 2'd1
`define BMX_HALF_LOADED 2'd2
`define BMX_HALF_COMPUTING 2'd3
`define BMX_SCALE_AW 8
`define BMX_SCALE_WORD_W 7

// accumulator
`define BMX_SLOTS 16
`define BMX_SLOT_W 4
`define BMX_SLOT_STATE_W 2
`define BMX_SLOT_FREE 2'd0
`define BMX_SLOT_ACCUMULATING 2'd1
`define BMX_SLOT_DONE 2'd2
`define BMX_SLOT_DRAINING 2'd3
`define BMX_ACC_WORDS 64
`define BMX_ACC_AW 6
`define BMX_ACC_WORDS_PER_TILE_ROW 4
`define BMX_PHASE_W 3

// dimensions
`define BMX_DIM_W 16
`define BMX_TILE_IDX_W 11
`define BMX_STRIDE_W 32

// blocks, panels and tiles
`define BMX_TILES_W 12
`define BMX_BLOCK_W 5
`define BMX_TILE_W 4
`define BMX_KP_W 9
`define BMX_GROUPS_W 4
`define BMX_VALID_W 6
`define BMX_ROW_W 5
`define BMX_COL_W 5
`define BMX_STEP_W 5
`define BMX_PITCH_W 5
`define BMX_ISSUE_W 11
`define BMX_PANEL_ROWS_W 10

// epilogue staging buffer and c rows
`define BMX_STAGE_AW 8
`define BMX_ROW_BEATS_W 7
`define BMX_CIN_AW 8
`define BMX_VEC_AW 6

// output element size, log2 of its bytes
`define BMX_SIZE_W 2
`define BMX_SIZE_BYTE 2'd0
`define BMX_SIZE_HALF 2'd1
`define BMX_SIZE_WORD 2'd2

// input formats (descriptor control bits 2:0)
`define BMX_IN_FMT_W 3
`define BMX_IN_INT8 3'd0
`define BMX_IN_E4M3 3'd1
`define BMX_IN_E5M2 3'd2
`define BMX_IN_MXFP4 3'd3

// output formats (descriptor control bits 6:4)
`define BMX_OUT_FMT_W 3
`define BMX_OUT_FP32 3'd0
`define BMX_OUT_INT32 3'd1
`define BMX_OUT_BF16 3'd2
`define BMX_OUT_E4M3 3'd3
`define BMX_OUT_INT8 3'd4

// group formats inside the array, the low two bits of the input format
`define BMX_GRP_INT8 2'd0
`define BMX_GRP_E4M3 2'd1
`define BMX_GRP_E5M2 2'd2
`define BMX_GRP_MXFP4 2'd3

// descriptor control word fields
`define BMX_CTL_IN_FMT 2:0
`define BMX_CTL_OUT_FMT 6:4
`define BMX_CTL_TRANS_A 8
`define BMX_CTL_TRANS_B 9
`define BMX_CTL_RELU 10
`define BMX_CTL_C_IN 11
`define BMX_CTL_COL_SCALE 12
`define BMX_CTL_BIAS 13
`define BMX_CTL_FENCE 14
`define BMX_CTL_RESERVED_MASK 32'hFFFF_8088

// descriptor words, word w at bits 32*w+31:32*w of the 512-bit descriptor
`define BMX_DESC_W 512
`define BMX_DESC_CTL 31:0
`define BMX_DESC_M 47:32
`define BMX_DESC_N 63:48
`define BMX_DESC_K 79:64
`define BMX_DESC_A_HI 95:80
`define BMX_DESC_A_LO 127:96
`define BMX_DESC_A_STRIDE 159:128
`define BMX_DESC_B_LO 191:160
`define BMX_DESC_B_HI 207:192
`define BMX_DESC_C_HI 223:208
`define BMX_DESC_C_LO 255:224
`define BMX_DESC_B_STRIDE 287:256
`define BMX_DESC_C_STRIDE 319:288
`define BMX_DESC_SA_LO 351:320
`define BMX_DESC_SA_HI 367:352
`define BMX_DESC_SB_HI 383:368
`define BMX_DESC_SB_LO 415:384
`define BMX_DESC_CS_LO 447:416
`define BMX_DESC_CS_HI 463:448
`define BMX_DESC_BIAS_HI 479:464
`define BMX_DESC_BIAS_LO 511:480

// register offsets
`define BMX_REG_ID 12'h000
`define BMX_REG_CTRL 12'h004
`define BMX_REG_STATUS 12'h008
`define BMX_REG_IRQ_STATUS 12'h00C
`define BMX_REG_IRQ_ENABLE 12'h010
`define BMX_REG_RING_BASE_LO 12'h014
`define BMX_REG_RING_BASE_HI 12'h018
`define BMX_REG_RING_SIZE 12'h01C
`define BMX_REG_RING_TAIL 12'h020
`define BMX_REG_RING_HEAD 12'h024
`define BMX_REG_COMP_BASE_LO 12'h028
`define BMX_REG_COMP_BASE_HI 12'h02C
`define BMX_REG_ERROR_INFO 12'h030
`define BMX_REG_JOB_COUNT 12'h034

`define BMX_ID_VALUE 32'h424D_0100

// register bits
`define BMX_CTRL_ENABLE 0
`define BMX_CTRL_RESUME 1
`define BMX_STATUS_BUSY 0
`define BMX_STATUS_HALTED 1
`define BMX_STATUS_CODE 15:8
`define BMX_IRQ_DONE 0
`define BMX_IRQ_ERROR 1

// completion record, first 32-bit word
`define BMX_REC_INDEX 15:0
`define BMX_REC_CODE 23:16
`define BMX_REC_VALID 31
`define BMX_REC_BYTES 32
`define BMX_DESC_BYTES 64

// error codes
`define BMX_ERR_NONE 8'h00
`define BMX_ERR_ZERO_DIM 8'h01
`define BMX_ERR_RESERVED 8'h02
`define BMX_ERR_C_STRIDE 8'h03
`define BMX_ERR_EXTENT 8'h04
`define BMX_ERR_DESC_READ 8'h10
`define BMX_ERR_OPERAND_READ 8'h11
`define BMX_ERR_SCALE_READ 8'h12
`define BMX_ERR_VECTOR_READ 8'h13
`define BMX_ERR_C_READ 8'h14
`define BMX_ERR_C_WRITE 8'h15
`define BMX_ERR_RECORD_WRITE 8'hFF

// read destinations inside the engine
`define BMX_DEST_W 3
`define BMX_DEST_DESC 3'd0
`define BMX_DEST_SPAD_A 3'd1
`define BMX_DEST_SPAD_B 3'd2
`define BMX_DEST_SCALE_A 3'd3
`define BMX_DEST_SCALE_B 3'd4
`define BMX_DEST_C_IN 3'd5
`define BMX_DEST_VECTOR 3'd6
`define BMX_DEST_ADDR_W 12

// load kinds from the sequencer
`define BMX_KIND_W 2
`define BMX_LD_A 2'd0
`define BMX_LD_B 2'd1
`define BMX_LD_SCALE_A 2'd2
`define BMX_LD_SCALE_B 2'd3
`define BMX_KIND_B_BIT 0
`define BMX_KIND_SCALE_BIT 1

// fp32 fields
`define BMX_FP32_EXP_W 8
`define BMX_FP32_FRAC_W 23

// scale and nan constants
`define BMX_E8M0_ONE 8'd127
`define BMX_E8M0_NAN 8'hFF
`define BMX_FP32_QNAN 32'h7FC0_0000
`define BMX_BF16_QNAN 16'h7FC0
`define BMX_E4M3_QNAN 8'h7F

// latency from a group's first K step at lane 0 of the array inputs to the
// first finished group sum at row 0 column 0 of the array outputs
`define BMX_ARRAY_LAT 40

`endif

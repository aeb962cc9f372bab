`include "bmx_defs.vh"

module bmx_epi_pack (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // word entering the lanes, with its latency class
    input wire                                  in_enter,
    input wire                                  in_steps,
    input wire                                  in_direct,
    input wire                                  in_ctx,
    input wire                                  in_first,
    input wire                                  in_final,
    input wire [`BMX_DATA_W / `BMX_ACC_W - 1:0] in_lanes,
    input wire [        `BMX_BEAT_OFFSET_W-1:0] in_offset,
    input wire [               `BMX_SIZE_W-1:0] in_size,
    input wire [                `BMX_JOB_W-1:0] in_job,
    input wire [             `BMX_STAGE_AW-1:0] in_start,

    // converted lanes
    input wire [`BMX_DATA_W-1:0] lane_out,

    // completed beats to staging
    output wire                     first_en,
    output wire [`BMX_STAGE_AW-1:0] first_slot,
    output wire [  `BMX_DATA_W-1:0] first_data,
    output wire [  `BMX_STRB_W-1:0] first_strb,
    output wire                     second_en,
    output wire [  `BMX_DATA_W-1:0] second_data,
    output wire [  `BMX_STRB_W-1:0] second_strb,

    output wire busy
);

  localparam JOB_W = `BMX_JOB_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam STRB_W = `BMX_STRB_W;
  localparam ACC_W = `BMX_ACC_W;
  localparam LANES = DATA_W / ACC_W;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam STAGE_AW = `BMX_STAGE_AW;
  localparam SIZE_W = `BMX_SIZE_W;
  localparam [SIZE_W-1:0] SIZE_BYTE = `BMX_SIZE_BYTE;
  localparam [SIZE_W-1:0] SIZE_HALF = `BMX_SIZE_HALF;
  localparam BYTE_W = 8;
  localparam BYTE_SHIFT = $clog2(BYTE_W);
  localparam HALF_W = 2 * BYTE_W;
  localparam HALF_BYTES = HALF_W / BYTE_W;
  localparam WORD_BYTES = ACC_W / BYTE_W;
  localparam [OFFSET_W:0] BYTE_WORD_BYTES = LANES[OFFSET_W:0];
  localparam [OFFSET_W:0] LAST_OFFSET = {1'b0, {OFFSET_W{1'b1}}};
  localparam LAT_W = 5;
  localparam [LAT_W-1:0] LAT_STEPS = 23;
  localparam [LAT_W-1:0] LAT_CONVERT = 5;
  localparam [LAT_W-1:0] LAT_DIRECT = 2;
  localparam CONVERT_AT = LAT_STEPS - LAT_CONVERT;
  localparam DIRECT_AT = LAT_STEPS - LAT_DIRECT;
  localparam META_W = 1 + 1 + 1 + 1 + LANES + OFFSET_W + SIZE_W + JOB_W + STAGE_AW;

  // word bookkeeping alongside the lanes, entered where the word's latency
  // leaves it
  reg [META_W-1:0] meta_reg[0:LAT_STEPS-1];
  wire [META_W-1:0] meta_in = {
    in_enter, in_ctx, in_first, in_final, in_lanes, in_offset, in_size, in_job, in_start
  };
  wire [META_W-2:0] meta_fields = meta_in[META_W-2:0];

  always @(posedge clk) begin : meta_update
    integer k;
    if (!rst_n || flush) begin
      for (k = 0; k < LAT_STEPS; k = k + 1) begin
        meta_reg[k] <= {META_W{1'b0}};
      end
    end else begin
      meta_reg[0] <= {in_enter && in_steps, meta_fields};
      for (k = 1; k < LAT_STEPS; k = k + 1) begin
        meta_reg[k] <= meta_reg[k-1];
      end
      if (in_enter && !in_steps && !in_direct) begin
        meta_reg[CONVERT_AT] <= meta_in;
      end
      if (in_enter && in_direct) begin
        meta_reg[DIRECT_AT] <= meta_in;
      end
    end
  end

  wire                cv_valid;
  wire                cv_ctx;
  wire                cv_first;
  wire                cv_final;
  wire [   LANES-1:0] cv_lanes;
  wire [OFFSET_W-1:0] cv_offset;
  wire [  SIZE_W-1:0] cv_size;
  wire [   JOB_W-1:0] cv_job;
  wire [STAGE_AW-1:0] cv_start;

  assign {cv_valid, cv_ctx, cv_first, cv_final, cv_lanes, cv_offset, cv_size, cv_job,
          cv_start} = meta_reg[LAT_STEPS-1];

  // byte packing and alignment to the beat grid
  reg [DATA_W-1:0] cv_bytes;
  reg [STRB_W-1:0] cv_mask;

  always @(*) begin : cv_bytes_logic
    integer e;
    cv_bytes = {DATA_W{1'b0}};
    cv_mask  = {STRB_W{1'b0}};
    for (e = 0; e < LANES; e = e + 1) begin
      case (cv_size)
        SIZE_BYTE: begin
          cv_bytes[BYTE_W*e+:BYTE_W] = lane_out[ACC_W*e+:BYTE_W];
          cv_mask[e]                 = cv_lanes[e];
        end
        SIZE_HALF: begin
          cv_bytes[HALF_W*e+:HALF_W] = lane_out[ACC_W*e+:HALF_W];
          cv_mask[HALF_BYTES*e+:HALF_BYTES] = {HALF_BYTES{cv_lanes[e]}};
        end
        default: begin
          cv_bytes[ACC_W*e+:ACC_W] = lane_out[ACC_W*e+:ACC_W];
          cv_mask[WORD_BYTES*e+:WORD_BYTES] = {WORD_BYTES{cv_lanes[e]}};
        end
      endcase
    end
  end

  wire [2*DATA_W-1:0] cv_window = {{DATA_W{1'b0}}, cv_bytes} << {cv_offset, {BYTE_SHIFT{1'b0}}};
  wire [2*STRB_W-1:0] cv_window_mask = {{STRB_W{1'b0}}, cv_mask} << cv_offset;
  wire                cv_cross = ({1'b0, cv_offset} + (BYTE_WORD_BYTES << cv_size)) > LAST_OFFSET;

  reg                 pk_valid_reg;
  reg                 pk_ctx_reg;
  reg                 pk_first_reg;
  reg                 pk_final_reg;
  reg                 pk_cross_reg;
  reg  [   JOB_W-1:0] pk_job_reg;
  reg  [STAGE_AW-1:0] pk_start_reg;
  reg  [2*DATA_W-1:0] pk_window_reg;
  reg  [2*STRB_W-1:0] pk_mask_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pk_valid_reg <= 1'b0;
    end else begin
      pk_valid_reg <= cv_valid;
    end
  end

  always @(posedge clk) begin
    pk_ctx_reg    <= cv_ctx;
    pk_first_reg  <= cv_first;
    pk_final_reg  <= cv_final;
    pk_cross_reg  <= cv_cross;
    pk_job_reg    <= cv_job;
    pk_start_reg  <= cv_start;
    pk_window_reg <= cv_window;
    pk_mask_reg   <= cv_window_mask;
  end

  // beat assembly, one partial beat per context
  reg [DATA_W-1:0] asm_data_reg[0:1];
  reg [STRB_W-1:0] asm_strb_reg[0:1];
  reg [STAGE_AW-1:0] asm_slot_reg[0:1];

  wire [DATA_W-1:0] pk_base_data = pk_first_reg ? {DATA_W{1'b0}} : asm_data_reg[pk_ctx_reg];
  wire [STRB_W-1:0] pk_base_strb = pk_first_reg ? {STRB_W{1'b0}} : asm_strb_reg[pk_ctx_reg];
  wire [STAGE_AW-1:0] pk_slot = pk_first_reg ? pk_start_reg : asm_slot_reg[pk_ctx_reg];
  wire [STRB_W-1:0] pk_low_mask = pk_mask_reg[STRB_W-1:0];
  wire [STRB_W-1:0] pk_high_mask = pk_mask_reg[2*STRB_W-1:STRB_W];
  reg [DATA_W-1:0] pk_merged;

  always @(*) begin : pk_merged_logic
    integer n;
    for (n = 0; n < STRB_W; n = n + 1) begin
      pk_merged[BYTE_W*n+:BYTE_W] = pk_low_mask[n] ? pk_window_reg[BYTE_W*n+:BYTE_W] :
          pk_base_data[BYTE_W*n+:BYTE_W];
    end
  end

  wire pk_live = pk_valid_reg && !poison[pk_job_reg];
  wire pk_write = pk_live && (pk_final_reg || pk_cross_reg);
  wire pk_spill = pk_live && pk_final_reg && (pk_high_mask != {STRB_W{1'b0}});

  always @(posedge clk) begin
    if (pk_live && !pk_final_reg) begin
      if (pk_cross_reg) begin
        asm_data_reg[pk_ctx_reg] <= pk_window_reg[2*DATA_W-1:DATA_W];
        asm_strb_reg[pk_ctx_reg] <= pk_high_mask;
        asm_slot_reg[pk_ctx_reg] <= pk_slot + 1'b1;
      end else begin
        asm_data_reg[pk_ctx_reg] <= pk_merged;
        asm_strb_reg[pk_ctx_reg] <= pk_base_strb | pk_low_mask;
        asm_slot_reg[pk_ctx_reg] <= pk_slot;
      end
    end
  end

  reg pipe_busy;

  always @(*) begin : pipe_busy_logic
    integer k;
    pipe_busy = pk_valid_reg;
    for (k = 0; k < LAT_STEPS; k = k + 1) begin
      pipe_busy = pipe_busy || meta_reg[k][META_W-1];
    end
  end

  assign first_en    = pk_write;
  assign first_slot  = pk_slot;
  assign first_data  = pk_merged;
  assign first_strb  = pk_base_strb | pk_low_mask;
  assign second_en   = pk_spill;
  assign second_data = pk_window_reg[2*DATA_W-1:DATA_W];
  assign second_strb = pk_high_mask;
  assign busy        = pipe_busy;

endmodule

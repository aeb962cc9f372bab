`include "bmx_defs.vh"

module bmx_row_acc (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    flush,
    input wire [   `BMX_JOBS-1:0] poison,
    input wire [`BMX_PHASE_W-1:0] frame_phase,

    // group control, in the cycle column 0 arrives
    input wire                      tk_valid,
    input wire [    `BMX_JOB_W-1:0] tk_job,
    input wire [   `BMX_SLOT_W-1:0] tk_slot,
    input wire                      tk_first,
    input wire                      tk_last,
    input wire [`BMX_GRP_FMT_W-1:0] tk_fmt,
    input wire [  `BMX_SCALE_W-1:0] tk_ascale,

    // group sums, and the column scale one cycle later
    input wire [ `BMX_GSUM_W-1:0] row_sum,
    input wire                    row_nan,
    input wire                    row_pinf,
    input wire                    row_ninf,
    input wire [`BMX_SCALE_W-1:0] col_bscale,

    // drain
    input  wire                   drain_read,
    input  wire [`BMX_ACC_AW-1:0] drain_addr,
    output wire [`BMX_DATA_W-1:0] rd_data,
    input  wire                   final_clear,
    input  wire [ `BMX_SLOTS-1:0] final_clear_mask,
    output wire [ `BMX_SLOTS-1:0] slot_final,
    output wire                   idle
);

  localparam ACC_W = `BMX_ACC_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam SUM_W = `BMX_GSUM_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam SLOT_W = `BMX_SLOT_W;
  localparam SLOTS = `BMX_SLOTS;
  localparam ACC_AW = `BMX_ACC_AW;
  localparam COL_W = `BMX_COL_W;
  localparam LANE_W = 3;
  localparam WORD_W = COL_W - LANE_W;
  localparam LANES = DATA_W / ACC_W;
  localparam DELAY_W = `BMX_PHASE_W;
  localparam FMT_W = `BMX_GRP_FMT_W;
  localparam SCALE_W = `BMX_SCALE_W;
  localparam ALIGN_TAPS = 7;
  localparam [COL_W-1:0] LAST_COL = {COL_W{1'b1}};
  localparam [FMT_W-1:0] FMT_INT8 = `BMX_GRP_INT8;
  localparam [WORD_W-1:0] LAST_WORD = {WORD_W{1'b1}};
  localparam [ACC_W-1:0] FP32_NEG_ZERO = 32'h8000_0000;

  // column tag through the converter
  localparam CONV_TAG_W = DELAY_W + 1 + JOB_W + 1 + 1 + SLOT_W + COL_W;
  localparam TAG_COL = 0;
  localparam TAG_SLOT = TAG_COL + COL_W;
  localparam TAG_FIRST = TAG_SLOT + SLOT_W;
  localparam TAG_LAST = TAG_FIRST + 1;
  localparam TAG_JOB = TAG_LAST + 1;
  localparam TAG_INT = TAG_JOB + JOB_W;
  localparam TAG_DELAY = TAG_INT + 1;

  // column tag through the adder: the low fields of the converter tag
  localparam ADD_TAG_W = TAG_JOB + JOB_W;

  // group capture
  reg active_reg;
  reg [COL_W-1:0] col_reg;
  reg [JOB_W-1:0] grp_job_reg;
  reg [SLOT_W-1:0] grp_slot_reg;
  reg grp_first_reg;
  reg grp_last_reg;
  reg [FMT_W-1:0] grp_fmt_reg;
  reg [SCALE_W-1:0] grp_ascale_reg;
  reg [DELAY_W-1:0] grp_delay_reg;

  // the delay brings column 0 to the aligned stage in frame phase 6
  wire [DELAY_W-1:0] tk_delay = ~frame_phase;

  wire capture = tk_valid || active_reg;
  wire [COL_W-1:0] capture_col = tk_valid ? {COL_W{1'b0}} : (col_reg + 1'b1);
  wire active_next = tk_valid || (active_reg && (capture_col != LAST_COL));

  wire [JOB_W-1:0] cap_job = tk_valid ? tk_job : grp_job_reg;
  wire [SLOT_W-1:0] cap_slot = tk_valid ? tk_slot : grp_slot_reg;
  wire cap_first = tk_valid ? tk_first : grp_first_reg;
  wire cap_last = tk_valid ? tk_last : grp_last_reg;
  wire [FMT_W-1:0] cap_fmt = tk_valid ? tk_fmt : grp_fmt_reg;
  wire [SCALE_W-1:0] cap_ascale = tk_valid ? tk_ascale : grp_ascale_reg;
  wire [DELAY_W-1:0] cap_delay = tk_valid ? tk_delay : grp_delay_reg;
  wire [CONV_TAG_W-1:0] cap_tag = {
    cap_delay, (cap_fmt == FMT_INT8), cap_job, cap_last, cap_first, cap_slot, capture_col
  };

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
    end else begin
      active_reg <= active_next;
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      col_reg <= capture_col;
    end
    if (tk_valid) begin
      grp_job_reg    <= tk_job;
      grp_slot_reg   <= tk_slot;
      grp_first_reg  <= tk_first;
      grp_last_reg   <= tk_last;
      grp_fmt_reg    <= tk_fmt;
      grp_ascale_reg <= tk_ascale;
      grp_delay_reg  <= tk_delay;
    end
  end

  // input registers
  reg                  in_valid_reg;
  reg [CONV_TAG_W-1:0] in_tag_reg;
  reg [     FMT_W-1:0] in_fmt_reg;
  reg [     SUM_W-1:0] in_sum_reg;
  reg                  in_nan_reg;
  reg                  in_pinf_reg;
  reg                  in_ninf_reg;
  reg [   SCALE_W-1:0] in_ascale_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= capture;
    end
  end

  always @(posedge clk) begin
    in_tag_reg    <= cap_tag;
    in_fmt_reg    <= cap_fmt;
    in_sum_reg    <= row_sum;
    in_nan_reg    <= row_nan;
    in_pinf_reg   <= row_pinf;
    in_ninf_reg   <= row_ninf;
    in_ascale_reg <= cap_ascale;
  end

  // scale and round to FP32
  wire                  conv_valid;
  wire [CONV_TAG_W-1:0] conv_tag;
  wire [     ACC_W-1:0] conv_value;
  wire                  conv_busy;

  bmx_racc_convert #(
      .TAG_W(CONV_TAG_W)
  ) u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid_reg),
      .in_tag   (in_tag_reg),
      .in_fmt   (in_fmt_reg),
      .in_sum   (in_sum_reg),
      .in_nan   (in_nan_reg),
      .in_pinf  (in_pinf_reg),
      .in_ninf  (in_ninf_reg),
      .in_ascale(in_ascale_reg),
      .in_bscale(col_bscale),
      .out_valid(conv_valid),
      .out_tag  (conv_tag),
      .out_value(conv_value),
      .busy     (conv_busy)
  );

  // frame alignment. A group can start in any cycle, so each column waits 0
  // to 7 cycles to put lane 0 of every word in frame phase 6. The macro is
  // then read in phase 6 and written in phase 0, and the odd phases are left
  // to the drain. Each column leaves the delay line at the tap of its own delay.
  reg [ALIGN_TAPS-1:0] dly_valid_reg;
  reg [CONV_TAG_W-1:0] dly_tag_reg    [0:ALIGN_TAPS-1];
  reg [     ACC_W-1:0] dly_value_reg  [0:ALIGN_TAPS-1];

  reg                  al_valid_reg;
  reg [CONV_TAG_W-1:0] al_tag_reg;
  reg [     ACC_W-1:0] al_value_reg;

  reg                  al_valid_next;
  reg [CONV_TAG_W-1:0] al_tag_next;
  reg [     ACC_W-1:0] al_value_next;
  reg [ALIGN_TAPS-1:0] dly_valid_next;

  always @(*) begin : al_valid_logic
    integer tap;
    al_valid_next = conv_valid && (conv_tag[TAG_DELAY+:DELAY_W] == {DELAY_W{1'b0}});
    al_tag_next   = al_valid_next ? conv_tag : {CONV_TAG_W{1'b0}};
    al_value_next = al_valid_next ? conv_value : {ACC_W{1'b0}};
    for (tap = 0; tap < ALIGN_TAPS; tap = tap + 1) begin
      if (dly_valid_reg[tap] && (dly_tag_reg[tap][TAG_DELAY+:DELAY_W] == tap[DELAY_W-1:0] + 1'b1)) begin
        al_valid_next = 1'b1;
        al_tag_next   = al_tag_next | dly_tag_reg[tap];
        al_value_next = al_value_next | dly_value_reg[tap];
      end
    end
  end

  always @(*) begin
    dly_valid_next = {dly_valid_reg[ALIGN_TAPS-2:0], conv_valid};
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      dly_valid_reg <= {ALIGN_TAPS{1'b0}};
      al_valid_reg  <= 1'b0;
    end else begin
      dly_valid_reg <= dly_valid_next;
      al_valid_reg  <= al_valid_next;
    end
  end

  always @(posedge clk) begin
    dly_tag_reg[0]   <= conv_tag;
    dly_value_reg[0] <= conv_value;
    al_tag_reg       <= al_tag_next;
    al_value_reg     <= al_value_next;
  end

  genvar shift;
  generate
    for (shift = 1; shift < ALIGN_TAPS; shift = shift + 1) begin : g_delay
      always @(posedge clk) begin
        dly_tag_reg[shift]   <= dly_tag_reg[shift-1];
        dly_value_reg[shift] <= dly_value_reg[shift-1];
      end
    end
  endgenerate

  // accumulator read in frame phase 6, ahead of lane 0
  wire [LANE_W-1:0] al_lane = al_tag_reg[TAG_COL+:LANE_W];
  wire [WORD_W-1:0] al_word = al_tag_reg[TAG_COL+LANE_W+:WORD_W];
  wire [SLOT_W-1:0] al_slot = al_tag_reg[TAG_SLOT+:SLOT_W];
  wire rmw_read = al_valid_reg && (al_lane == {LANE_W{1'b0}}) && !al_tag_reg[TAG_FIRST];
  wire [ACC_AW-1:0] rmw_read_addr = {al_slot, al_word};

  reg read_wait_reg;
  reg [DATA_W-1:0] old_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_wait_reg <= 1'b0;
    end else begin
      read_wait_reg <= rmw_read;
    end
  end

  always @(posedge clk) begin
    if (read_wait_reg) begin
      old_reg <= rd_data;
    end
  end

  // two stages to meet the read data in frame phase 0
  reg                  pre_valid_reg;
  reg [CONV_TAG_W-1:0] pre_tag_reg;
  reg [     ACC_W-1:0] pre_value_reg;
  reg                  mid_valid_reg;
  reg [CONV_TAG_W-1:0] mid_tag_reg;
  reg [     ACC_W-1:0] mid_value_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pre_valid_reg <= 1'b0;
      mid_valid_reg <= 1'b0;
    end else begin
      pre_valid_reg <= al_valid_reg;
      mid_valid_reg <= pre_valid_reg;
    end
  end

  always @(posedge clk) begin
    pre_tag_reg   <= al_tag_reg;
    pre_value_reg <= al_value_reg;
    mid_tag_reg   <= pre_tag_reg;
    mid_value_reg <= pre_value_reg;
  end

  // operands: the first group adds to a zero of the right kind
  wire [   LANE_W-1:0] mid_lane = mid_tag_reg[TAG_COL+:LANE_W];
  wire                 mid_int = mid_tag_reg[TAG_INT];
  wire [    ACC_W-1:0] old_lane = old_reg[ACC_W*mid_lane+:ACC_W];
  wire [    ACC_W-1:0] zero_operand = mid_int ? {ACC_W{1'b0}} : FP32_NEG_ZERO;

  reg                  op_valid_reg;
  reg  [ADD_TAG_W-1:0] op_tag_reg;
  reg                  op_int_reg;
  reg  [    ACC_W-1:0] op_old_reg;
  reg  [    ACC_W-1:0] op_value_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= mid_valid_reg;
    end
  end

  always @(posedge clk) begin
    op_tag_reg   <= mid_tag_reg[ADD_TAG_W-1:0];
    op_int_reg   <= mid_int;
    op_old_reg   <= mid_tag_reg[TAG_FIRST] ? zero_operand : old_lane;
    op_value_reg <= mid_value_reg;
  end

  // accumulate
  wire                 sum_valid;
  wire [ADD_TAG_W-1:0] sum_tag;
  wire [    ACC_W-1:0] sum_value;
  wire                 add_busy;

  bmx_racc_fp_add #(
      .TAG_W(ADD_TAG_W)
  ) u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (op_valid_reg),
      .in_tag   (op_tag_reg),
      .in_int   (op_int_reg),
      .in_a     (op_old_reg),
      .in_b     (op_value_reg),
      .out_valid(sum_valid),
      .out_tag  (sum_tag),
      .out_sum  (sum_value),
      .busy     (add_busy)
  );

  // collect eight lanes, write in frame phase 0
  wire [LANE_W-1:0] sum_lane = sum_tag[TAG_COL+:LANE_W];
  wire [WORD_W-1:0] sum_word = sum_tag[TAG_COL+LANE_W+:WORD_W];
  wire              sum_complete = sum_valid && (sum_lane == {LANE_W{1'b1}});

  reg  [DATA_W-1:0] collect_reg;
  reg               write_pending_reg;
  reg  [ACC_AW-1:0] write_addr_reg;
  reg  [ JOB_W-1:0] write_job_reg;
  reg               write_final_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_pending_reg <= 1'b0;
    end else begin
      write_pending_reg <= sum_complete;
    end
  end

  always @(posedge clk) begin : collect_update
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (sum_valid && (sum_lane == lane[LANE_W-1:0])) begin
        collect_reg[ACC_W*lane+:ACC_W] <= sum_value;
      end
    end
    if (sum_complete) begin
      write_addr_reg  <= {sum_tag[TAG_SLOT+:SLOT_W], sum_word};
      write_job_reg   <= sum_tag[TAG_JOB+:JOB_W];
      write_final_reg <= sum_tag[TAG_LAST] && (sum_word == LAST_WORD);
    end
  end

  // a poisoned job writes nothing, so its slots are never marked final
  wire rmw_write = write_pending_reg && !poison[write_job_reg];

  // final slots
  reg [SLOTS-1:0] slot_final_reg;
  wire [      SLOTS-1:0] final_set = (rmw_write && write_final_reg) ?
      ({{(SLOTS - 1) {1'b0}}, 1'b1} << write_addr_reg[ACC_AW-1:2]) : {SLOTS{1'b0}};
  wire [SLOTS-1:0] final_keep = final_clear ? ~final_clear_mask : {SLOTS{1'b1}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_final_reg <= {SLOTS{1'b0}};
    end else begin
      slot_final_reg <= (slot_final_reg & final_keep) | final_set;
    end
  end

  // accumulator macro, shared by read-modify-write and drain in fixed phases
  wire ram_en = rmw_write || rmw_read || drain_read;
  wire [ACC_AW-1:0] ram_addr = rmw_write ? write_addr_reg : (rmw_read ? rmw_read_addr : drain_addr);

  bmx_ram_sp #(
      .WORDS (`BMX_ACC_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(ACC_AW)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (rmw_write),
      .addr (ram_addr),
      .wdata(collect_reg),
      .rdata(rd_data)
  );

  assign slot_final = slot_final_reg;
  assign idle = !(active_reg || in_valid_reg || conv_busy || (|dly_valid_reg) || al_valid_reg ||
      pre_valid_reg || mid_valid_reg || op_valid_reg || add_busy || write_pending_reg);

endmodule

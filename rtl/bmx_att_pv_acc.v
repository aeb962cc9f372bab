`include "bmx_att_defs.vh"

module bmx_att_pv_acc (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // block sums of one slice and the pass they belong to
    input wire                                                   hold_load,
    input wire [`BMX_ATT_LANES*`BMX_ATT_SLICE*`BMX_ATT_PV_W-1:0] hold_sum,
    input wire [              `BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] hold_nan,
    input wire [              `BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] hold_pinf,
    input wire [              `BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] hold_ninf,
    input wire [              `BMX_ATT_SLICE*`BMX_ATT_EXP_W-1:0] hold_exp,
    input wire [                             `BMX_ATT_CTX_W-1:0] win_ctx,
    input wire                                                   win_pass,
    input wire [                          `BMX_ATT_SLICES_W-1:0] win_slice,
    input wire [                `BMX_ATT_LANES*`BMX_ATT_P_W-1:0] win_corr,
    input wire [                             `BMX_ATT_LANES-1:0] win_first,
    input wire [                             `BMX_ATT_LANES-1:0] win_active,
    input wire                                                   win_final,

    // output unit reads of the other context, one word or an even and odd
    // pair, the odd word in the upper half
    input  wire                       acc_rd_valid,
    input  wire [ `BMX_ATT_CTX_W-1:0] acc_rd_ctx,
    input  wire [`BMX_ATT_ACC_AW-1:0] acc_rd_addr,
    input  wire                       acc_rd_pair,
    output wire [  2*`BMX_DATA_W-1:0] acc_rd_data,

    // last word of a job written
    output wire                      done_valid,
    output wire [`BMX_ATT_CTX_W-1:0] done_ctx,
    output wire                      busy
);

  localparam ACC_W = `BMX_ACC_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam LANE_W = `BMX_ATT_LANE_W;
  localparam SLICE = `BMX_ATT_SLICE;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam P_W = `BMX_ATT_P_W;
  localparam PV_W = `BMX_ATT_PV_W;
  localparam EXP_W = `BMX_ATT_EXP_W;
  localparam AW = `BMX_ATT_ACC_AW;
  localparam MACRO_AW = AW - 1;
  localparam MACROS = 2 * CTXS;
  localparam WORD_LANES = `BMX_ATT_ACC_LANES;
  localparam GSUM_W = `BMX_GSUM_W;
  localparam SCALE_W = `BMX_SCALE_W;
  localparam K_W = 4;
  localparam [K_W-1:0] K_LAST = {K_W{1'b1}};
  localparam [ACC_W-1:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam [ACC_W-1:0] FP32_ONE = `BMX_ATT_FP32_ONE;
  localparam [ACC_W-2:0] FP32_INF_MAG = 31'h7F80_0000;

  // pv · 2^(xv - 30) goes through the matrix engine's converter as an E4M3
  // group sum (lsb 2^-18) with two E8M0 scales whose sum is xv + 242; the
  // split keeps both below 255, which would read as a NaN scale
  localparam SCALE_SUM_W = EXP_W + 1;
  localparam [SCALE_SUM_W-1:0] SCALE_OFFSET = 10'd242;
  localparam [SCALE_SUM_W-1:0] SCALE_MAX = 10'd254;

  // tag through the pipeline: final, write, first, context and word address
  localparam TAG_W = 3 + CTX_W + AW;
  localparam TAG_ADDR = 0;
  localparam TAG_CTX = AW;
  localparam TAG_FIRST = TAG_CTX + CTX_W;
  localparam TAG_WRITE = TAG_FIRST + 1;
  localparam TAG_FINAL = TAG_WRITE + 1;

  // stages from the window cycle to the adder operands
  localparam LEAD = 7;

  // window: one word of 8 values per cycle, two words per row lane. Every
  // window starts in the same cycle parity, and the write comes 15 cycles
  // after the read, so a macro is read in one parity and written in the other.
  reg               win_run_reg;
  reg  [   K_W-1:0] win_k_reg;

  wire              win_on = hold_load || win_run_reg;
  wire [   K_W-1:0] win_k = hold_load ? {K_W{1'b0}} : win_k_reg;
  wire [LANE_W-1:0] win_lane = win_k[K_W-1:1];
  wire              win_half = win_k[0];
  wire              win_active_lane = win_active[win_lane];
  wire              win_first_lane = win_first[win_lane];
  wire              win_read = win_on && win_active_lane && !win_first_lane;
  wire [    AW-1:0] win_addr = {win_pass, win_lane, win_slice, win_half};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      win_run_reg <= 1'b0;
      win_k_reg   <= {K_W{1'b0}};
    end else if (hold_load) begin
      win_run_reg <= 1'b1;
      win_k_reg   <= {{(K_W - 1) {1'b0}}, 1'b1};
    end else if (win_run_reg) begin
      win_run_reg <= (win_k_reg != K_LAST);
      win_k_reg   <= win_k_reg + 1'b1;
    end
  end

  // converter operands of the word
  reg  [     TAG_W-1:0] tag_reg         [        1:LEAD];
  reg  [        LEAD:1] stage_valid_reg;
  reg  [     ACC_W-1:0] corr_fp_reg;
  reg  [    GSUM_W-1:0] conv_sum_reg    [0:WORD_LANES-1];
  reg  [WORD_LANES-1:0] conv_nan_reg;
  reg  [WORD_LANES-1:0] conv_pinf_reg;
  reg  [WORD_LANES-1:0] conv_ninf_reg;
  reg  [   SCALE_W-1:0] conv_a_reg      [0:WORD_LANES-1];
  reg  [   SCALE_W-1:0] conv_b_reg      [0:WORD_LANES-1];

  wire [     ACC_W-1:0] corr_fp;

  bmx_att_fixed_fp32 #(
      .WIDTH(P_W),
      .FRAC (`BMX_ATT_P_FRAC)
  ) u_corr_fp (
      .value(win_corr[P_W*win_lane+:P_W]),
      .fp   (corr_fp)
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid_reg <= {LEAD{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[LEAD-1:1], win_on};
    end
  end

  always @(posedge clk) begin : operand_load
    integer index;
    integer source;
    reg [EXP_W-1:0] exponent;
    reg [SCALE_SUM_W-1:0] scale_sum;
    tag_reg[1] <= {
      win_final && (win_k == K_LAST), win_on && win_active_lane, win_first_lane, win_ctx, win_addr
    };
    corr_fp_reg <= corr_fp;
    for (index = 0; index < WORD_LANES; index = index + 1) begin
      source = win_lane * SLICE + win_half * WORD_LANES + index;
      exponent = hold_exp[EXP_W*(win_half*WORD_LANES+index)+:EXP_W];
      scale_sum = {exponent[EXP_W-1], exponent} + SCALE_OFFSET;
      conv_sum_reg[index] <= {
        {(GSUM_W - PV_W) {hold_sum[PV_W*source+PV_W-1]}}, hold_sum[PV_W*source+:PV_W]
      };
      conv_nan_reg[index] <= hold_nan[source];
      conv_pinf_reg[index] <= hold_pinf[source];
      conv_ninf_reg[index] <= hold_ninf[source];
      if (scale_sum > SCALE_MAX) begin
        conv_a_reg[index] <= SCALE_MAX[SCALE_W-1:0];
        conv_b_reg[index] <= scale_sum[SCALE_W-1:0] - SCALE_MAX[SCALE_W-1:0];
      end else begin
        conv_a_reg[index] <= scale_sum[SCALE_W-1:0];
        conv_b_reg[index] <= {SCALE_W{1'b0}};
      end
    end
  end

  genvar stage;
  generate
    for (stage = 2; stage <= LEAD; stage = stage + 1) begin : g_tag
      always @(posedge clk) begin
        tag_reg[stage] <= tag_reg[stage-1];
      end
    end
  endgenerate

  // accumulator macros, even and odd words of each context
  wire [DATA_W-1:0] ram_rdata                                   [0:MACROS-1];
  reg  [DATA_W-1:0] ram_wdata;
  wire              add_valid;
  wire [ TAG_W-1:0] add_tag;
  wire              ram_write = add_valid && add_tag[TAG_WRITE];
  wire [    AW-1:0] write_addr = add_tag[TAG_ADDR+:AW];
  wire [ CTX_W-1:0] write_ctx = add_tag[TAG_CTX+:CTX_W];

  genvar macro;
  generate
    for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_macro
      localparam integer MACRO_CTX = macro / 2;
      localparam integer MACRO_HALF = macro % 2;
      wire pv_read = win_read && (win_ctx == MACRO_CTX[CTX_W-1:0]) && (win_half == MACRO_HALF[0]);
      wire pv_write = ram_write && (write_ctx == MACRO_CTX[CTX_W-1:0]) &&
          (write_addr[0] == MACRO_HALF[0]);
      wire out_read = acc_rd_valid && (acc_rd_ctx == MACRO_CTX[CTX_W-1:0]) &&
          (acc_rd_pair || (acc_rd_addr[0] == MACRO_HALF[0]));
      wire [MACRO_AW-1:0] addr = pv_write ? write_addr[AW-1:1] :
          (pv_read ? win_addr[AW-1:1] : acc_rd_addr[AW-1:1]);

      bmx_ram_sp #(
          .WORDS (1 << MACRO_AW),
          .WIDTH (DATA_W),
          .ADDR_W(MACRO_AW)
      ) u_ram (
          .clk  (clk),
          .en   (pv_read || pv_write || out_read),
          .we   (pv_write),
          .addr (addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata[macro])
      );
    end
  endgenerate

  // old accumulator words, then a correction of 1.0 for an infinite one,
  // which stays infinite even when c is 0
  reg [DATA_W-1:0] old_reg;
  reg [DATA_W-1:0] mul_a_reg;
  reg [ACC_W-1:0] mul_b_reg[0:WORD_LANES-1];
  reg [ACC_W-1:0] corr_dly_reg;

  wire [1:0] tag1_macro = {tag_reg[1][TAG_CTX+:CTX_W], tag_reg[1][TAG_ADDR]};

  always @(posedge clk) begin : mul_operands
    integer index;
    reg [ACC_W-2:0] magnitude;
    old_reg      <= ram_rdata[tag1_macro];
    corr_dly_reg <= corr_fp_reg;
    mul_a_reg    <= old_reg;
    for (index = 0; index < WORD_LANES; index = index + 1) begin
      magnitude = old_reg[ACC_W*index+:ACC_W-1];
      mul_b_reg[index] <= (magnitude == FP32_INF_MAG) ? FP32_ONE : corr_dly_reg;
    end
  end

  // eight lanes: block sum, corrected accumulator and their sum
  wire [WORD_LANES-1:0] conv_busy;
  wire [WORD_LANES-1:0] add_busy_lane;
  wire [ACC_W-1:0] add_sum[0:WORD_LANES-1];
  reg op_valid_reg;
  reg [TAG_W-1:0] op_tag_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= stage_valid_reg[LEAD];
    end
  end

  always @(posedge clk) begin
    op_tag_reg <= tag_reg[LEAD];
  end

  genvar slot;
  generate
    for (slot = 0; slot < WORD_LANES; slot = slot + 1) begin : g_lane
      wire [ACC_W-1:0] bsum;
      wire [ACC_W-1:0] scaled;
      reg  [ACC_W-1:0] bsum_reg;
      reg  [ACC_W-1:0] op_a_reg;
      reg  [ACC_W-1:0] op_b_reg;

      /* verilator lint_off PINCONNECTEMPTY */
      bmx_racc_convert #(
          .TAG_W(1)
      ) u_convert (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (stage_valid_reg[1]),
          .in_tag   (1'b0),
          .in_fmt   (`BMX_GRP_E4M3),
          .in_sum   (conv_sum_reg[slot]),
          .in_nan   (conv_nan_reg[slot]),
          .in_pinf  (conv_pinf_reg[slot]),
          .in_ninf  (conv_ninf_reg[slot]),
          .in_ascale(conv_a_reg[slot]),
          .in_bscale(conv_b_reg[slot]),
          .out_valid(),
          .out_tag  (),
          .out_value(bsum),
          .busy     (conv_busy[slot])
      );
      /* verilator lint_on PINCONNECTEMPTY */

      bmx_epi_fp_mul u_mul (
          .clk        (clk),
          .in_a       (mul_a_reg[ACC_W*slot+:ACC_W]),
          .in_b       (mul_b_reg[slot]),
          .out_product(scaled)
      );

      // the first visible block adds the block sum to -0, leaving it unchanged
      always @(posedge clk) begin
        bsum_reg <= bsum;
        op_a_reg <= tag_reg[LEAD][TAG_FIRST] ? FP32_NEG_ZERO : scaled;
        op_b_reg <= bsum_reg;
      end

      wire lane_valid;
      wire [TAG_W-1:0] lane_tag;

      bmx_racc_fp_add #(
          .TAG_W(TAG_W)
      ) u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (op_valid_reg),
          .in_tag   (op_tag_reg),
          .in_int   (1'b0),
          .in_a     (op_a_reg),
          .in_b     (op_b_reg),
          .out_valid(lane_valid),
          .out_tag  (lane_tag),
          .out_sum  (add_sum[slot]),
          .busy     (add_busy_lane[slot])
      );

      if (slot == 0) begin : g_head
        assign add_valid = lane_valid;
        assign add_tag   = lane_tag;
      end else begin : g_rest
        /* verilator lint_off UNUSEDSIGNAL */  // every lane carries the same tag as lane 0
        wire unused_lane = lane_valid ^ (^lane_tag);
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end
  endgenerate

  always @(*) begin : wdata_logic
    integer index;
    for (index = 0; index < WORD_LANES; index = index + 1) begin
      ram_wdata[ACC_W*index+:ACC_W] = add_sum[index];
    end
  end

  // output unit reads, two cycles to the data
  reg              out_read_reg;
  reg [       1:0] out_macro_reg;
  reg [DATA_W-1:0] out_data_reg;
  reg [DATA_W-1:0] out_odd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_read_reg <= 1'b0;
    end else begin
      out_read_reg <= acc_rd_valid;
    end
  end

  always @(posedge clk) begin
    out_macro_reg <= {acc_rd_ctx, acc_rd_addr[0]};
    if (out_read_reg) begin
      out_data_reg <= ram_rdata[out_macro_reg];
      out_odd_reg  <= ram_rdata[{out_macro_reg[1], 1'b1}];
    end
  end

  assign acc_rd_data = {out_odd_reg, out_data_reg};
  assign done_valid = add_valid && add_tag[TAG_FINAL];
  assign done_ctx = write_ctx;
  assign busy = win_run_reg || hold_load || (|stage_valid_reg) || op_valid_reg || (|conv_busy) ||
      (|add_busy_lane);

endmodule

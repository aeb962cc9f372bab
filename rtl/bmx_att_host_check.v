`include "bmx_att_defs.vh"

module bmx_att_host_check (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire                       start,
    /* verilator lint_off UNUSEDSIGNAL */
    // the softmax and value scales take any value
    input wire [`BMX_ATT_DESC_W-1:0] desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                       read_error,

    output wire                  idle,
    output wire                  done,
    output wire [`BMX_ERR_W-1:0] code
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam POS_W = `BMX_ATT_POS_W;
  localparam STRIDE_W = 32;
  localparam COUNT_W = 5;
  localparam LESS_W = 4;
  localparam ROWS_W = 2 * COUNT_W;
  localparam HEAD_W = LESS_W + STRIDE_W;
  localparam PAIR_W = HEAD_W + 1;
  localparam PAGE_W = POS_W - 4;
  localparam ADDEND_W = PAGE_W + 2;
  localparam STAGES = 3;
  localparam [LESS_W-1:0] LESS_ONE = 4'd1;
  localparam [COUNT_W-1:0] COUNT_MAX = 5'd16;
  localparam [ROWS_W-1:0] ROWS_MAX = 10'd16;
  localparam [POS_W-1:0] POS_ONE = 20'd1;
  localparam [ADDEND_W-1:0] ROW_BYTES_64 = 18'd64;

  // descriptor words
  wire [31:0] control = desc[`BMX_ATT_DESC_CTL];
  wire [31:0] shape_word = desc[63:32];
  wire [31:0] lseq_word = desc[95:64];
  wire [31:0] start_word = desc[127:96];
  wire [31:0] length_word = desc[159:128];

  wire [`BMX_ATT_KV_FMT_W-1:0] kv_fmt = control[`BMX_ATT_CTL_KV_FMT];
  wire out_bf16 = control[`BMX_ATT_CTL_OUT_BF16];
  wire partial = control[`BMX_ATT_CTL_PARTIAL];
  wire causal = control[`BMX_ATT_CTL_CAUSAL];
  wire append = control[`BMX_ATT_CTL_APPEND];
  wire [COUNT_W-1:0] heads = desc[`BMX_ATT_DESC_G];
  wire [COUNT_W-1:0] tokens = desc[`BMX_ATT_DESC_T];
  wire [`BMX_ATT_D_CODE_W-1:0] d_code = desc[`BMX_ATT_DESC_D];
  wire [`BMX_ATT_P_CODE_W-1:0] p_code = desc[`BMX_ATT_DESC_P];
  wire [POS_W-1:0] lseq = desc[`BMX_ATT_DESC_LSEQ];
  wire [POS_W-1:0] slice_start = desc[`BMX_ATT_DESC_S];
  wire [POS_W-1:0] slice_length = desc[`BMX_ATT_DESC_L];

  wire [31:0] table_hi = desc[`BMX_ATT_DESC_TABLE_HI];
  wire [31:0] k_hi = desc[`BMX_ATT_DESC_K_HI];
  wire [31:0] v_hi = desc[`BMX_ATT_DESC_V_HI];
  wire [31:0] q_hi = desc[`BMX_ATT_DESC_Q_HI];
  wire [31:0] o_hi = desc[`BMX_ATT_DESC_O_HI];
  wire [31:0] stats_hi = desc[`BMX_ATT_DESC_STATS_HI];
  wire [31:0] new_k_hi = desc[`BMX_ATT_DESC_NEW_K_HI];
  wire [31:0] new_v_hi = desc[`BMX_ATT_DESC_NEW_V_HI];

  wire [ADDR_W-1:0] table_base = {table_hi[15:0], desc[`BMX_ATT_DESC_TABLE_LO]};
  /* verilator lint_off UNUSEDSIGNAL */
  // only the alignment of the cache bases and the page stride is checked here
  wire [31:0] k_lo = desc[`BMX_ATT_DESC_K_LO];
  wire [31:0] v_lo = desc[`BMX_ATT_DESC_V_LO];
  wire [STRIDE_W-1:0] page_stride = desc[`BMX_ATT_DESC_PAGE_STRIDE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] q_base = {q_hi[15:0], desc[`BMX_ATT_DESC_Q_LO]};
  wire [ADDR_W-1:0] o_base = {o_hi[15:0], desc[`BMX_ATT_DESC_O_LO]};
  wire [ADDR_W-1:0] stats_base = {stats_hi[15:0], desc[`BMX_ATT_DESC_STATS_LO]};
  wire [ADDR_W-1:0] new_k_base = {new_k_hi[15:0], desc[`BMX_ATT_DESC_NEW_K_LO]};
  wire [ADDR_W-1:0] new_v_base = {new_v_hi[15:0], desc[`BMX_ATT_DESC_NEW_V_LO]};
  wire [STRIDE_W-1:0] token_stride = desc[`BMX_ATT_DESC_TOKEN_STRIDE];
  wire [STRIDE_W-1:0] q_head_stride = desc[`BMX_ATT_DESC_Q_HEAD_STRIDE];
  wire [STRIDE_W-1:0] q_token_stride = desc[`BMX_ATT_DESC_Q_TOKEN_STRIDE];
  wire [STRIDE_W-1:0] o_head_stride = desc[`BMX_ATT_DESC_O_HEAD_STRIDE];
  wire [STRIDE_W-1:0] o_token_stride = desc[`BMX_ATT_DESC_O_TOKEN_STRIDE];
  wire [STRIDE_W-1:0] new_stride = desc[`BMX_ATT_DESC_NEW_STRIDE];

  // reserved bits and encodings, with the statistics and new-row fields only when used
  wire hi_reserved = ((table_hi | k_hi | v_hi | q_hi | o_hi) & `BMX_ATT_ADDR_HI_RESERVED_MASK) != 0;
  wire stats_reserved = partial && ((stats_hi & `BMX_ATT_ADDR_HI_RESERVED_MASK) != 0);
  wire new_reserved = append && (((new_k_hi | new_v_hi) & `BMX_ATT_ADDR_HI_RESERVED_MASK) != 0);
  wire word_reserved = ((control & `BMX_ATT_CTL_RESERVED_MASK) != 0) ||
                       ((shape_word & `BMX_ATT_DESC_SHAPE_RESERVED_MASK) != 0) ||
                       (((lseq_word | start_word | length_word) &
                         `BMX_ATT_DESC_LEN_RESERVED_MASK) != 0) ||
                       (desc[`BMX_ATT_DESC_WORD7] != 0) || (desc[`BMX_ATT_DESC_WORD31] != 0);
  wire encoding_reserved = (kv_fmt > `BMX_ATT_KV_E5M2) || (d_code > `BMX_ATT_D_256) ||
                           (p_code > `BMX_ATT_P_256) || (partial && out_bf16);
  wire reserved = word_reserved || hi_reserved || stats_reserved || new_reserved ||
                  encoding_reserved;

  // shape checks that need no sum
  wire count_bad = (heads == {COUNT_W{1'b0}}) || (heads > COUNT_MAX) ||
                   (tokens == {COUNT_W{1'b0}}) || (tokens > COUNT_MAX);
  wire shape_simple = count_bad || (lseq == {POS_W{1'b0}}) ||
                      (slice_length == {POS_W{1'b0}}) || (slice_start[3:0] != 4'd0);

  // alignment of bases and strides
  wire [4:0] low_bits = k_lo[4:0] | v_lo[4:0] | q_base[4:0] | o_base[4:0] |
                        page_stride[4:0] | token_stride[4:0] | q_head_stride[4:0] |
                        q_token_stride[4:0] | o_head_stride[4:0] | o_token_stride[4:0];
  wire stats_unaligned = partial && (stats_base[4:0] != 5'd0);
  wire new_unaligned = append && ((new_k_base[4:0] | new_v_base[4:0] | new_stride[4:0]) != 5'd0);
  wire unaligned = (low_bits != 5'd0) || stats_unaligned || new_unaligned ||
                   (table_base[1:0] != 2'd0);

  // row sizes as shifts of 64 bytes: a cache row is D*e, a Q row 2*D, an O row 2*D or 4*D
  wire [2:0] d_shift = {1'b0, d_code};
  wire [2:0] kv_shift = d_shift + {2'b00, (kv_fmt == `BMX_ATT_KV_BF16)};
  wire [2:0] o_shift = d_shift + (out_bf16 ? 3'd1 : 3'd2);
  wire [ADDEND_W-1:0] kv_row_bytes = ROW_BYTES_64 << kv_shift;
  wire [ADDEND_W-1:0] q_row_bytes = ROW_BYTES_64 << (d_shift + 3'd1);
  wire [ADDEND_W-1:0] o_row_bytes = ROW_BYTES_64 << o_shift;
  wire token_short = ({{(STRIDE_W - ADDEND_W) {1'b0}}, kv_row_bytes} > token_stride);
  wire new_short = append && ({{(STRIDE_W - ADDEND_W) {1'b0}}, kv_row_bytes} > new_stride);
  wire stride_bad = unaligned || token_short || new_short;

  // counts less one for the row offsets, where a count of 16 gives 15
  wire [LESS_W-1:0] heads_less = heads[LESS_W-1:0] - LESS_ONE;
  wire [LESS_W-1:0] tokens_less = tokens[LESS_W-1:0] - LESS_ONE;

  // first stage
  reg [STAGES-1:0] stage_reg;
  reg read_error_reg;
  reg reserved_reg;
  reg shape_simple_reg;
  reg stride_bad_reg;
  reg partial_reg;
  reg causal_reg;
  reg append_reg;
  reg [`BMX_ATT_P_CODE_W-1:0] p_code_reg;
  reg [COUNT_W-1:0] tokens_reg;
  reg [POS_W-1:0] lseq_reg;
  reg [POS_W:0] slice_end_reg;
  reg [POS_W:0] causal_end_reg;
  reg [ADDR_W-1:0] table_base_reg;
  reg [ADDR_W-1:0] q_base_reg;
  reg [ADDR_W-1:0] o_base_reg;
  reg [ADDR_W-1:0] stats_base_reg;
  reg [ADDR_W-1:0] new_k_base_reg;
  reg [ADDR_W-1:0] new_v_base_reg;
  reg [ADDEND_W-1:0] q_last_byte_reg;
  reg [ADDEND_W-1:0] o_last_byte_reg;
  reg [ADDEND_W-1:0] kv_last_byte_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_reg <= {STAGES{1'b0}};
    end else begin
      stage_reg <= {stage_reg[STAGES-2:0], start};
    end
  end

  always @(posedge clk) begin
    if (start) begin
      read_error_reg   <= read_error;
      reserved_reg     <= reserved;
      shape_simple_reg <= shape_simple;
      stride_bad_reg   <= stride_bad;
      partial_reg      <= partial;
      causal_reg       <= causal;
      append_reg       <= append;
      p_code_reg       <= p_code;
      tokens_reg       <= tokens;
      lseq_reg         <= lseq;
      slice_end_reg    <= {1'b0, slice_start} + {1'b0, slice_length};
      causal_end_reg   <= {1'b0, slice_start} + {{(POS_W + 1 - COUNT_W) {1'b0}}, tokens};
      table_base_reg   <= table_base;
      q_base_reg       <= q_base;
      o_base_reg       <= o_base;
      stats_base_reg   <= stats_base;
      new_k_base_reg   <= new_k_base;
      new_v_base_reg   <= new_v_base;
      q_last_byte_reg  <= q_row_bytes - 1'b1;
      o_last_byte_reg  <= o_row_bytes - 1'b1;
      kv_last_byte_reg <= kv_row_bytes - 1'b1;
    end
  end

  // row offsets in carry-save form: (G-1) and (T-1) times the Q, O and new-row strides,
  // and R = G*T for the statistics
  wire [HEAD_W-1:0] q_head_sum;
  wire [HEAD_W-1:0] q_head_carry;
  wire [HEAD_W-1:0] q_token_sum;
  wire [HEAD_W-1:0] q_token_carry;
  wire [HEAD_W-1:0] o_head_sum;
  wire [HEAD_W-1:0] o_head_carry;
  wire [HEAD_W-1:0] o_token_sum;
  wire [HEAD_W-1:0] o_token_carry;
  wire [HEAD_W-1:0] new_sum;
  wire [HEAD_W-1:0] new_carry;
  wire [ROWS_W-1:0] rows_sum;
  wire [ROWS_W-1:0] rows_carry;

  bmx_host_mul #(
      .MULT_W (LESS_W),
      .MCAND_W(STRIDE_W)
  ) u_q_head_mul (
      .clk  (clk),
      .load (start),
      .mult (heads_less),
      .mcand(q_head_stride),
      .sum  (q_head_sum),
      .carry(q_head_carry)
  );

  bmx_host_mul #(
      .MULT_W (LESS_W),
      .MCAND_W(STRIDE_W)
  ) u_q_token_mul (
      .clk  (clk),
      .load (start),
      .mult (tokens_less),
      .mcand(q_token_stride),
      .sum  (q_token_sum),
      .carry(q_token_carry)
  );

  bmx_host_mul #(
      .MULT_W (LESS_W),
      .MCAND_W(STRIDE_W)
  ) u_o_head_mul (
      .clk  (clk),
      .load (start),
      .mult (heads_less),
      .mcand(o_head_stride),
      .sum  (o_head_sum),
      .carry(o_head_carry)
  );

  bmx_host_mul #(
      .MULT_W (LESS_W),
      .MCAND_W(STRIDE_W)
  ) u_o_token_mul (
      .clk  (clk),
      .load (start),
      .mult (tokens_less),
      .mcand(o_token_stride),
      .sum  (o_token_sum),
      .carry(o_token_carry)
  );

  bmx_host_mul #(
      .MULT_W (LESS_W),
      .MCAND_W(STRIDE_W)
  ) u_new_mul (
      .clk  (clk),
      .load (start),
      .mult (tokens_less),
      .mcand(new_stride),
      .sum  (new_sum),
      .carry(new_carry)
  );

  bmx_host_mul #(
      .MULT_W (COUNT_W),
      .MCAND_W(COUNT_W)
  ) u_rows_mul (
      .clk  (clk),
      .load (start),
      .mult (heads),
      .mcand(tokens),
      .sum  (rows_sum),
      .carry(rows_carry)
  );

  // second stage: merge the head and token offsets 4:2, resolve R, compare with Lseq
  function [2*PAIR_W-1:0] merge;
    input [HEAD_W-1:0] a;
    input [HEAD_W-1:0] b;
    input [HEAD_W-1:0] c;
    input [HEAD_W-1:0] d;
    reg [PAIR_W-1:0] first_sum;
    reg [PAIR_W-1:0] first_carry;
    reg [PAIR_W-1:0] second_sum;
    reg [PAIR_W-1:0] second_carry;
    begin
      first_sum = {1'b0, a ^ b ^ c};
      first_carry = {(a & b) | (a & c) | (b & c), 1'b0};
      second_sum = first_sum ^ first_carry ^ {1'b0, d};
      second_carry = {
        (first_sum[PAIR_W-2:0] & first_carry[PAIR_W-2:0]) | (first_sum[PAIR_W-2:0] & d[PAIR_W-2:0]) |
            (first_carry[PAIR_W-2:0] & d[PAIR_W-2:0]),
        1'b0
      };
      merge = {second_sum, second_carry};
    end
  endfunction

  wire [2*PAIR_W-1:0] q_merged = merge(q_head_sum, q_head_carry, q_token_sum, q_token_carry);
  wire [2*PAIR_W-1:0] o_merged = merge(o_head_sum, o_head_carry, o_token_sum, o_token_carry);
  wire [ROWS_W-1:0] rows = rows_sum + rows_carry;
  wire [POS_W:0] lseq_wide = {1'b0, lseq_reg};

  // last position read through the block table, and its page
  wire [POS_W-1:0] table_end = append_reg ? lseq_reg : slice_end_reg[POS_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  // a page holds a multiple of 16 positions
  wire [POS_W-1:0] last_pos = table_end - POS_ONE;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAGE_W-1:0] last_page = last_pos[POS_W-1:4] >> p_code_reg;

  reg shape_reg;
  reg no_position_reg;
  reg partial_late_reg;
  reg append_late_reg;
  reg [PAIR_W-1:0] q_sum_reg;
  reg [PAIR_W-1:0] q_carry_reg;
  reg [PAIR_W-1:0] o_sum_reg;
  reg [PAIR_W-1:0] o_carry_reg;
  reg [HEAD_W-1:0] new_sum_reg;
  reg [HEAD_W-1:0] new_carry_reg;
  reg [ADDEND_W-1:0] stats_last_byte_reg;
  reg [ADDEND_W-1:0] table_last_byte_reg;

  always @(posedge clk) begin
    if (stage_reg[0]) begin
      shape_reg <= shape_simple_reg || (rows > ROWS_MAX) ||
                   ({{(POS_W - COUNT_W) {1'b0}}, tokens_reg} > lseq_reg) ||
                   (slice_end_reg > lseq_wide);
      no_position_reg <= !partial_reg && causal_reg && (causal_end_reg > lseq_wide);
      partial_late_reg <= partial_reg;
      append_late_reg <= append_reg;
      {q_sum_reg, q_carry_reg} <= q_merged;
      {o_sum_reg, o_carry_reg} <= o_merged;
      new_sum_reg <= new_sum;
      new_carry_reg <= new_carry;
      stats_last_byte_reg <= {{(ADDEND_W - ROWS_W - 3) {1'b0}}, rows, 3'b000} - 1'b1;
      table_last_byte_reg <= {last_page, 2'b11};
    end
  end

  // third stage: last byte of every region against 2^48
  localparam PAIR_PAD = ADDR_W - PAIR_W;
  localparam HEAD_PAD = ADDR_W - HEAD_W;

  wire over_q;
  wire over_o;
  wire over_stats;
  wire over_new_k;
  wire over_new_v;
  wire over_table;

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_q_extent (
      .clk   (clk),
      .base  (q_base_reg),
      .sum   ({{PAIR_PAD{1'b0}}, q_sum_reg}),
      .carry ({{PAIR_PAD{1'b0}}, q_carry_reg}),
      .addend(q_last_byte_reg),
      .over  (over_q)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_o_extent (
      .clk   (clk),
      .base  (o_base_reg),
      .sum   ({{PAIR_PAD{1'b0}}, o_sum_reg}),
      .carry ({{PAIR_PAD{1'b0}}, o_carry_reg}),
      .addend(o_last_byte_reg),
      .over  (over_o)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_stats_extent (
      .clk   (clk),
      .base  (stats_base_reg),
      .sum   ({ADDR_W{1'b0}}),
      .carry ({ADDR_W{1'b0}}),
      .addend(stats_last_byte_reg),
      .over  (over_stats)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_new_k_extent (
      .clk   (clk),
      .base  (new_k_base_reg),
      .sum   ({{HEAD_PAD{1'b0}}, new_sum_reg}),
      .carry ({{HEAD_PAD{1'b0}}, new_carry_reg}),
      .addend(kv_last_byte_reg),
      .over  (over_new_k)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_new_v_extent (
      .clk   (clk),
      .base  (new_v_base_reg),
      .sum   ({{HEAD_PAD{1'b0}}, new_sum_reg}),
      .carry ({{HEAD_PAD{1'b0}}, new_carry_reg}),
      .addend(kv_last_byte_reg),
      .over  (over_new_v)
  );

  bmx_host_extent #(
      .ADDEND_W(ADDEND_W)
  ) u_table_extent (
      .clk   (clk),
      .base  (table_base_reg),
      .sum   ({ADDR_W{1'b0}}),
      .carry ({ADDR_W{1'b0}}),
      .addend(table_last_byte_reg),
      .over  (over_table)
  );

  reg shape_late_reg;
  reg no_position_late_reg;
  reg partial_last_reg;
  reg append_last_reg;

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      shape_late_reg       <= shape_reg;
      no_position_late_reg <= no_position_reg;
      partial_last_reg     <= partial_late_reg;
      append_last_reg      <= append_late_reg;
    end
  end

  // first matching code
  wire extent = over_q || over_o || (partial_last_reg && over_stats) ||
                (append_last_reg && (over_new_k || over_new_v)) || over_table;

  assign code = read_error_reg       ? `BMX_ATT_ERR_DESC_READ :
                reserved_reg         ? `BMX_ATT_ERR_RESERVED :
                shape_late_reg       ? `BMX_ATT_ERR_SHAPE :
                stride_bad_reg       ? `BMX_ATT_ERR_STRIDE :
                extent               ? `BMX_ATT_ERR_EXTENT :
                no_position_late_reg ? `BMX_ATT_ERR_NO_POSITION : `BMX_ERR_NONE;

  assign done = stage_reg[STAGES-1];
  assign idle = (stage_reg == {STAGES{1'b0}});

endmodule

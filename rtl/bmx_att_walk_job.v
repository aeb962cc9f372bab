`include "bmx_att_defs.vh"

module bmx_att_walk_job (
    input wire clk,

    // descriptors as the sequencer hands them out
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */  // only the walker's fields are kept
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // query rows and tag of each context
    output wire [`BMX_ATT_CTXS*(`BMX_ATT_ROW_W+1)-1:0] ctx_rows,
    output wire [        `BMX_ATT_CTXS*`BMX_JOB_W-1:0] ctx_tags,

    // job take, field load and the first setup cycle
    input wire                      take,
    input wire [`BMX_ATT_CTX_W-1:0] take_ctx,
    input wire                      load,
    input wire                      setup,

    // fields of the job
    output wire [`BMX_ATT_CTX_W-1:0] job_ctx,
    output wire [    `BMX_JOB_W-1:0] job_tag,
    output wire                      job_append,
    output wire [  `BMX_ATT_ROW_W:0] job_g,
    output wire [  `BMX_ATT_ROW_W:0] job_t,
    output wire [`BMX_ATT_POS_W-1:0] job_s,
    output wire [   `BMX_ADDR_W-1:0] job_k,
    output wire [   `BMX_ADDR_W-1:0] job_v,
    output wire [ `BMX_STRIDE_W-1:0] job_page_stride,
    output wire [ `BMX_STRIDE_W-1:0] job_token_stride,
    output wire [   `BMX_ADDR_W-1:0] job_q,
    output wire [ `BMX_STRIDE_W-1:0] job_q_head,
    output wire [ `BMX_STRIDE_W-1:0] job_q_token,
    output wire [   `BMX_ADDR_W-1:0] job_new_k,
    output wire [   `BMX_ADDR_W-1:0] job_new_v,
    output wire [ `BMX_STRIDE_W-1:0] job_new_stride,

    // shapes, valid one cycle after the load
    output wire [                                 2:0] row_shift,
    output wire [                    `BMX_BYTES_W-1:0] row_bytes,
    output wire [`BMX_ATT_BLOCK_W+`BMX_ATT_P_CODE_W:0] page_less,
    output wire [                `BMX_ATT_BLOCK_W-1:0] page_block0,
    output wire [                    `BMX_BYTES_W-1:0] q_bytes,

    // constants, valid six cycles after the load
    output wire                                                      coalesce,
    output wire [                             `BMX_ATT_BLOCKS_W-1:0] last_block,
    output wire [                                `BMX_ATT_BLOCK_W:0] last_rows,
    output wire [                                   `BMX_ADDR_W-1:0] table_addr,
    output wire [                               `BMX_ATT_BLOCKS_W:0] pages,
    output wire [                               `BMX_ATT_BLOCKS_W:0] push_from,
    output wire [                               `BMX_ATT_BLOCKS_W:0] push_pages,
    output wire [`BMX_ATT_BLOCK_W+`BMX_ATT_P_CODE_W+`BMX_STRIDE_W:0] first_skip,
    output wire [                                     `BMX_ADDR_W:0] limit,
    output wire [                               `BMX_ATT_BLOCKS_W:0] append_index,
    output wire [              `BMX_ATT_BLOCK_W+`BMX_ATT_P_CODE_W:0] append_in_page,
    output wire                                                      append_in_slice,
    output wire [                             `BMX_ATT_BLOCKS_W-1:0] hold_from
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam HALF_W = ADDR_W / 2;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam BYTES_W = `BMX_BYTES_W;
  localparam POS_W = `BMX_ATT_POS_W;
  localparam BLOCKS_W = `BMX_ATT_BLOCKS_W;
  localparam COUNT_W = BLOCKS_W + 1;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam FMT_W = `BMX_ATT_KV_FMT_W;
  localparam D_W = `BMX_ATT_D_CODE_W;
  localparam P_W = `BMX_ATT_P_CODE_W;
  localparam TAB_W = BLOCK_W + P_W + 1;
  localparam PROD_W = TAB_W + STRIDE_W;
  localparam LOW_W = PROD_W / 2;
  localparam [P_W:0] PAGE_SHIFT0 = BLOCK_W;
  localparam [PROD_W-1:0] ROW_BYTES0 = `BMX_BEAT_BYTES;
  localparam [BYTES_W-1:0] Q_BYTES0 = 2 * 64;
  localparam [2:0] ROW_SHIFT0 = 3'd1;

  // a 48-bit address from its high and low words
  function [ADDR_W-1:0] desc_address;
    /* verilator lint_off UNUSEDSIGNAL */  // bits 31:16 of a high word are reserved
    input [STRIDE_W-1:0] high;
    /* verilator lint_on UNUSEDSIGNAL */
    input [STRIDE_W-1:0] low;
    begin
      desc_address = {high[ADDR_W-STRIDE_W-1:0], low};
    end
  endfunction

  // descriptor fields per context
  reg [JOB_W-1:0] cx_job_reg[0:CTXS-1];
  reg [FMT_W-1:0] cx_fmt_reg[0:CTXS-1];
  reg cx_append_reg[0:CTXS-1];
  reg [ROW_W:0] cx_g_reg[0:CTXS-1];
  reg [ROW_W:0] cx_t_reg[0:CTXS-1];
  reg [ROW_W:0] cx_rows_reg[0:CTXS-1];
  reg [D_W-1:0] cx_d_reg[0:CTXS-1];
  reg [P_W-1:0] cx_p_reg[0:CTXS-1];
  reg [POS_W-1:0] cx_lseq_reg[0:CTXS-1];
  reg [POS_W-1:0] cx_s_reg[0:CTXS-1];
  reg [POS_W-1:0] cx_l_reg[0:CTXS-1];
  reg [ADDR_W-1:0] cx_table_reg[0:CTXS-1];
  reg [ADDR_W-1:0] cx_k_reg[0:CTXS-1];
  reg [ADDR_W-1:0] cx_v_reg[0:CTXS-1];
  reg [STRIDE_W-1:0] cx_page_stride_reg[0:CTXS-1];
  reg [STRIDE_W-1:0] cx_token_stride_reg[0:CTXS-1];
  reg [ADDR_W-1:0] cx_q_reg[0:CTXS-1];
  reg [STRIDE_W-1:0] cx_q_head_reg[0:CTXS-1];
  reg [STRIDE_W-1:0] cx_q_token_reg[0:CTXS-1];
  reg [ADDR_W-1:0] cx_new_k_reg[0:CTXS-1];
  reg [ADDR_W-1:0] cx_new_v_reg[0:CTXS-1];
  reg [STRIDE_W-1:0] cx_new_stride_reg[0:CTXS-1];

  wire [ROW_W:0] desc_g = ctx_desc[`BMX_ATT_DESC_G];
  wire [ROW_W:0] desc_t = ctx_desc[`BMX_ATT_DESC_T];
  wire [ROW_W:0] desc_rows = desc_g * desc_t;
  wire [ADDR_W-1:0] desc_table = desc_address(
      ctx_desc[`BMX_ATT_DESC_TABLE_HI], ctx_desc[`BMX_ATT_DESC_TABLE_LO]
  );
  wire [ADDR_W-1:0] desc_k = desc_address(
      ctx_desc[`BMX_ATT_DESC_K_HI], ctx_desc[`BMX_ATT_DESC_K_LO]
  );
  wire [ADDR_W-1:0] desc_v = desc_address(
      ctx_desc[`BMX_ATT_DESC_V_HI], ctx_desc[`BMX_ATT_DESC_V_LO]
  );
  wire [ADDR_W-1:0] desc_q = desc_address(
      ctx_desc[`BMX_ATT_DESC_Q_HI], ctx_desc[`BMX_ATT_DESC_Q_LO]
  );
  wire [ADDR_W-1:0] desc_new_k = desc_address(
      ctx_desc[`BMX_ATT_DESC_NEW_K_HI], ctx_desc[`BMX_ATT_DESC_NEW_K_LO]
  );
  wire [ADDR_W-1:0] desc_new_v = desc_address(
      ctx_desc[`BMX_ATT_DESC_NEW_V_HI], ctx_desc[`BMX_ATT_DESC_NEW_V_LO]
  );

  always @(posedge clk) begin
    if (ctx_valid) begin
      cx_job_reg[ctx_ctx]          <= ctx_job;
      cx_fmt_reg[ctx_ctx]          <= ctx_desc[`BMX_ATT_CTL_KV_FMT];
      cx_append_reg[ctx_ctx]       <= ctx_desc[`BMX_ATT_CTL_APPEND];
      cx_g_reg[ctx_ctx]            <= desc_g;
      cx_t_reg[ctx_ctx]            <= desc_t;
      cx_rows_reg[ctx_ctx]         <= desc_rows;
      cx_d_reg[ctx_ctx]            <= ctx_desc[`BMX_ATT_DESC_D];
      cx_p_reg[ctx_ctx]            <= ctx_desc[`BMX_ATT_DESC_P];
      cx_lseq_reg[ctx_ctx]         <= ctx_desc[`BMX_ATT_DESC_LSEQ];
      cx_s_reg[ctx_ctx]            <= ctx_desc[`BMX_ATT_DESC_S];
      cx_l_reg[ctx_ctx]            <= ctx_desc[`BMX_ATT_DESC_L];
      cx_table_reg[ctx_ctx]        <= desc_table;
      cx_k_reg[ctx_ctx]            <= desc_k;
      cx_v_reg[ctx_ctx]            <= desc_v;
      cx_page_stride_reg[ctx_ctx]  <= ctx_desc[`BMX_ATT_DESC_PAGE_STRIDE];
      cx_token_stride_reg[ctx_ctx] <= ctx_desc[`BMX_ATT_DESC_TOKEN_STRIDE];
      cx_q_reg[ctx_ctx]            <= desc_q;
      cx_q_head_reg[ctx_ctx]       <= ctx_desc[`BMX_ATT_DESC_Q_HEAD_STRIDE];
      cx_q_token_reg[ctx_ctx]      <= ctx_desc[`BMX_ATT_DESC_Q_TOKEN_STRIDE];
      cx_new_k_reg[ctx_ctx]        <= desc_new_k;
      cx_new_v_reg[ctx_ctx]        <= desc_new_v;
      cx_new_stride_reg[ctx_ctx]   <= ctx_desc[`BMX_ATT_DESC_NEW_STRIDE];
    end
  end

  // fields of the job under the walker. They are read one cycle after the take, because the
  // sequencer may broadcast the context in the same cycle as it offers the job.
  reg [CTX_W-1:0] job_ctx_reg;
  reg [JOB_W-1:0] job_tag_reg;
  reg [FMT_W-1:0] job_fmt_reg;
  reg job_append_reg;
  reg [ROW_W:0] job_g_reg;
  reg [ROW_W:0] job_t_reg;
  reg [D_W-1:0] job_d_reg;
  reg [P_W-1:0] job_p_reg;
  reg [POS_W-1:0] job_lseq_reg;
  reg [POS_W-1:0] job_s_reg;
  reg [POS_W-1:0] job_l_reg;
  reg [ADDR_W-1:0] job_table_reg;
  reg [ADDR_W-1:0] job_k_reg;
  reg [ADDR_W-1:0] job_v_reg;
  reg [STRIDE_W-1:0] job_page_stride_reg;
  reg [STRIDE_W-1:0] job_token_stride_reg;
  reg [ADDR_W-1:0] job_q_reg;
  reg [STRIDE_W-1:0] job_q_head_reg;
  reg [STRIDE_W-1:0] job_q_token_reg;
  reg [ADDR_W-1:0] job_new_k_reg;
  reg [ADDR_W-1:0] job_new_v_reg;
  reg [STRIDE_W-1:0] job_new_stride_reg;

  always @(posedge clk) begin
    if (take) begin
      job_ctx_reg <= take_ctx;
    end
    if (load) begin
      job_tag_reg          <= cx_job_reg[job_ctx_reg];
      job_fmt_reg          <= cx_fmt_reg[job_ctx_reg];
      job_append_reg       <= cx_append_reg[job_ctx_reg];
      job_g_reg            <= cx_g_reg[job_ctx_reg];
      job_t_reg            <= cx_t_reg[job_ctx_reg];
      job_d_reg            <= cx_d_reg[job_ctx_reg];
      job_p_reg            <= cx_p_reg[job_ctx_reg];
      job_lseq_reg         <= cx_lseq_reg[job_ctx_reg];
      job_s_reg            <= cx_s_reg[job_ctx_reg];
      job_l_reg            <= cx_l_reg[job_ctx_reg];
      job_table_reg        <= cx_table_reg[job_ctx_reg];
      job_k_reg            <= cx_k_reg[job_ctx_reg];
      job_v_reg            <= cx_v_reg[job_ctx_reg];
      job_page_stride_reg  <= cx_page_stride_reg[job_ctx_reg];
      job_token_stride_reg <= cx_token_stride_reg[job_ctx_reg];
      job_q_reg            <= cx_q_reg[job_ctx_reg];
      job_q_head_reg       <= cx_q_head_reg[job_ctx_reg];
      job_q_token_reg      <= cx_q_token_reg[job_ctx_reg];
      job_new_k_reg        <= cx_new_k_reg[job_ctx_reg];
      job_new_v_reg        <= cx_new_v_reg[job_ctx_reg];
      job_new_stride_reg   <= cx_new_stride_reg[job_ctx_reg];
    end
  end

  // shapes of the job
  wire bf16 = (job_fmt_reg == `BMX_ATT_KV_BF16);
  wire [2:0] shift = ROW_SHIFT0 + {1'b0, job_d_reg} + {2'b00, bf16};
  wire [PROD_W-1:0] row_span = ROW_BYTES0 << shift;
  wire [P_W:0] page_shift = PAGE_SHIFT0 + {1'b0, job_p_reg};
  wire [TAB_W-1:0] page_mask = ({{(TAB_W - 1) {1'b0}}, 1'b1} << page_shift) - 1'b1;
  wire [TAB_W-1:0] start_offset = job_s_reg[TAB_W-1:0] & page_mask;
  wire [POS_W:0] slice_end = {1'b0, job_s_reg} + {1'b0, job_l_reg};
  wire [POS_W:0] table_end = job_append_reg ? {1'b0, job_lseq_reg} : slice_end;
  wire [BYTES_W-1:0] q_span = Q_BYTES0 << job_d_reg;

  // setup 1: products of the token stride, ends, and the larger base
  wire [PROD_W-1:0] span_sum;
  wire [PROD_W-1:0] span_carry;
  wire [PROD_W-1:0] skip_sum;
  wire [PROD_W-1:0] skip_carry;

  bmx_host_mul #(
      .MULT_W (TAB_W),
      .MCAND_W(STRIDE_W)
  ) u_span_mul (
      .clk  (clk),
      .load (setup),
      .mult (page_mask),
      .mcand(job_token_stride_reg),
      .sum  (span_sum),
      .carry(span_carry)
  );

  bmx_host_mul #(
      .MULT_W (TAB_W),
      .MCAND_W(STRIDE_W)
  ) u_skip_mul (
      .clk  (clk),
      .load (setup),
      .mult (start_offset),
      .mcand(job_token_stride_reg),
      .sum  (skip_sum),
      .carry(skip_carry)
  );

  reg coalesce_reg;
  reg [POS_W:0] slice_end_reg;
  reg [POS_W:0] table_end_reg;
  reg [POS_W-1:0] append_first_reg;
  reg [POS_W-1:0] l_less_reg;
  reg k_high_more_reg;
  reg k_high_same_reg;
  reg k_low_more_reg;

  always @(posedge clk) begin
    coalesce_reg     <= (job_token_stride_reg == row_span[STRIDE_W-1:0]);
    slice_end_reg    <= slice_end;
    table_end_reg    <= table_end;
    append_first_reg <= job_lseq_reg - {{(POS_W - ROW_W - 1) {1'b0}}, job_t_reg};
    l_less_reg       <= job_l_reg - 1'b1;
    k_high_more_reg  <= (job_k_reg[ADDR_W-1:HALF_W] > job_v_reg[ADDR_W-1:HALF_W]);
    k_high_same_reg  <= (job_k_reg[ADDR_W-1:HALF_W] == job_v_reg[ADDR_W-1:HALF_W]);
    k_low_more_reg   <= (job_k_reg[HALF_W-1:0] >= job_v_reg[HALF_W-1:0]);
  end

  // setup 2: span of a page less one byte and the skip into the first page, low halves
  wire [PROD_W-1:0] span_a = span_sum ^ span_carry ^ (row_span - 1'b1);
  wire [PROD_W-1:0] span_b = ((span_sum & span_carry) | (span_sum & (row_span - 1'b1)) |
                              (span_carry & (row_span - 1'b1))) << 1;
  wire [LOW_W:0] span_low = {1'b0, span_a[LOW_W-1:0]} + {1'b0, span_b[LOW_W-1:0]};
  wire [LOW_W:0] skip_low = {1'b0, skip_sum[LOW_W-1:0]} + {1'b0, skip_carry[LOW_W-1:0]};

  reg [LOW_W-1:0] span_low_reg;
  reg span_carry_reg;
  reg [PROD_W-LOW_W-1:0] span_high_a_reg;
  reg [PROD_W-LOW_W-1:0] span_high_b_reg;
  reg [LOW_W-1:0] skip_low_reg;
  reg skip_carry_reg;
  reg [PROD_W-LOW_W-1:0] skip_high_a_reg;
  reg [PROD_W-LOW_W-1:0] skip_high_b_reg;
  reg [COUNT_W-1:0] slice_last_reg;
  reg [COUNT_W-1:0] table_last_reg;
  reg [ADDR_W-1:0] max_base_reg;
  reg [BLOCKS_W-1:0] last_block_reg;
  reg [BLOCK_W:0] last_rows_reg;
  reg [BLOCKS_W-1:0] table_start_reg;
  reg append_before_reg;
  reg [BLOCKS_W-1:0] append_lead_reg;
  reg append_in_slice_reg;

  always @(posedge clk) begin
    span_low_reg <= span_low[LOW_W-1:0];
    span_carry_reg <= span_low[LOW_W];
    span_high_a_reg <= span_a[PROD_W-1:LOW_W];
    span_high_b_reg <= span_b[PROD_W-1:LOW_W];
    skip_low_reg <= skip_low[LOW_W-1:0];
    skip_carry_reg <= skip_low[LOW_W];
    skip_high_a_reg <= skip_sum[PROD_W-1:LOW_W];
    skip_high_b_reg <= skip_carry[PROD_W-1:LOW_W];
    slice_last_reg  <= slice_end_reg[POS_W:BLOCK_W] -
        {{(COUNT_W - 1) {1'b0}}, (slice_end_reg[BLOCK_W-1:0] == {BLOCK_W{1'b0}})};
    table_last_reg  <= table_end_reg[POS_W:BLOCK_W] -
        {{(COUNT_W - 1) {1'b0}}, (table_end_reg[BLOCK_W-1:0] == {BLOCK_W{1'b0}})};
    max_base_reg    <= (k_high_more_reg || (k_high_same_reg && k_low_more_reg)) ? job_k_reg :
        job_v_reg;
    last_block_reg <= l_less_reg[POS_W-1:BLOCK_W];
    last_rows_reg <= {1'b0, l_less_reg[BLOCK_W-1:0]} + 1'b1;
    table_start_reg <= (job_append_reg && (append_first_reg < job_s_reg)) ?
        append_first_reg[POS_W-1:BLOCK_W] : job_s_reg[POS_W-1:BLOCK_W];
    append_before_reg <= (append_first_reg <= job_s_reg);
    append_lead_reg <= append_first_reg[POS_W-1:BLOCK_W] - job_s_reg[POS_W-1:BLOCK_W];
    append_in_slice_reg <= job_append_reg && ({1'b0, append_first_reg} < slice_end_reg);
  end

  // setup 3: high halves and page numbers
  wire [ COUNT_W-1:0] first_page = {1'b0, table_start_reg} >> job_p_reg;
  wire [ COUNT_W-1:0] slice_first_page = {1'b0, job_s_reg[POS_W-1:BLOCK_W]} >> job_p_reg;
  wire [ COUNT_W-1:0] slice_page = slice_last_reg >> job_p_reg;
  wire [ COUNT_W-1:0] append_page = {1'b0, append_first_reg[POS_W-1:BLOCK_W]} >> job_p_reg;
  wire [ COUNT_W-1:0] table_page = table_last_reg >> job_p_reg;
  reg  [  PROD_W-1:0] span_reg;
  reg  [  PROD_W-1:0] skip_reg;
  reg  [ COUNT_W-1:0] first_page_reg;
  reg  [ COUNT_W-1:0] slice_page_reg;
  reg  [ COUNT_W-1:0] slice_first_reg;
  reg  [ COUNT_W-1:0] append_page_reg;
  reg  [BLOCKS_W-1:0] hold_block_reg;
  reg  [ COUNT_W-1:0] table_page_reg;

  always @(posedge clk) begin
    span_reg <= {
      span_high_a_reg + span_high_b_reg + {{(PROD_W - LOW_W - 1) {1'b0}}, span_carry_reg},
      span_low_reg
    };
    skip_reg <= {
      skip_high_a_reg + skip_high_b_reg + {{(PROD_W - LOW_W - 1) {1'b0}}, skip_carry_reg},
      skip_low_reg
    };
    first_page_reg <= first_page;
    slice_page_reg <= slice_page;
    slice_first_reg <= slice_first_page;
    append_page_reg <= append_page;
    hold_block_reg <= append_before_reg ? {BLOCKS_W{1'b0}} : append_lead_reg;
    table_page_reg <= table_page;
  end

  // setup 4: page counts and the low halves of the bases
  wire [HALF_W:0] table_low = {1'b0, job_table_reg[HALF_W-1:0]} +
      {{(HALF_W - COUNT_W - 1) {1'b0}}, first_page_reg, 2'b00};
  wire [HALF_W:0] limit_low = {1'b0, max_base_reg[HALF_W-1:0]} + {1'b0, span_reg[HALF_W-1:0]};

  reg [COUNT_W-1:0] pages_reg;
  reg [COUNT_W-1:0] push_pages_reg;
  reg [COUNT_W-1:0] push_from_reg;
  reg [COUNT_W-1:0] append_index_reg;
  reg [HALF_W:0] table_low_reg;
  reg [HALF_W:0] limit_low_reg;

  always @(posedge clk) begin
    pages_reg        <= table_page_reg - first_page_reg + 1'b1;
    push_pages_reg   <= slice_page_reg - slice_first_reg + 1'b1;
    push_from_reg    <= slice_first_reg - first_page_reg;
    append_index_reg <= append_page_reg - first_page_reg;
    table_low_reg    <= table_low;
    limit_low_reg    <= limit_low;
  end

  // setup 5: high halves of the bases
  wire [  HALF_W:0] span_high = {{(ADDR_W - PROD_W + 1) {1'b0}}, span_reg[PROD_W-1:HALF_W]};

  reg  [ADDR_W-1:0] table_addr_reg;
  reg  [  ADDR_W:0] limit_reg;

  always @(posedge clk) begin
    table_addr_reg <= {
      job_table_reg[ADDR_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, table_low_reg[HALF_W]},
      table_low_reg[HALF_W-1:0]
    };
    limit_reg <= {
      {1'b0, max_base_reg[ADDR_W-1:HALF_W]} + span_high + {{HALF_W{1'b0}}, limit_low_reg[HALF_W]},
      limit_low_reg[HALF_W-1:0]
    };
  end


  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      assign ctx_rows[c*(ROW_W+1)+:ROW_W+1] = cx_rows_reg[c];
      assign ctx_tags[c*JOB_W+:JOB_W] = cx_job_reg[c];
    end
  endgenerate

  assign job_ctx = job_ctx_reg;
  assign job_tag = job_tag_reg;
  assign job_append = job_append_reg;
  assign job_g = job_g_reg;
  assign job_t = job_t_reg;
  assign job_s = job_s_reg;
  assign job_k = job_k_reg;
  assign job_v = job_v_reg;
  assign job_page_stride = job_page_stride_reg;
  assign job_token_stride = job_token_stride_reg;
  assign job_q = job_q_reg;
  assign job_q_head = job_q_head_reg;
  assign job_q_token = job_q_token_reg;
  assign job_new_k = job_new_k_reg;
  assign job_new_v = job_new_v_reg;
  assign job_new_stride = job_new_stride_reg;
  assign row_shift = shift;
  assign row_bytes = row_span[BYTES_W-1:0];
  assign page_less = page_mask;
  assign page_block0 = start_offset[TAB_W-1:BLOCK_W];
  assign q_bytes = q_span;
  assign coalesce = coalesce_reg;
  assign last_block = last_block_reg;
  assign last_rows = last_rows_reg;
  assign table_addr = table_addr_reg;
  assign pages = pages_reg;
  assign push_from = push_from_reg;
  assign push_pages = push_pages_reg;
  assign first_skip = skip_reg;
  assign limit = limit_reg;
  assign append_index = append_index_reg;
  assign append_in_page = append_first_reg[TAB_W-1:0] & page_mask;
  assign append_in_slice = append_in_slice_reg;
  assign hold_from = hold_block_reg;

endmodule

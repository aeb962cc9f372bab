`include "bmx_att_defs.vh"

module bmx_att_qk_issue #(
    parameter CREDITS = 8
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // job context
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */  // the job fields that set the passes and the visibility
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      `BMX_JOBS-1:0] poison,

    // query buffer loaded
    input wire                      qload_valid,
    input wire [`BMX_ATT_CTX_W-1:0] qload_ctx,

    // key blocks
    input  wire                       kblk_valid,
    output wire                       kblk_ready,
    input  wire [ `BMX_ATT_CTX_W-1:0] kblk_ctx,
    input  wire [`BMX_ATT_SLOT_W-1:0] kblk_slot,
    input  wire [ `BMX_ATT_POS_W-1:0] kblk_pos0,
    input  wire                       kblk_last,
    output wire                       kfree_valid,

    // chunk requests to the key ring and the query buffer
    output wire                         krd_valid,
    output wire [  `BMX_ATT_SLOT_W-1:0] krd_slot,
    output wire [ `BMX_ATT_BLOCK_W-1:0] krd_pos,
    output wire [`BMX_ATT_SLICES_W-1:0] krd_chunk,
    output wire [   `BMX_ATT_CTX_W-1:0] rd_ctx,
    output wire                         rd_pass,
    output wire                         rd_first,
    output wire                         rd_last,
    output wire [   `BMX_ATT_LANES-1:0] rd_lanes,

    // one credit per position between its last chunk and its score hand-over
    input wire credit_return,

    // position record, in issue order
    output wire                        meta_valid,
    output wire [      `BMX_JOB_W-1:0] meta_job,
    output wire [  `BMX_ATT_CTX_W-1:0] meta_ctx,
    output wire                        meta_pass,
    output wire [`BMX_ATT_BLOCK_W-1:0] meta_pos,
    output wire                        meta_job_last,
    output wire [  `BMX_ATT_LANES-1:0] meta_visible,

    output wire busy
);

  localparam CTXS = `BMX_ATT_CTXS;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam ROWS = `BMX_ATT_ROWS;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam ROWS_W = `BMX_ATT_ROWS_W;
  localparam LANES = `BMX_ATT_LANES;
  localparam LANE_W = `BMX_ATT_LANE_W;
  localparam POS_W = `BMX_ATT_POS_W;
  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam CHUNK_W = `BMX_ATT_SLICES_W;
  localparam CREDIT_W = $clog2(CREDITS + 1);
  localparam [BLOCK_W-1:0] POS_LAST = {BLOCK_W{1'b1}};
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;

  // job table, and the query token of every row, counted out after the job
  // arrives because a row's token is floor(r / G)
  reg [JOB_W-1:0] job_reg[0:CTXS-1];
  reg [CHUNK_W-1:0] chunk_last_reg[0:CTXS-1];
  reg [POS_W-1:0] end_reg[0:CTXS-1];
  reg [POS_W-1:0] base_reg[0:CTXS-1];
  reg [ROWS_W-1:0] tokens_reg[0:CTXS-1];
  reg [CTXS-1:0] causal_reg;
  reg [ROW_W-1:0] tau_reg[0:CTXS*ROWS-1];
  reg [CTXS-1:0] q_ready_reg;
  reg [CTXS-1:0] fill_reg;

  wire [ROWS_W-1:0] desc_g = ctx_desc[`BMX_ATT_DESC_G];
  wire [ROWS_W-1:0] desc_t = ctx_desc[`BMX_ATT_DESC_T];
  wire [`BMX_ATT_D_CODE_W-1:0] desc_d = ctx_desc[`BMX_ATT_DESC_D];
  wire [POS_W-1:0] desc_lseq = ctx_desc[`BMX_ATT_DESC_LSEQ];
  wire [POS_W-1:0] desc_s = ctx_desc[`BMX_ATT_DESC_S];
  wire [POS_W-1:0] desc_l = ctx_desc[`BMX_ATT_DESC_L];

  always @(posedge clk) begin
    if (ctx_valid) begin
      job_reg[ctx_ctx] <= ctx_job;
      chunk_last_reg[ctx_ctx] <= (desc_d == `BMX_ATT_D_64) ? 4'd3 :
          ((desc_d == `BMX_ATT_D_128) ? 4'd7 : 4'd15);
      end_reg[ctx_ctx] <= desc_s + desc_l;
      base_reg[ctx_ctx] <= desc_lseq - {{(POS_W - ROWS_W) {1'b0}}, desc_t};
      tokens_reg[ctx_ctx] <= desc_t;
      causal_reg[ctx_ctx] <= ctx_desc[`BMX_ATT_CTL_CAUSAL];
    end
  end

  genvar c;
  generate
    for (c = 0; c < CTXS; c = c + 1) begin : g_ctx
      reg [ROW_W-1:0] row_reg;
      reg [ROWS_W-1:0] head_reg;
      reg [ROWS_W-1:0] group_reg;
      reg [ROW_W-1:0] token_reg;

      wire start = ctx_valid && (ctx_ctx == c);
      wire group_end = (head_reg == group_reg - 1'b1);

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          fill_reg[c]    <= 1'b0;
          q_ready_reg[c] <= 1'b0;
        end else begin
          if (start) begin
            fill_reg[c] <= 1'b1;
          end else if (fill_reg[c] && (row_reg == ROWS[ROW_W-1:0] - 1'b1)) begin
            fill_reg[c] <= 1'b0;
          end
          if (start) begin
            q_ready_reg[c] <= 1'b0;
          end else if (qload_valid && (qload_ctx == c)) begin
            q_ready_reg[c] <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (start) begin
          row_reg   <= {ROW_W{1'b0}};
          head_reg  <= {ROWS_W{1'b0}};
          token_reg <= {ROW_W{1'b0}};
          group_reg <= desc_g;
        end else if (fill_reg[c]) begin
          tau_reg[{c[CTX_W-1:0], row_reg}] <= token_reg;
          row_reg <= row_reg + 1'b1;
          head_reg <= group_end ? {ROWS_W{1'b0}} : head_reg + 1'b1;
          token_reg <= group_end ? token_reg + 1'b1 : token_reg;
        end
      end
    end
  endgenerate

  // a row takes part when its token is below T
  function [LANES-1:0] lanes_of;
    input [CTX_W-1:0] ctx;
    input pass;
    integer i;
    begin
      lanes_of = {LANES{1'b0}};
      for (i = 0; i < LANES; i = i + 1) begin
        lanes_of[i] = {1'b0, tau_reg[{ctx, pass, i[LANE_W-1:0]}]} < tokens_reg[ctx];
      end
    end
  endfunction

  // next block, taken while the current one runs
  reg nb_valid_reg;
  reg [CTX_W-1:0] nb_ctx_reg;
  reg [SLOT_W-1:0] nb_slot_reg;
  reg [POS_W-1:0] nb_pos0_reg;
  reg nb_last_reg;

  // current block and its counters
  reg cb_valid_reg;
  reg [CTX_W-1:0] cb_ctx_reg;
  reg [SLOT_W-1:0] cb_slot_reg;
  reg [POS_W-1:0] cb_pos0_reg;
  reg cb_last_reg;
  reg [JOB_W-1:0] cb_job_reg;
  reg [CHUNK_W-1:0] cb_chunk_last_reg;
  reg cb_two_pass_reg;
  reg pass_reg;
  reg [BLOCK_W-1:0] pos_reg;
  reg [CHUNK_W-1:0] chunk_reg;
  reg [CREDIT_W-1:0] credits_reg;
  reg kfree_reg;

  assign kblk_ready = !nb_valid_reg;
  wire take = kblk_valid && !nb_valid_reg;

  wire killed = cb_valid_reg && poison[cb_job_reg];
  wire ctx_ready = q_ready_reg[cb_ctx_reg] && !fill_reg[cb_ctx_reg];
  wire last_chunk = (chunk_reg == cb_chunk_last_reg);
  wire last_pos = (pos_reg == POS_LAST);
  wire last_pass = (pass_reg == cb_two_pass_reg);
  wire credit_free = (credits_reg != CREDITS[CREDIT_W-1:0]);
  wire go = cb_valid_reg && !killed && ctx_ready && (!last_chunk || credit_free);
  wire position_done = go && last_chunk;
  wire retire = (position_done && last_pos && last_pass) || killed;
  wire promote = nb_valid_reg && !fill_reg[nb_ctx_reg] && (!cb_valid_reg || retire);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      nb_valid_reg <= 1'b0;
      cb_valid_reg <= 1'b0;
      pass_reg     <= 1'b0;
      pos_reg      <= {BLOCK_W{1'b0}};
      chunk_reg    <= {CHUNK_W{1'b0}};
      credits_reg  <= {CREDIT_W{1'b0}};
      kfree_reg    <= 1'b0;
    end else begin
      nb_valid_reg <= take || (nb_valid_reg && !promote);
      kfree_reg <= retire;
      credits_reg  <= credits_reg + (position_done ? CREDIT_ONE : {CREDIT_W{1'b0}}) -
          (credit_return ? CREDIT_ONE : {CREDIT_W{1'b0}});

      if (promote) begin
        cb_valid_reg <= 1'b1;
      end else if (retire) begin
        cb_valid_reg <= 1'b0;
      end

      if (retire || promote) begin
        pass_reg  <= 1'b0;
        pos_reg   <= {BLOCK_W{1'b0}};
        chunk_reg <= {CHUNK_W{1'b0}};
      end else if (go) begin
        chunk_reg <= last_chunk ? {CHUNK_W{1'b0}} : chunk_reg + 1'b1;
        if (last_chunk) begin
          pos_reg <= pos_reg + 1'b1;
          if (last_pos) begin
            pass_reg <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      nb_ctx_reg  <= kblk_ctx;
      nb_slot_reg <= kblk_slot;
      nb_pos0_reg <= kblk_pos0;
      nb_last_reg <= kblk_last;
    end
    if (promote) begin
      cb_ctx_reg <= nb_ctx_reg;
      cb_slot_reg <= nb_slot_reg;
      cb_pos0_reg <= nb_pos0_reg;
      cb_last_reg <= nb_last_reg;
      cb_job_reg <= job_reg[nb_ctx_reg];
      cb_chunk_last_reg <= chunk_last_reg[nb_ctx_reg];
      cb_two_pass_reg   <= {1'b0, tau_reg[{nb_ctx_reg, 1'b1, {LANE_W{1'b0}}}]} < tokens_reg[nb_ctx_reg];
    end
  end

  // requests
  reg rq_valid_reg;
  reg [SLOT_W-1:0] rq_slot_reg;
  reg [BLOCK_W-1:0] rq_pos_reg;
  reg [CHUNK_W-1:0] rq_chunk_reg;
  reg [CTX_W-1:0] rq_ctx_reg;
  reg rq_pass_reg;
  reg rq_first_reg;
  reg rq_last_reg;
  reg [LANES-1:0] rq_lanes_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rq_valid_reg <= 1'b0;
    end else begin
      rq_valid_reg <= go;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      rq_slot_reg  <= cb_slot_reg;
      rq_pos_reg   <= pos_reg;
      rq_chunk_reg <= chunk_reg;
      rq_ctx_reg   <= cb_ctx_reg;
      rq_pass_reg  <= pass_reg;
      rq_first_reg <= (chunk_reg == {CHUNK_W{1'b0}});
      rq_last_reg  <= last_chunk;
      rq_lanes_reg <= lanes_of(cb_ctx_reg, pass_reg);
    end
  end

  // visibility, in three steps after a position's last chunk
  reg v0_valid_reg;
  reg [JOB_W-1:0] v0_job_reg;
  reg [CTX_W-1:0] v0_ctx_reg;
  reg v0_pass_reg;
  reg [BLOCK_W-1:0] v0_pos_reg;
  reg v0_job_last_reg;
  reg [POS_W-1:0] v0_t_reg;
  reg v1_valid_reg;
  reg [JOB_W-1:0] v1_job_reg;
  reg [CTX_W-1:0] v1_ctx_reg;
  reg v1_pass_reg;
  reg [BLOCK_W-1:0] v1_pos_reg;
  reg v1_job_last_reg;
  reg [POS_W-1:0] v1_t_reg;
  reg v1_inside_reg;
  reg v1_causal_reg;
  reg [LANES-1:0] v1_lanes_reg;
  reg [LANES*POS_W-1:0] v1_limit_reg;
  reg v2_valid_reg;
  reg [JOB_W-1:0] v2_job_reg;
  reg [CTX_W-1:0] v2_ctx_reg;
  reg v2_pass_reg;
  reg [BLOCK_W-1:0] v2_pos_reg;
  reg v2_job_last_reg;
  reg [LANES-1:0] v2_visible_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      v0_valid_reg <= 1'b0;
      v1_valid_reg <= 1'b0;
      v2_valid_reg <= 1'b0;
    end else begin
      v0_valid_reg <= position_done;
      v1_valid_reg <= v0_valid_reg;
      v2_valid_reg <= v1_valid_reg;
    end
  end

  always @(posedge clk) begin : visible_logic
    integer i;
    if (position_done) begin
      v0_job_reg      <= cb_job_reg;
      v0_ctx_reg      <= cb_ctx_reg;
      v0_pass_reg     <= pass_reg;
      v0_pos_reg      <= pos_reg;
      v0_job_last_reg <= cb_last_reg && last_pass;
      v0_t_reg        <= cb_pos0_reg + {{(POS_W - BLOCK_W) {1'b0}}, pos_reg};
    end

    // row r with token tau sees t <= Lseq - T + tau in a causal job
    if (v0_valid_reg) begin
      v1_job_reg      <= v0_job_reg;
      v1_ctx_reg      <= v0_ctx_reg;
      v1_pass_reg     <= v0_pass_reg;
      v1_pos_reg      <= v0_pos_reg;
      v1_job_last_reg <= v0_job_last_reg;
      v1_t_reg        <= v0_t_reg;
      v1_inside_reg   <= (v0_t_reg < end_reg[v0_ctx_reg]);
      v1_causal_reg   <= causal_reg[v0_ctx_reg];
      v1_lanes_reg    <= lanes_of(v0_ctx_reg, v0_pass_reg);
      for (i = 0; i < LANES; i = i + 1) begin
        v1_limit_reg[POS_W*i+:POS_W] <= base_reg[v0_ctx_reg] +
            {{(POS_W - ROW_W) {1'b0}}, tau_reg[{v0_ctx_reg, v0_pass_reg, i[LANE_W-1:0]}]};
      end
    end

    if (v1_valid_reg) begin
      v2_job_reg      <= v1_job_reg;
      v2_ctx_reg      <= v1_ctx_reg;
      v2_pass_reg     <= v1_pass_reg;
      v2_pos_reg      <= v1_pos_reg;
      v2_job_last_reg <= v1_job_last_reg;
      for (i = 0; i < LANES; i = i + 1) begin
        v2_visible_reg[i] <= v1_inside_reg && v1_lanes_reg[i] &&
            (!v1_causal_reg || (v1_t_reg <= v1_limit_reg[POS_W*i+:POS_W]));
      end
    end
  end

  assign kfree_valid = kfree_reg;
  assign krd_valid = rq_valid_reg;
  assign krd_slot = rq_slot_reg;
  assign krd_pos = rq_pos_reg;
  assign krd_chunk = rq_chunk_reg;
  assign rd_ctx = rq_ctx_reg;
  assign rd_pass = rq_pass_reg;
  assign rd_first = rq_first_reg;
  assign rd_last = rq_last_reg;
  assign rd_lanes = rq_lanes_reg;

  assign meta_valid = v2_valid_reg;
  assign meta_job = v2_job_reg;
  assign meta_ctx = v2_ctx_reg;
  assign meta_pass = v2_pass_reg;
  assign meta_pos = v2_pos_reg;
  assign meta_job_last = v2_job_last_reg;
  assign meta_visible = v2_visible_reg;

  assign busy = nb_valid_reg || cb_valid_reg || (|fill_reg) || rq_valid_reg || v0_valid_reg ||
      v1_valid_reg || v2_valid_reg || kfree_reg || (credits_reg != {CREDIT_W{1'b0}});

endmodule

`include "bmx_att_defs.vh"

module bmx_att_walk_append (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire kill,

    input wire [`BMX_JOBS-1:0] poison,

    // job constants, held from start to the end of the job
    input wire                                        start,
    input wire                                        append,
    input wire [                      `BMX_JOB_W-1:0] job,
    input wire [                    `BMX_ATT_ROW_W:0] tokens,
    input wire [                    `BMX_BYTES_W-1:0] row_bytes,
    input wire [                   `BMX_STRIDE_W-1:0] token_stride,
    input wire [                 `BMX_ATT_BLOCKS_W:0] page_index,
    input wire [`BMX_ATT_BLOCK_W+`BMX_ATT_P_CODE_W:0] in_page,
    input wire [`BMX_ATT_BLOCK_W+`BMX_ATT_P_CODE_W:0] page_mask,
    input wire [                     `BMX_ADDR_W-1:0] new_k,
    input wire [                     `BMX_ADDR_W-1:0] new_v,
    input wire [                   `BMX_STRIDE_W-1:0] new_stride,
    input wire                                        write_open,

    // page addresses as they leave the page pipeline
    input wire                       page_valid,
    input wire [`BMX_ATT_BLOCKS_W:0] page_at,
    input wire [    `BMX_ADDR_W-1:0] page_k,
    input wire [    `BMX_ADDR_W-1:0] page_v,

    // source reads into the staging rows
    output wire                        offer_valid,
    input  wire                        offer_take,
    output wire [     `BMX_ADDR_W-1:0] offer_addr,
    output wire [    `BMX_BYTES_W-1:0] offer_bytes,
    output wire [`BMX_DEST_ADDR_W-1:0] offer_dest_addr,
    input  wire                        apbuf_free_valid,

    // cache addresses of the appended rows, in the order of their reads
    output wire                   apd_valid,
    input  wire                   apd_ready,
    output wire [`BMX_ADDR_W-1:0] apd_addr,

    output wire done,
    output wire idle
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam HALF_W = ADDR_W / 2;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam SHIFT_W = `BMX_ATT_BLOCK_W + `BMX_ATT_P_CODE_W + 1;
  localparam PROD_W = SHIFT_W + STRIDE_W;
  localparam LOW_W = PROD_W / 2;
  localparam CREDIT_W = 2;
  localparam STAGING_ROWS = `BMX_ATT_APPEND_BEATS / `BMX_MAX_BURST;
  localparam [CREDIT_W-1:0] ROWS = STAGING_ROWS[CREDIT_W-1:0];
  localparam ENTRY_W = JOB_W + ADDR_W;

  reg run_reg;
  reg [JOB_W-1:0] job_reg;
  reg [ROW_W:0] tau_reg;
  reg [ROW_W:0] tokens_reg;
  reg v_reg;
  reg row_reg;
  reg [CREDIT_W-1:0] credit_reg;

  // the two pages that can hold the appended positions
  reg [1:0] page_held_reg;
  reg [ADDR_W-1:0] page_k_reg[0:1];
  reg [ADDR_W-1:0] page_v_reg[0:1];

  // offset of the first appended position in its page
  wire [PROD_W-1:0] skip_sum;
  wire [PROD_W-1:0] skip_carry;
  reg [2:0] skip_step_reg;
  reg [LOW_W:0] skip_low_reg;
  reg [PROD_W-1:0] skip_reg;

  bmx_host_mul #(
      .MULT_W (SHIFT_W),
      .MCAND_W(STRIDE_W)
  ) u_skip_mul (
      .clk  (clk),
      .load (start),
      .mult (in_page),
      .mcand(token_stride),
      .sum  (skip_sum),
      .carry(skip_carry)
  );

  // cache row pointers of K and V, the high half one carry behind; set from the first page
  // plus the skip, then stepped by the token stride or moved to the start of the second page
  reg base_ready_reg;
  reg base_low_done_reg;
  reg [HALF_W:0] base_k_low_reg;
  reg [HALF_W:0] base_v_low_reg;
  reg [SHIFT_W-1:0] pos_reg;
  reg second_reg;
  reg second_loaded_reg;
  reg [HALF_W-1:0] cache_low_reg[0:1];
  reg [HALF_W-1:0] cache_high_reg[0:1];
  reg cache_owed_reg[0:1];

  // source row pointers
  reg [HALF_W-1:0] src_low_reg[0:1];
  reg [HALF_W-1:0] src_high_reg[0:1];
  reg src_owed_reg[0:1];

  wire fifo_ready;
  wire cache_ready = base_ready_reg && (!second_reg || second_loaded_reg);
  wire second_go = second_reg && page_held_reg[1] && !second_loaded_reg;
  wire working = run_reg && (tau_reg != tokens_reg);
  wire take = offer_take;
  wire token_end = take && v_reg;
  wire [SHIFT_W-1:0] pos_next = (pos_reg + 1'b1) & page_mask;
  wire page_wrap = (pos_next == {SHIFT_W{1'b0}});
  wire [HALF_W-1:0] skip_high = {{(ADDR_W - PROD_W) {1'b0}}, skip_reg[PROD_W-1:HALF_W]};

  always @(posedge clk) begin
    if (!rst_n || flush || kill) begin
      run_reg <= 1'b0;
    end else if (start) begin
      run_reg <= append;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      credit_reg <= ROWS;
      row_reg    <= 1'b0;
    end else begin
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, take} +
          {{(CREDIT_W - 1) {1'b0}}, apbuf_free_valid};
      if (take) begin
        row_reg <= !row_reg;
      end
    end
  end

  // page capture by index
  always @(posedge clk) begin
    if (!rst_n || start) begin
      page_held_reg <= 2'b00;
    end else if (page_valid) begin
      if (page_at == page_index) begin
        page_held_reg[0] <= 1'b1;
      end
      if (page_at == page_index + 1'b1) begin
        page_held_reg[1] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (page_valid && (page_at == page_index)) begin
      page_k_reg[0] <= page_k;
      page_v_reg[0] <= page_v;
    end
    if (page_valid && (page_at == page_index + 1'b1)) begin
      page_k_reg[1] <= page_k;
      page_v_reg[1] <= page_v;
    end
  end

  // skip product resolved over two cycles after the multiply
  always @(posedge clk) begin
    if (!rst_n || start) begin
      skip_step_reg <= 3'd0;
    end else if (skip_step_reg != 3'd4) begin
      skip_step_reg <= skip_step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (skip_step_reg == 3'd1) begin
      skip_low_reg <= {1'b0, skip_sum[LOW_W-1:0]} + {1'b0, skip_carry[LOW_W-1:0]};
    end
    if (skip_step_reg == 3'd2) begin
      skip_reg <= {
        skip_sum[PROD_W-1:LOW_W] + skip_carry[PROD_W-1:LOW_W] +
            {{(PROD_W - LOW_W - 1) {1'b0}}, skip_low_reg[LOW_W]},
        skip_low_reg[LOW_W-1:0]
      };
    end
  end

  // first cache rows, once the first page and the skip are known
  wire base_go = run_reg && (skip_step_reg == 3'd4) && page_held_reg[0] && !base_ready_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      base_low_done_reg <= 1'b0;
      base_ready_reg    <= 1'b0;
    end else if (base_go) begin
      base_low_done_reg <= 1'b1;
      base_ready_reg    <= base_low_done_reg;
    end
  end

  always @(posedge clk) begin
    if (base_go && !base_low_done_reg) begin
      base_k_low_reg <= {1'b0, page_k_reg[0][HALF_W-1:0]} + {1'b0, skip_reg[HALF_W-1:0]};
      base_v_low_reg <= {1'b0, page_v_reg[0][HALF_W-1:0]} + {1'b0, skip_reg[HALF_W-1:0]};
    end
  end

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_kind
      wire [HALF_W-1:0] base_high = k ? page_v_reg[0][ADDR_W-1:HALF_W] : page_k_reg[0][ADDR_W-1:HALF_W];
      wire [HALF_W:0] base_low = k ? base_v_low_reg : base_k_low_reg;
      wire [ADDR_W-1:0] second = k ? page_v_reg[1] : page_k_reg[1];
      wire [HALF_W:0] cache_sum = {1'b0, cache_low_reg[k]} + {1'b0, token_stride[HALF_W-1:0]};
      wire [HALF_W:0] src_sum = {1'b0, src_low_reg[k]} + {1'b0, new_stride[HALF_W-1:0]};
      wire step = token_end;
      wire src_step = take && (v_reg == k);

      always @(posedge clk) begin
        if (base_go && base_low_done_reg) begin
          cache_low_reg[k]  <= base_low[HALF_W-1:0];
          cache_high_reg[k] <= base_high + skip_high + {{(HALF_W - 1) {1'b0}}, base_low[HALF_W]};
          cache_owed_reg[k] <= 1'b0;
        end else if (second_go) begin
          cache_low_reg[k]  <= second[HALF_W-1:0];
          cache_high_reg[k] <= second[ADDR_W-1:HALF_W];
          cache_owed_reg[k] <= 1'b0;
        end else if (step && !page_wrap) begin
          cache_low_reg[k] <= cache_sum[HALF_W-1:0];
          cache_high_reg[k] <= cache_high_reg[k] +
              {{(ADDR_W - STRIDE_W) {1'b0}}, token_stride[STRIDE_W-1:HALF_W]} +
              {{(HALF_W - 1) {1'b0}}, cache_owed_reg[k]};
          cache_owed_reg[k] <= cache_sum[HALF_W];
        end
      end

      always @(posedge clk) begin
        if (start) begin
          src_low_reg[k]  <= k ? new_v[HALF_W-1:0] : new_k[HALF_W-1:0];
          src_high_reg[k] <= k ? new_v[ADDR_W-1:HALF_W] : new_k[ADDR_W-1:HALF_W];
          src_owed_reg[k] <= 1'b0;
        end else if (src_step) begin
          src_low_reg[k] <= src_sum[HALF_W-1:0];
          src_high_reg[k] <= src_high_reg[k] +
              {{(ADDR_W - STRIDE_W) {1'b0}}, new_stride[STRIDE_W-1:HALF_W]} +
              {{(HALF_W - 1) {1'b0}}, src_owed_reg[k]};
          src_owed_reg[k] <= src_sum[HALF_W];
        end
      end
    end
  endgenerate

  // order of the appended rows. The token count is held here because the next job's fields
  // load a few cycles ahead of its start, and the finished job must not see its count change.
  always @(posedge clk) begin
    if (start) begin
      job_reg    <= job;
      tokens_reg <= tokens;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      tau_reg           <= {(ROW_W + 1) {1'b0}};
      v_reg             <= 1'b0;
      pos_reg           <= in_page;
      second_reg        <= 1'b0;
      second_loaded_reg <= 1'b0;
    end else if (take) begin
      v_reg <= !v_reg;
      if (token_end) begin
        tau_reg <= tau_reg + 1'b1;
        pos_reg <= pos_next;
        if (page_wrap) begin
          second_reg <= 1'b1;
        end
      end
    end else if (second_go) begin
      second_loaded_reg <= 1'b1;
    end
  end

  // cache addresses of the rows read, tagged with the job so that a poisoned one is dropped
  wire [ADDR_W-1:0] cache_addr = {
    cache_high_reg[v_reg] + {{(HALF_W - 1) {1'b0}}, cache_owed_reg[v_reg]}, cache_low_reg[v_reg]
  };
  wire fifo_valid;
  wire [ENTRY_W-1:0] fifo_head;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  wire [1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_poisoned = poison[fifo_head[ADDR_W+:JOB_W]];

  bmx_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_rows (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(take),
      .s_ready(fifo_ready),
      .s_data ({job_reg, cache_addr}),
      .m_valid(fifo_valid),
      .m_ready(apd_ready || head_poisoned),
      .m_data (fifo_head),
      .level  (fifo_level)
  );

  assign offer_valid = working && write_open && cache_ready && fifo_ready &&
      (credit_reg != {CREDIT_W{1'b0}});
  assign offer_addr = {
    src_high_reg[v_reg] + {{(HALF_W - 1) {1'b0}}, src_owed_reg[v_reg]}, src_low_reg[v_reg]
  };
  assign offer_bytes = row_bytes;
  assign offer_dest_addr = {
    {(`BMX_DEST_ADDR_W - `BMX_BURST_LEN_W - 1) {1'b0}}, row_reg, {`BMX_BURST_LEN_W{1'b0}}
  };

  assign apd_valid = fifo_valid && !head_poisoned;
  assign apd_addr = fifo_head[ADDR_W-1:0];

  assign done = !working;
  assign idle = !working && !fifo_valid;

endmodule

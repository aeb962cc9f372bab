`include "bmx_att_defs.vh"

module bmx_att_pv (
    input wire clk,
    input wire rst_n,

    // job context
    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */  // only G, T and D are needed here
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      `BMX_JOBS-1:0] poison,
    input wire                       flush,

    // V blocks
    input  wire                       vblk_valid,
    output wire                       vblk_ready,
    input  wire [ `BMX_ATT_CTX_W-1:0] vblk_ctx,
    input  wire [`BMX_ATT_SLOT_W-1:0] vblk_slot,
    /* verilator lint_off UNUSEDSIGNAL */  // visibility and the job end come with the passes
    input  wire [ `BMX_ATT_POS_W-1:0] vblk_pos0,
    input  wire                       vblk_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       vfree_valid,

    // V ring reads
    output wire                                       vrd_valid,
    output wire [                `BMX_ATT_SLOT_W-1:0] vrd_slot,
    output wire [               `BMX_ATT_BLOCK_W-1:0] vrd_pos,
    output wire [              `BMX_ATT_SLICES_W-1:0] vrd_chunk,
    input  wire [                    `BMX_DATA_W-1:0] vrd_sig,
    input  wire [  `BMX_ATT_SLICE*`BMX_ATT_EXP_W-1:0] vrd_exp,
    input  wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] vrd_class,

    // probabilities
    input  wire                                                  p_valid,
    output wire                                                  p_ready,
    input  wire [                            `BMX_ATT_CTX_W-1:0] p_ctx,
    input  wire                                                  p_pass,
    input  wire [`BMX_ATT_LANES*`BMX_ATT_BLOCK*`BMX_ATT_P_W-1:0] p_value,
    input  wire [               `BMX_ATT_LANES*`BMX_ATT_P_W-1:0] p_corr,
    input  wire [                            `BMX_ATT_LANES-1:0] p_active,
    input  wire [                            `BMX_ATT_LANES-1:0] p_first,
    input  wire [             `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_visible,
    input  wire [             `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_zero,
    input  wire                                                  p_job_last,

    // accumulator hand-over and reads
    output wire                       accdone_valid,
    input  wire                       accdone_ready,
    output wire [ `BMX_ATT_CTX_W-1:0] accdone_ctx,
    input  wire                       acc_rd_valid,
    input  wire [ `BMX_ATT_CTX_W-1:0] acc_rd_ctx,
    input  wire [`BMX_ATT_ACC_AW-1:0] acc_rd_addr,
    input  wire                       acc_rd_pair,
    output wire [  2*`BMX_DATA_W-1:0] acc_rd_data,

    output wire pv_idle
);

  localparam LANES = `BMX_ATT_LANES;
  localparam LANE_W = `BMX_ATT_LANE_W;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam JOB_W = `BMX_JOB_W;
  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam SLICES_W = `BMX_ATT_SLICES_W;
  localparam SLICE = `BMX_ATT_SLICE;
  localparam P_W = `BMX_ATT_P_W;
  localparam PV_W = `BMX_ATT_PV_W;
  localparam EXP_W = `BMX_ATT_EXP_W;
  localparam ENTRIES = LANES * `BMX_ATT_BLOCK;
  localparam CELLS = LANES * SLICE;
  localparam SHAPE_W = 5;
  localparam [2*SHAPE_W-1:0] ONE_PASS_ROWS = `BMX_ATT_LANES;
  localparam [BLOCK_W-1:0] POS_LAST = {BLOCK_W{1'b1}};

  // read to data in the cycle the column reaches the MAC input registers
  localparam COL_STAGES = `BMX_ATT_KV_RD_LAT + 1;

  // MAC tag: header entry, slice and last slice of the pass
  localparam MAC_TAG_W = 1 + SLICES_W + 1;

  // context fields
  reg  [    JOB_W-1:0] job_reg                            [0:CTXS-1];
  reg  [     CTXS-1:0] two_pass_reg;
  reg  [ SLICES_W-1:0] last_slice_reg                     [0:CTXS-1];

  wire [  SHAPE_W-1:0] desc_g = ctx_desc[`BMX_ATT_DESC_G];
  wire [  SHAPE_W-1:0] desc_t = ctx_desc[`BMX_ATT_DESC_T];
  wire [2*SHAPE_W-1:0] desc_rows = desc_g * desc_t;
  reg  [ SLICES_W-1:0] desc_last_slice;

  always @(*) begin
    case (ctx_desc[`BMX_ATT_DESC_D])
      `BMX_ATT_D_64:  desc_last_slice = 4'd3;
      `BMX_ATT_D_128: desc_last_slice = 4'd7;
      default:        desc_last_slice = 4'd15;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg[0]        <= {JOB_W{1'b0}};
      job_reg[1]        <= {JOB_W{1'b0}};
      two_pass_reg      <= {CTXS{1'b0}};
      last_slice_reg[0] <= {SLICES_W{1'b0}};
      last_slice_reg[1] <= {SLICES_W{1'b0}};
    end else if (ctx_valid) begin
      job_reg[ctx_ctx]        <= ctx_job;
      two_pass_reg[ctx_ctx]   <= (desc_rows > ONE_PASS_ROWS);
      last_slice_reg[ctx_ctx] <= desc_last_slice;
    end
  end

  // V blocks: the one in use and the next
  reg v_cur_valid_reg;
  reg [SLOT_W-1:0] v_cur_slot_reg;
  reg [JOB_W-1:0] v_cur_job_reg;
  reg v_cur_two_reg;
  reg v_next_valid_reg;
  reg [SLOT_W-1:0] v_next_slot_reg;
  reg [JOB_W-1:0] v_next_job_reg;
  reg v_next_two_reg;

  // the pass in use
  reg pc_valid_reg;
  reg [ENTRIES*P_W-1:0] pc_value_reg;
  reg [ENTRIES-1:0] pc_visible_reg;
  reg [ENTRIES-1:0] pc_zero_reg;
  reg [CTX_W-1:0] pc_ctx_reg;
  reg [JOB_W-1:0] pc_job_reg;
  reg pc_pass_reg;
  reg pc_sel_reg;

  // pass headers, two entries so the window of a pass outlives its P values
  reg hdr_sel_reg;
  reg [CTX_W-1:0] hdr_ctx_reg[0:1];
  reg [1:0] hdr_pass_reg;
  reg [1:0] hdr_last_reg;
  reg [LANES*P_W-1:0] hdr_corr_reg[0:1];
  reg [LANES-1:0] hdr_first_reg[0:1];
  reg [LANES-1:0] hdr_active_reg[0:1];

  // issue
  reg run_reg;
  reg phase_reg;
  reg [BLOCK_W-1:0] pos_reg;
  reg [SLICES_W-1:0] slice_reg;

  wire pc_poisoned = poison[pc_job_reg];
  wire v_cur_poisoned = poison[v_cur_job_reg];
  wire [SLICES_W-1:0] pc_last_slice = last_slice_reg[pc_ctx_reg];
  wire slice_end = run_reg && (pos_reg == POS_LAST);
  wire pass_end = slice_end && (slice_reg == pc_last_slice);
  wire v_release = !v_cur_two_reg || pc_pass_reg;

  wire p_fire = p_valid && p_ready;
  wire p_poisoned = poison[job_reg[p_ctx]];
  wire v_next_poisoned = poison[v_next_job_reg];

  // a new pass starts in the even phase, or straight after the previous one
  wire start = !run_reg && pc_valid_reg && v_cur_valid_reg && !pc_poisoned && !v_cur_poisoned &&
      phase_reg;
  wire follow = pass_end && p_fire && !p_poisoned &&
      (!v_release || (v_next_valid_reg && !v_next_poisoned));
  wire pc_drop = !run_reg && pc_valid_reg && pc_poisoned;
  wire v_drop = !run_reg && v_cur_valid_reg && v_cur_poisoned;
  wire v_pop = (pass_end && v_release) || v_drop;

  assign p_ready = !pc_valid_reg || pass_end;
  assign vblk_ready = !v_next_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      run_reg   <= 1'b0;
      phase_reg <= 1'b0;
      pos_reg   <= {BLOCK_W{1'b0}};
      slice_reg <= {SLICES_W{1'b0}};
    end else begin
      phase_reg <= !phase_reg;
      if (start) begin
        run_reg   <= 1'b1;
        pos_reg   <= {BLOCK_W{1'b0}};
        slice_reg <= {SLICES_W{1'b0}};
      end else if (run_reg) begin
        pos_reg <= pos_reg + 1'b1;
        if (pass_end) begin
          run_reg   <= follow;
          slice_reg <= {SLICES_W{1'b0}};
        end else if (slice_end) begin
          slice_reg <= slice_reg + 1'b1;
        end
      end
    end
  end

  // P pass register and header
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pc_valid_reg <= 1'b0;
      hdr_sel_reg  <= 1'b0;
    end else if (p_fire) begin
      pc_valid_reg <= 1'b1;
      hdr_sel_reg  <= !hdr_sel_reg;
    end else if (pass_end || pc_drop) begin
      pc_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (p_fire) begin
      pc_value_reg                <= p_value;
      pc_visible_reg              <= p_visible;
      pc_zero_reg                 <= p_zero;
      pc_ctx_reg                  <= p_ctx;
      pc_job_reg                  <= job_reg[p_ctx];
      pc_pass_reg                 <= p_pass;
      pc_sel_reg                  <= hdr_sel_reg;
      hdr_ctx_reg[hdr_sel_reg]    <= p_ctx;
      hdr_pass_reg[hdr_sel_reg]   <= p_pass;
      hdr_last_reg[hdr_sel_reg]   <= p_job_last;
      hdr_corr_reg[hdr_sel_reg]   <= p_corr;
      hdr_first_reg[hdr_sel_reg]  <= p_first;
      hdr_active_reg[hdr_sel_reg] <= p_active;
    end
  end

  // V block queue
  wire vblk_fire = vblk_valid && vblk_ready;
  wire v_cur_free = !v_cur_valid_reg || (v_pop && !v_next_valid_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      v_cur_valid_reg  <= 1'b0;
      v_next_valid_reg <= 1'b0;
    end else begin
      if (v_pop) begin
        v_cur_valid_reg  <= v_next_valid_reg;
        v_next_valid_reg <= 1'b0;
      end
      if (vblk_fire) begin
        if (v_cur_free) begin
          v_cur_valid_reg <= 1'b1;
        end else begin
          v_next_valid_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (v_pop) begin
      v_cur_slot_reg <= v_next_slot_reg;
      v_cur_job_reg  <= v_next_job_reg;
      v_cur_two_reg  <= v_next_two_reg;
    end
    if (vblk_fire && v_cur_free) begin
      v_cur_slot_reg <= vblk_slot;
      v_cur_job_reg  <= job_reg[vblk_ctx];
      v_cur_two_reg  <= two_pass_reg[vblk_ctx];
    end
    if (vblk_fire && !v_cur_free) begin
      v_next_slot_reg <= vblk_slot;
      v_next_job_reg  <= job_reg[vblk_ctx];
      v_next_two_reg  <= two_pass_reg[vblk_ctx];
    end
  end

  // ring requests, and the P column of each position on its way to the MACs
  reg                  rd_valid_reg;
  reg [    SLOT_W-1:0] rd_slot_reg;
  reg [   BLOCK_W-1:0] rd_pos_reg;
  reg [  SLICES_W-1:0] rd_chunk_reg;

  reg [COL_STAGES-1:0] col_valid_reg;
  reg [COL_STAGES-1:0] col_first_reg;
  reg [COL_STAGES-1:0] col_last_reg;
  reg [COL_STAGES-1:0] col_free_reg;
  reg [ MAC_TAG_W-1:0] col_tag_reg    [0:COL_STAGES-1];
  reg [ LANES*P_W-1:0] col_p_reg      [0:COL_STAGES-1];
  reg [     LANES-1:0] col_visible_reg[0:COL_STAGES-1];
  reg [     LANES-1:0] col_zero_reg   [0:COL_STAGES-1];

  reg [ LANES*P_W-1:0] column_p;
  reg [     LANES-1:0] column_visible;
  reg [     LANES-1:0] column_zero;

  always @(*) begin : column_logic
    integer lane;
    reg [LANE_W+BLOCK_W-1:0] entry;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      entry = {lane[LANE_W-1:0], pos_reg};
      column_p[P_W*lane+:P_W] = pc_value_reg[P_W*entry+:P_W];
      column_visible[lane] = pc_visible_reg[entry];
      column_zero[lane] = pc_zero_reg[entry];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_valid_reg  <= 1'b0;
      col_valid_reg <= {COL_STAGES{1'b0}};
    end else begin
      rd_valid_reg  <= run_reg;
      col_valid_reg <= {col_valid_reg[COL_STAGES-2:0], run_reg};
    end
  end

  always @(posedge clk) begin
    rd_slot_reg        <= v_cur_slot_reg;
    rd_pos_reg         <= pos_reg;
    rd_chunk_reg       <= slice_reg;
    col_first_reg      <= {col_first_reg[COL_STAGES-2:0], (pos_reg == {BLOCK_W{1'b0}})};
    col_last_reg       <= {col_last_reg[COL_STAGES-2:0], (pos_reg == POS_LAST)};
    col_free_reg       <= {col_free_reg[COL_STAGES-2:0], pass_end && v_release};
    col_tag_reg[0]     <= {pc_sel_reg, slice_reg, (slice_reg == pc_last_slice)};
    col_p_reg[0]       <= column_p;
    col_visible_reg[0] <= column_visible;
    col_zero_reg[0]    <= column_zero;
  end

  genvar stage;
  generate
    for (stage = 1; stage < COL_STAGES; stage = stage + 1) begin : g_col
      always @(posedge clk) begin
        col_tag_reg[stage]     <= col_tag_reg[stage-1];
        col_p_reg[stage]       <= col_p_reg[stage-1];
        col_visible_reg[stage] <= col_visible_reg[stage-1];
        col_zero_reg[stage]    <= col_zero_reg[stage-1];
      end
    end
  endgenerate

  // the slot is free once its last read has returned
  reg vfree_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      vfree_reg <= 1'b0;
    end else begin
      vfree_reg <= col_valid_reg[COL_STAGES-1] && col_free_reg[COL_STAGES-1];
    end
  end

  // products and block sums
  wire                   hold_load;
  wire [  MAC_TAG_W-1:0] hold_tag;
  wire [ CELLS*PV_W-1:0] hold_sum;
  wire [      CELLS-1:0] hold_nan;
  wire [      CELLS-1:0] hold_pinf;
  wire [      CELLS-1:0] hold_ninf;
  wire [SLICE*EXP_W-1:0] hold_exp;
  wire                   mac_busy;

  bmx_att_pv_mac #(
      .TAG_W(MAC_TAG_W)
  ) u_mac (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (col_valid_reg[COL_STAGES-1]),
      .in_first  (col_first_reg[COL_STAGES-1]),
      .in_last   (col_last_reg[COL_STAGES-1]),
      .in_tag    (col_tag_reg[COL_STAGES-1]),
      .in_p      (col_p_reg[COL_STAGES-1]),
      .in_visible(col_visible_reg[COL_STAGES-1]),
      .in_zero   (col_zero_reg[COL_STAGES-1]),
      .in_sig    (vrd_sig),
      .in_class  (vrd_class),
      .in_exp    (vrd_exp),
      .hold_load (hold_load),
      .hold_tag  (hold_tag),
      .hold_sum  (hold_sum),
      .hold_nan  (hold_nan),
      .hold_pinf (hold_pinf),
      .hold_ninf (hold_ninf),
      .hold_exp  (hold_exp),
      .busy      (mac_busy)
  );

  // rounding and accumulator update
  wire             hold_sel = hold_tag[MAC_TAG_W-1];
  wire             done_valid;
  wire [CTX_W-1:0] done_ctx;
  wire             acc_busy;

  bmx_att_pv_acc u_acc (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .hold_load   (hold_load),
      .hold_sum    (hold_sum),
      .hold_nan    (hold_nan),
      .hold_pinf   (hold_pinf),
      .hold_ninf   (hold_ninf),
      .hold_exp    (hold_exp),
      .win_ctx     (hdr_ctx_reg[hold_sel]),
      .win_pass    (hdr_pass_reg[hold_sel]),
      .win_slice   (hold_tag[1+:SLICES_W]),
      .win_corr    (hdr_corr_reg[hold_sel]),
      .win_first   (hdr_first_reg[hold_sel]),
      .win_active  (hdr_active_reg[hold_sel]),
      .win_final   (hdr_last_reg[hold_sel] && hold_tag[0]),
      .acc_rd_valid(acc_rd_valid),
      .acc_rd_ctx  (acc_rd_ctx),
      .acc_rd_addr (acc_rd_addr),
      .acc_rd_pair (acc_rd_pair),
      .acc_rd_data (acc_rd_data),
      .done_valid  (done_valid),
      .done_ctx    (done_ctx),
      .busy        (acc_busy)
  );

  // finished accumulators, in job order
  /* verilator lint_off UNUSEDSIGNAL */  // two contexts never overfill it, the checker watches it
  wire             done_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             done_head_valid;
  wire [CTX_W-1:0] done_head;
  wire             done_poisoned = poison[job_reg[done_head]];
  /* verilator lint_off UNUSEDSIGNAL */  // the level is watched by the checker
  wire [      1:0] done_level;
  /* verilator lint_on UNUSEDSIGNAL */

  bmx_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(CTXS),
      .PTR_W(1)
  ) u_done_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(done_valid),
      .s_ready(done_ready),
      .s_data (done_ctx),
      .m_valid(done_head_valid),
      .m_ready(accdone_ready || done_poisoned),
      .m_data (done_head),
      .level  (done_level)
  );

  assign accdone_valid = done_head_valid && !done_poisoned;
  assign accdone_ctx = done_head;

  assign vrd_valid = rd_valid_reg;
  assign vrd_slot = rd_slot_reg;
  assign vrd_pos = rd_pos_reg;
  assign vrd_chunk = rd_chunk_reg;
  assign vfree_valid = vfree_reg;

  assign pv_idle = !pc_valid_reg && !v_cur_valid_reg && !v_next_valid_reg && !run_reg &&
      !(|col_valid_reg) && !mac_busy && !acc_busy && !done_head_valid && !vfree_reg;

endmodule

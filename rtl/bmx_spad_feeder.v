`include "bmx_defs.vh"

module bmx_spad_feeder (
    input wire clk,
    input wire rst_n,

    // job context
    input wire                      ctx_valid,
    input wire [    `BMX_JOB_W-1:0] ctx_job,
    input wire [`BMX_GRP_FMT_W-1:0] ctx_fmt,
    input wire                      ctx_trans_a,
    input wire                      ctx_trans_b,
    input wire [     `BMX_JOBS-1:0] poison,
    input wire                      flush,

    // compute commands
    input  wire                     cmp_valid,
    output wire                     cmp_ready,
    input  wire [   `BMX_JOB_W-1:0] cmp_job,
    input  wire                     cmp_half,
    input  wire [  `BMX_TILE_W-1:0] cmp_ti,
    input  wire [  `BMX_TILE_W-1:0] cmp_tj,
    input  wire [`BMX_GROUPS_W-1:0] cmp_groups,
    input  wire [ `BMX_VALID_W-1:0] cmp_kv_last,
    input  wire [ `BMX_VALID_W-1:0] cmp_mv,
    input  wire [ `BMX_VALID_W-1:0] cmp_nv,
    input  wire [  `BMX_SLOT_W-1:0] cmp_slot,
    input  wire                     cmp_first,
    input  wire                     cmp_last,
    input  wire                     cmp_release,
    input  wire [ `BMX_PITCH_W-1:0] cmp_a_pitch,
    input  wire [ `BMX_PITCH_W-1:0] cmp_b_pitch,
    input  wire [ `BMX_BANK_AW-1:0] cmp_b_base,

    // bank reads
    output wire                        rd_valid,
    output wire                        rd_half,
    output wire [`BMX_HALF_BANK_W-1:0] rd_bank,
    output wire [    `BMX_BANK_AW-1:0] rd_a_addr,
    output wire [    `BMX_BANK_AW-1:0] rd_b_addr,

    // scale reads, half as rd_half
    output wire                         sc_valid,
    output wire [`BMX_SCALE_WORD_W-1:0] sc_a_word,
    output wire [`BMX_SCALE_WORD_W-1:0] sc_b_word,

    // skew buffer writes, two cycles after the bank read
    output wire                      sk_valid,
    output wire [   `BMX_STEP_W-1:0] sk_step,
    output wire                      sk_mx,
    output wire [`BMX_GRP_FMT_W-1:0] sk_fmt,
    output wire                      sk_a_lane_major,
    output wire                      sk_b_lane_major,
    output wire                      sk_a_nibble,
    output wire                      sk_b_nibble,
    output wire [     `BMX_ROWS-1:0] sk_a_mask,
    output wire [     `BMX_COLS-1:0] sk_b_mask,
    output wire [    `BMX_JOB_W-1:0] sk_job,
    output wire [   `BMX_SLOT_W-1:0] sk_slot,
    output wire                      sk_first,
    output wire                      sk_last,
    output wire [  `BMX_VALID_W-1:0] sk_mv,
    output wire [  `BMX_VALID_W-1:0] sk_nv,

    output reg  half_free,
    output reg  half_free_id,
    output wire feeder_idle
);

  localparam STEP_W = `BMX_STEP_W;
  localparam GROUP_W = `BMX_GROUPS_W - 1;
  localparam FMT_W = `BMX_GRP_FMT_W;
  localparam BANK_W = `BMX_HALF_BANK_W;
  localparam [STEP_W-1:0] LAST_STEP = {STEP_W{1'b1}};
  localparam [BANK_W-1:0] ROW_END = {BANK_W{1'b1}};
  localparam [FMT_W-1:0] FMT_MXFP4 = `BMX_GRP_MXFP4;
  localparam [`BMX_GROUPS_W-1:0] ONE_GROUP = 1;
  localparam [`BMX_GROUPS_W-1:0] TWO_GROUPS = 2;
  localparam LANES = `BMX_ROWS;
  localparam AW = `BMX_BANK_AW;
  localparam CMD_W = `BMX_JOB_W + 1 + 2 * `BMX_TILE_W + `BMX_GROUPS_W + 3 * `BMX_VALID_W +
      `BMX_SLOT_W + 3 + 2 * `BMX_PITCH_W + AW;

  // job context per tag
  reg [`BMX_GRP_FMT_W-1:0] ctx_fmt_reg[0:`BMX_JOBS-1];
  reg [`BMX_JOBS-1:0] ctx_trans_a_reg;
  reg [`BMX_JOBS-1:0] ctx_trans_b_reg;

  always @(posedge clk) begin : ctx_fmt_update
    integer tag;
    if (!rst_n) begin
      for (tag = 0; tag < `BMX_JOBS; tag = tag + 1) begin
        ctx_fmt_reg[tag] <= {FMT_W{1'b0}};
      end
      ctx_trans_a_reg <= {`BMX_JOBS{1'b0}};
      ctx_trans_b_reg <= {`BMX_JOBS{1'b0}};
    end else if (ctx_valid) begin
      ctx_fmt_reg[ctx_job] <= ctx_fmt;
      ctx_trans_a_reg[ctx_job] <= ctx_trans_a;
      ctx_trans_b_reg[ctx_job] <= ctx_trans_b;
    end
  end

  // command queue
  wire             queue_valid;
  wire             queue_pop;
  wire [CMD_W-1:0] queue_data;

  bmx_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .s_valid(cmp_valid),
      .s_ready(cmp_ready),
      .s_data({
        cmp_job,
        cmp_half,
        cmp_ti,
        cmp_tj,
        cmp_groups,
        cmp_kv_last,
        cmp_mv,
        cmp_nv,
        cmp_slot,
        cmp_first,
        cmp_last,
        cmp_release,
        cmp_a_pitch,
        cmp_b_pitch,
        cmp_b_base
      }),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data(queue_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed, the ready output covers it
      .level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [   `BMX_JOB_W-1:0] q_job;
  wire                     q_half;
  wire [  `BMX_TILE_W-1:0] q_ti;
  wire [  `BMX_TILE_W-1:0] q_tj;
  wire [`BMX_GROUPS_W-1:0] q_groups;
  wire [ `BMX_VALID_W-1:0] q_kv_last;
  wire [ `BMX_VALID_W-1:0] q_mv;
  wire [ `BMX_VALID_W-1:0] q_nv;
  wire [  `BMX_SLOT_W-1:0] q_slot;
  wire                     q_first;
  wire                     q_last;
  wire                     q_release;
  wire [ `BMX_PITCH_W-1:0] q_a_pitch;
  wire [ `BMX_PITCH_W-1:0] q_b_pitch;
  wire [           AW-1:0] q_b_base;

  assign {q_job, q_half, q_ti, q_tj, q_groups, q_kv_last, q_mv, q_nv, q_slot, q_first, q_last,
          q_release, q_a_pitch, q_b_pitch, q_b_base} = queue_data;

  function [LANES-1:0] thermometer;
    input [`BMX_VALID_W-1:0] count;
    integer e;
    reg [LANES-1:0] mask;
    begin
      for (e = 0; e < LANES; e = e + 1) begin
        mask[e] = (e < count);
      end
      thermometer = mask;
    end
  endfunction

  // four panel rows per tile in every bank, so a tile starts 4 * t * pitch
  // words into the region
  function [AW-1:0] tile_rows;
    input [`BMX_TILE_W-1:0] tile;
    input [`BMX_PITCH_W-1:0] pitch;
    reg [AW-1:0] four_pitch;
    begin
      four_pitch = {{(AW - `BMX_PITCH_W - 2) {1'b0}}, pitch, 2'b00};
      tile_rows = (tile[0] ? four_pitch : {AW{1'b0}}) +
          (tile[1] ? {four_pitch[AW-2:0], 1'b0} : {AW{1'b0}}) +
          (tile[2] ? {four_pitch[AW-3:0], 2'b00} : {AW{1'b0}}) +
          (tile[3] ? {four_pitch[AW-4:0], 3'b000} : {AW{1'b0}});
    end
  endfunction

  // command preparation
  wire [FMT_W-1:0] q_fmt = ctx_fmt_reg[q_job];
  wire q_mx = (q_fmt == FMT_MXFP4);
  wire q_a_lane_major = !ctx_trans_a_reg[q_job];
  wire q_b_lane_major = ctx_trans_b_reg[q_job];
  wire [AW-1:0] q_a_column = q_mx ? {{(AW - `BMX_TILE_W + 1) {1'b0}}, q_ti[`BMX_TILE_W-1:1]} :
      {{(AW - `BMX_TILE_W) {1'b0}}, q_ti};
  wire [AW-1:0] q_b_column = q_mx ? {{(AW - `BMX_TILE_W + 1) {1'b0}}, q_tj[`BMX_TILE_W-1:1]} :
      {{(AW - `BMX_TILE_W) {1'b0}}, q_tj};
  wire [AW-1:0] q_a_start = q_a_lane_major ? tile_rows(q_ti, q_a_pitch) : q_a_column;
  wire [AW-1:0] q_b_start = q_b_base + (q_b_lane_major ? tile_rows(q_tj, q_b_pitch) : q_b_column);

  reg pre_valid_reg;
  reg [`BMX_JOB_W-1:0] pre_job_reg;
  reg pre_half_reg;
  reg [`BMX_TILE_W-1:0] pre_ti_reg;
  reg [`BMX_TILE_W-1:0] pre_tj_reg;
  reg [`BMX_GROUPS_W-1:0] pre_groups_reg;
  reg [`BMX_VALID_W-1:0] pre_mv_reg;
  reg [`BMX_VALID_W-1:0] pre_nv_reg;
  reg [`BMX_SLOT_W-1:0] pre_slot_reg;
  reg pre_first_reg;
  reg pre_last_reg;
  reg pre_release_reg;
  reg [`BMX_PITCH_W-1:0] pre_a_pitch_reg;
  reg [`BMX_PITCH_W-1:0] pre_b_pitch_reg;
  reg [AW-1:0] pre_a_start_reg;
  reg [AW-1:0] pre_b_start_reg;
  reg [FMT_W-1:0] pre_fmt_reg;
  reg pre_mx_reg;
  reg pre_a_lane_major_reg;
  reg pre_b_lane_major_reg;
  reg [LANES-1:0] pre_mv_mask_reg;
  reg [LANES-1:0] pre_nv_mask_reg;
  reg [LANES-1:0] pre_kv_mask_reg;

  // active command
  reg act_valid_reg;
  reg act_valid_next;
  reg act_skip_reg;
  reg act_skip_next;
  reg [STEP_W-1:0] act_step_reg;
  reg [STEP_W-1:0] act_step_next;
  reg [GROUP_W-1:0] act_group_reg;
  reg [GROUP_W-1:0] act_group_next;
  reg act_last_group_reg;
  reg act_last_group_next;
  reg [AW-1:0] act_a_addr_reg;
  reg [AW-1:0] act_a_addr_next;
  reg [AW-1:0] act_b_addr_reg;
  reg [AW-1:0] act_b_addr_next;
  reg [AW-1:0] act_a_group_reg;
  reg [AW-1:0] act_a_group_next;
  reg [AW-1:0] act_b_group_reg;
  reg [AW-1:0] act_b_group_next;
  reg [`BMX_JOB_W-1:0] act_job_reg;
  reg act_half_reg;
  reg [`BMX_TILE_W-1:0] act_ti_reg;
  reg [`BMX_TILE_W-1:0] act_tj_reg;
  reg [`BMX_GROUPS_W-1:0] act_groups_reg;
  reg [`BMX_VALID_W-1:0] act_mv_reg;
  reg [`BMX_VALID_W-1:0] act_nv_reg;
  reg [`BMX_SLOT_W-1:0] act_slot_reg;
  reg act_first_reg;
  reg act_last_reg;
  reg act_release_reg;
  reg [`BMX_PITCH_W-1:0] act_a_pitch_reg;
  reg [`BMX_PITCH_W-1:0] act_b_pitch_reg;
  reg [FMT_W-1:0] act_fmt_reg;
  reg act_mx_reg;
  reg act_a_lane_major_reg;
  reg act_b_lane_major_reg;
  reg [LANES-1:0] act_mv_mask_reg;
  reg [LANES-1:0] act_nv_mask_reg;
  reg [LANES-1:0] act_kv_mask_reg;

  wire act_group_end = (act_step_reg == LAST_STEP);
  wire act_done = act_valid_reg && (act_skip_reg || (act_group_end && act_last_group_reg));
  wire promote = pre_valid_reg && (!act_valid_reg || act_done);
  assign queue_pop = queue_valid && (!pre_valid_reg || promote);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pre_valid_reg <= 1'b0;
    end else if (queue_pop) begin
      pre_valid_reg <= 1'b1;
    end else if (promote) begin
      pre_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      pre_job_reg          <= q_job;
      pre_half_reg         <= q_half;
      pre_ti_reg           <= q_ti;
      pre_tj_reg           <= q_tj;
      pre_groups_reg       <= q_groups;
      pre_mv_reg           <= q_mv;
      pre_nv_reg           <= q_nv;
      pre_slot_reg         <= q_slot;
      pre_first_reg        <= q_first;
      pre_last_reg         <= q_last;
      pre_release_reg      <= q_release;
      pre_a_pitch_reg      <= q_a_pitch;
      pre_b_pitch_reg      <= q_b_pitch;
      pre_a_start_reg      <= q_a_start;
      pre_b_start_reg      <= q_b_start;
      pre_fmt_reg          <= q_fmt;
      pre_mx_reg           <= q_mx;
      pre_a_lane_major_reg <= q_a_lane_major;
      pre_b_lane_major_reg <= q_b_lane_major;
      pre_mv_mask_reg      <= thermometer(q_mv);
      pre_nv_mask_reg      <= thermometer(q_nv);
      pre_kv_mask_reg      <= thermometer(q_kv_last);
    end
  end

  // read addresses step by one pitch every eight reads. At the end of a group
  // a K-major stream carries on, and a lane-major stream returns to its first
  // row and moves to the next word (every second group for MXFP4).
  wire row_end = (act_step_reg[BANK_W-1:0] == ROW_END);
  wire word_step = !act_mx_reg || act_group_reg[0];
  wire [AW-1:0] a_addr_stepped = act_a_addr_reg + {{(AW - `BMX_PITCH_W) {1'b0}}, act_a_pitch_reg};
  wire [AW-1:0] b_addr_stepped = act_b_addr_reg + {{(AW - `BMX_PITCH_W) {1'b0}}, act_b_pitch_reg};
  wire [AW-1:0] a_group_stepped = act_a_group_reg + {{(AW - 1) {1'b0}}, word_step};
  wire [AW-1:0] b_group_stepped = act_b_group_reg + {{(AW - 1) {1'b0}}, word_step};

  always @* begin
    act_valid_next      = act_valid_reg;
    act_skip_next       = act_skip_reg;
    act_step_next       = act_step_reg;
    act_group_next      = act_group_reg;
    act_last_group_next = act_last_group_reg;
    act_a_addr_next     = act_a_addr_reg;
    act_b_addr_next     = act_b_addr_reg;
    act_a_group_next    = act_a_group_reg;
    act_b_group_next    = act_b_group_reg;

    if (promote) begin
      act_valid_next      = 1'b1;
      act_skip_next       = poison[pre_job_reg];
      act_step_next       = {STEP_W{1'b0}};
      act_group_next      = {GROUP_W{1'b0}};
      act_last_group_next = (pre_groups_reg == ONE_GROUP);
      act_a_addr_next     = pre_a_start_reg;
      act_b_addr_next     = pre_b_start_reg;
      act_a_group_next    = pre_a_start_reg;
      act_b_group_next    = pre_b_start_reg;
    end else if (act_done) begin
      act_valid_next = 1'b0;
    end else if (act_valid_reg) begin
      act_step_next = act_step_reg + 1'b1;
      if (act_group_end) begin
        act_group_next      = act_group_reg + 1'b1;
        act_last_group_next = ({1'b0, act_group_reg} + TWO_GROUPS == act_groups_reg);
        act_a_group_next    = a_group_stepped;
        act_b_group_next    = b_group_stepped;
        act_a_addr_next     = act_a_lane_major_reg ? a_group_stepped : a_addr_stepped;
        act_b_addr_next     = act_b_lane_major_reg ? b_group_stepped : b_addr_stepped;
      end else if (row_end) begin
        act_a_addr_next = a_addr_stepped;
        act_b_addr_next = b_addr_stepped;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      act_valid_reg <= 1'b0;
      act_skip_reg  <= 1'b0;
    end else begin
      act_valid_reg <= act_valid_next;
      act_skip_reg  <= act_skip_next;
    end
  end

  always @(posedge clk) begin
    act_step_reg       <= act_step_next;
    act_group_reg      <= act_group_next;
    act_last_group_reg <= act_last_group_next;
    act_a_addr_reg     <= act_a_addr_next;
    act_b_addr_reg     <= act_b_addr_next;
    act_a_group_reg    <= act_a_group_next;
    act_b_group_reg    <= act_b_group_next;
  end

  always @(posedge clk) begin
    if (promote) begin
      act_job_reg          <= pre_job_reg;
      act_half_reg         <= pre_half_reg;
      act_ti_reg           <= pre_ti_reg;
      act_tj_reg           <= pre_tj_reg;
      act_groups_reg       <= pre_groups_reg;
      act_mv_reg           <= pre_mv_reg;
      act_nv_reg           <= pre_nv_reg;
      act_slot_reg         <= pre_slot_reg;
      act_first_reg        <= pre_first_reg;
      act_last_reg         <= pre_last_reg;
      act_release_reg      <= pre_release_reg;
      act_a_pitch_reg      <= pre_a_pitch_reg;
      act_b_pitch_reg      <= pre_b_pitch_reg;
      act_fmt_reg          <= pre_fmt_reg;
      act_mx_reg           <= pre_mx_reg;
      act_a_lane_major_reg <= pre_a_lane_major_reg;
      act_b_lane_major_reg <= pre_b_lane_major_reg;
      act_mv_mask_reg      <= pre_mv_mask_reg;
      act_nv_mask_reg      <= pre_nv_mask_reg;
      act_kv_mask_reg      <= pre_kv_mask_reg;
    end
  end

  // read issue
  assign rd_valid  = act_valid_reg && !act_skip_reg;
  assign rd_half   = act_half_reg;
  assign rd_bank   = act_step_reg[BANK_W-1:0];
  assign rd_a_addr = act_a_addr_reg;
  assign rd_b_addr = act_b_addr_reg;

  assign sc_valid  = rd_valid && act_mx_reg && (act_step_reg == {STEP_W{1'b0}});
  assign sc_a_word = {act_group_reg, act_ti_reg};
  assign sc_b_word = {act_group_reg, act_tj_reg};

  // edge masks. A lane-major word is one lane, so the lane mask gates the
  // whole word and the K mask selects elements. A K-major word is one K step,
  // so the roles swap.
  wire [LANES-1:0] all_lanes = {LANES{1'b1}};
  wire [LANES-1:0] k_mask = act_last_group_reg ? act_kv_mask_reg : all_lanes;
  wire k_step_valid = !act_last_group_reg || act_kv_mask_reg[act_step_reg];
  wire a_word_valid = act_a_lane_major_reg ? act_mv_mask_reg[act_step_reg] : k_step_valid;
  wire b_word_valid = act_b_lane_major_reg ? act_nv_mask_reg[act_step_reg] : k_step_valid;
  wire [LANES-1:0] a_mask = !a_word_valid ? {LANES{1'b0}} :
      act_a_lane_major_reg ? k_mask : act_mv_mask_reg;
  wire [LANES-1:0] b_mask = !b_word_valid ? {LANES{1'b0}} :
      act_b_lane_major_reg ? k_mask : act_nv_mask_reg;
  wire a_nibble = act_a_lane_major_reg ? act_group_reg[0] : act_ti_reg[0];
  wire b_nibble = act_b_lane_major_reg ? act_group_reg[0] : act_tj_reg[0];
  wire group_first = act_first_reg && (act_group_reg == {GROUP_W{1'b0}});
  wire group_last = act_last_reg && act_last_group_reg;

  // read pipeline to the skew buffer write
  localparam META_W = STEP_W + 1 + FMT_W + 4 + 2 * LANES + `BMX_JOB_W + `BMX_SLOT_W + 2 +
      2 * `BMX_VALID_W;

  wire [META_W-1:0] issue_meta = {
    act_step_reg,
    act_mx_reg,
    act_fmt_reg,
    act_a_lane_major_reg,
    act_b_lane_major_reg,
    a_nibble,
    b_nibble,
    a_mask,
    b_mask,
    act_job_reg,
    act_slot_reg,
    group_first,
    group_last,
    act_mv_reg,
    act_nv_reg
  };

  reg read_valid_reg;
  reg write_valid_reg;
  reg [META_W-1:0] read_meta_reg;
  reg [META_W-1:0] write_meta_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_reg  <= 1'b0;
      write_valid_reg <= 1'b0;
    end else begin
      read_valid_reg  <= rd_valid;
      write_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    read_meta_reg  <= issue_meta;
    write_meta_reg <= read_meta_reg;
  end

  assign sk_valid = write_valid_reg;
  assign {sk_step, sk_mx, sk_fmt, sk_a_lane_major, sk_b_lane_major, sk_a_nibble, sk_b_nibble,
          sk_a_mask, sk_b_mask, sk_job, sk_slot, sk_first, sk_last, sk_mv, sk_nv} = write_meta_reg;

  // half release after the last read, skipped commands included
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      half_free    <= 1'b0;
      half_free_id <= 1'b0;
    end else begin
      half_free <= act_done && act_release_reg;
      if (act_done && act_release_reg) begin
        half_free_id <= act_half_reg;
      end
    end
  end

  assign feeder_idle = !queue_valid && !pre_valid_reg && !act_valid_reg && !read_valid_reg &&
      !write_valid_reg;

endmodule

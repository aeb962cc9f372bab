`include "bmx_defs.vh"

module bmx_agen_load (
    input wire clk,
    input wire rst_n,

    input wire                   ctx_valid,
    input wire [ `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the descriptor fields of this walker are kept
    input wire [`BMX_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [  `BMX_JOBS-1:0] poison,
    input wire                   flush,

    input  wire                       ld_valid,
    output wire                       ld_ready,
    input  wire [     `BMX_JOB_W-1:0] ld_job,
    input  wire [    `BMX_KIND_W-1:0] ld_kind,
    input  wire                       ld_half,
    input  wire [`BMX_TILE_IDX_W-1:0] ld_tm0,
    input  wire [`BMX_TILE_IDX_W-1:0] ld_tn0,
    input  wire [   `BMX_BLOCK_W-1:0] ld_bm,
    input  wire [   `BMX_BLOCK_W-1:0] ld_bn,
    input  wire [     `BMX_DIM_W-1:0] ld_k0,
    input  wire [      `BMX_KP_W-1:0] ld_kv,
    input  wire [   `BMX_PITCH_W-1:0] ld_pitch,
    input  wire [   `BMX_BANK_AW-1:0] ld_base,
    output wire                       ld_issued,
    output wire                       ld_issued_half,
    output wire [    `BMX_KIND_W-1:0] ld_issued_kind,
    output wire [   `BMX_ISSUE_W-1:0] ld_issued_count,

    output wire                        rq_valid,
    input  wire                        rq_ready,
    output wire [     `BMX_ADDR_W-1:0] rq_addr,
    output wire [    `BMX_BYTES_W-1:0] rq_bytes,
    output wire [      `BMX_JOB_W-1:0] rq_job,
    output wire [     `BMX_DEST_W-1:0] rq_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    output wire [    `BMX_PITCH_W-1:0] rq_pitch,
    output wire [`BMX_HALF_BANK_W-1:0] rq_wrap_bank,

    output wire load_idle
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam DIM_W = `BMX_DIM_W;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam TILE_W = `BMX_TILE_IDX_W;
  localparam JOBS = `BMX_JOBS;
  localparam SLOTS = 4 * JOBS;
  localparam CMD_W = JOB_W + 2 + 1 + 2 * TILE_W + 5 + 5 + DIM_W + 9 + 5 + `BMX_BANK_AW;
  localparam ROWS_W = 10;
  localparam RUN_W = 13;
  localparam [RUN_W-1:0] RUN_MAX = 13'd4096;
  localparam [11:0] SCALE_GROUP_STEP = 12'd16;
  localparam [1:0] SLOT_A = `BMX_LD_A;
  localparam [1:0] SLOT_B = `BMX_LD_B;
  localparam [1:0] SLOT_SCALE_A = `BMX_LD_SCALE_A;
  localparam [1:0] SLOT_SCALE_B = `BMX_LD_SCALE_B;

  // per-job descriptor fields
  reg                mx_reg      [ 0:JOBS-1];
  reg                trans_a_reg [ 0:JOBS-1];
  reg                trans_b_reg [ 0:JOBS-1];
  reg [   DIM_W-1:0] m_reg       [ 0:JOBS-1];
  reg [   DIM_W-1:0] n_reg       [ 0:JOBS-1];
  reg [  ADDR_W-1:0] a_base_reg  [ 0:JOBS-1];
  reg [  ADDR_W-1:0] b_base_reg  [ 0:JOBS-1];
  reg [  ADDR_W-1:0] sa_base_reg [ 0:JOBS-1];
  reg [  ADDR_W-1:0] sb_base_reg [ 0:JOBS-1];
  reg [STRIDE_W-1:0] a_stride_reg[ 0:JOBS-1];
  reg [STRIDE_W-1:0] b_stride_reg[ 0:JOBS-1];

  // row pointers per job and slot (A, B, A scales, B scales)
  reg [   DIM_W-1:0] cur_idx_reg [0:SLOTS-1];
  reg [  ADDR_W-1:0] cur_ptr_reg [0:SLOTS-1];
  reg [   DIM_W-1:0] end_idx_reg [0:SLOTS-1];
  reg [  ADDR_W-1:0] end_ptr_reg [0:SLOTS-1];

  always @(posedge clk) begin
    if (ctx_valid) begin
      mx_reg[ctx_job]       <= (ctx_desc[`BMX_CTL_IN_FMT] == `BMX_IN_MXFP4);
      trans_a_reg[ctx_job]  <= ctx_desc[`BMX_CTL_TRANS_A];
      trans_b_reg[ctx_job]  <= ctx_desc[`BMX_CTL_TRANS_B];
      m_reg[ctx_job]        <= ctx_desc[`BMX_DESC_M];
      n_reg[ctx_job]        <= ctx_desc[`BMX_DESC_N];
      a_base_reg[ctx_job]   <= {ctx_desc[`BMX_DESC_A_HI], ctx_desc[`BMX_DESC_A_LO]};
      b_base_reg[ctx_job]   <= {ctx_desc[`BMX_DESC_B_HI], ctx_desc[`BMX_DESC_B_LO]};
      sa_base_reg[ctx_job]  <= {ctx_desc[`BMX_DESC_SA_HI], ctx_desc[`BMX_DESC_SA_LO]};
      sb_base_reg[ctx_job]  <= {ctx_desc[`BMX_DESC_SB_HI], ctx_desc[`BMX_DESC_SB_LO]};
      a_stride_reg[ctx_job] <= ctx_desc[`BMX_DESC_A_STRIDE];
      b_stride_reg[ctx_job] <= ctx_desc[`BMX_DESC_B_STRIDE];
    end
  end

  // command queue
  wire             cmd_valid;
  wire             cmd_pop;
  wire [CMD_W-1:0] cmd_data;

  bmx_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .s_valid(ld_valid),
      .s_ready(ld_ready),
      .s_data({
        ld_job, ld_kind, ld_half, ld_tm0, ld_tn0, ld_bm, ld_bn, ld_k0, ld_kv, ld_pitch, ld_base
      }),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data(cmd_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [       JOB_W-1:0] cmd_job;
  wire [             1:0] cmd_kind;
  wire                    cmd_half;
  wire [      TILE_W-1:0] cmd_tm0;
  wire [      TILE_W-1:0] cmd_tn0;
  wire [             4:0] cmd_bm;
  wire [             4:0] cmd_bn;
  wire [       DIM_W-1:0] cmd_k0;
  wire [             8:0] cmd_kv;
  wire [             4:0] cmd_pitch;
  wire [`BMX_BANK_AW-1:0] cmd_base;

  assign {cmd_job, cmd_kind, cmd_half, cmd_tm0, cmd_tn0, cmd_bm, cmd_bn, cmd_k0, cmd_kv, cmd_pitch,
          cmd_base} = cmd_data;

  // setup stage 1: descriptor lookup and edge distances
  reg                         s1_valid_reg;
  reg  [           JOB_W-1:0] s1_job_reg;
  reg  [                 1:0] s1_kind_reg;
  reg                         s1_half_reg;
  reg  [          TILE_W-1:0] s1_tm0_reg;
  reg  [          TILE_W-1:0] s1_tn0_reg;
  reg  [                 4:0] s1_bm_reg;
  reg  [                 4:0] s1_bn_reg;
  reg  [           DIM_W-1:0] s1_k0_reg;
  reg  [                 8:0] s1_kv_reg;
  reg  [                 4:0] s1_pitch_reg;
  reg  [    `BMX_BANK_AW-1:0] s1_base_reg;
  reg                         s1_mx_reg;
  reg                         s1_trans_reg;
  reg  [           DIM_W-1:0] s1_m_left_reg;
  reg  [           DIM_W-1:0] s1_n_left_reg;
  reg  [        STRIDE_W-1:0] s1_stride_reg;

  // setup stage 2: rows, row bytes, column offset and start index
  reg                         s2_valid_reg;
  reg  [           JOB_W-1:0] s2_job_reg;
  reg  [                 1:0] s2_kind_reg;
  reg                         s2_half_reg;
  reg  [                 4:0] s2_pitch_reg;
  reg  [    `BMX_BANK_AW-1:0] s2_base_reg;
  reg  [          ROWS_W-1:0] s2_rows_reg;
  reg  [          ROWS_W-1:0] s2_row_bytes_reg;
  reg  [           DIM_W-1:0] s2_col_off_reg;
  reg  [           DIM_W-1:0] s2_start_idx_reg;
  reg  [        STRIDE_W-1:0] s2_stride_reg;

  // walker
  reg                         walk_active_reg;
  reg                         walk_prime_reg;
  reg  [           JOB_W-1:0] walk_job_reg;
  reg  [                 1:0] walk_kind_reg;
  reg                         walk_half_reg;
  reg  [                 4:0] walk_pitch_reg;
  reg  [          ROWS_W-1:0] walk_left_reg;
  reg  [          ROWS_W-1:0] walk_row_bytes_reg;
  reg  [           DIM_W-1:0] walk_col_off_reg;
  reg  [        STRIDE_W-1:0] walk_stride_reg;
  reg  [           DIM_W-1:0] walk_end_idx_reg;
  reg                         walk_coalesce_reg;
  reg  [          ADDR_W-1:0] walk_ptr_reg;
  reg  [          ADDR_W-1:0] walk_addr_reg;
  reg  [                 2:0] walk_bank_reg;
  reg  [    `BMX_BANK_AW-1:0] walk_word_reg;
  reg  [`BMX_DEST_ADDR_W-1:0] walk_scale_dest_reg;
  reg  [                10:0] walk_count_reg;
  reg                         run_open_reg;
  reg  [          ADDR_W-1:0] run_addr_reg;
  reg  [`BMX_DEST_ADDR_W-1:0] run_dest_reg;
  reg  [           RUN_W-1:0] run_bytes_reg;
  reg  [           RUN_W-1:0] run_room_reg;

  // request register
  reg                         out_valid_reg;
  reg  [          ADDR_W-1:0] out_addr_reg;
  reg  [           RUN_W-1:0] out_bytes_reg;
  reg  [           JOB_W-1:0] out_job_reg;
  reg  [     `BMX_DEST_W-1:0] out_dest_reg;
  reg  [`BMX_DEST_ADDR_W-1:0] out_dest_addr_reg;
  reg  [                 4:0] out_pitch_reg;
  reg  [                 2:0] out_wrap_reg;
  reg                         out_last_reg;
  reg                         out_half_reg;
  reg  [                 1:0] out_kind_reg;
  reg  [                10:0] out_count_reg;

  reg                         issued_reg;
  reg                         issued_half_reg;
  reg  [                 1:0] issued_kind_reg;
  reg  [                10:0] issued_count_reg;

  // stage moves
  wire                        walk_scale = walk_kind_reg[1];
  wire                        walk_poisoned = poison[walk_job_reg];
  wire                        out_poisoned = poison[out_job_reg];
  wire                        out_free = !out_valid_reg || rq_ready || out_poisoned;

  wire                        s2_take = s2_valid_reg && !walk_active_reg;
  wire                        s2_move = !s2_valid_reg || s2_take || poison[s2_job_reg];
  wire                        s1_move = !s1_valid_reg || s2_move || poison[s1_job_reg];
  assign cmd_pop = cmd_valid && (s1_move || poison[cmd_job]);

  wire cmd_load = cmd_valid && s1_move && !poison[cmd_job];
  wire s1_load = s1_valid_reg && s2_move && !poison[s1_job_reg];
  wire s2_load = s2_take && !poison[s2_job_reg];

  // stage 1 lookup
  wire cmd_is_b = (cmd_kind == `BMX_LD_B) || (cmd_kind == `BMX_LD_SCALE_B);
  reg [STRIDE_W-1:0] cmd_stride;

  always @(*) begin
    case (cmd_kind)
      `BMX_LD_A: cmd_stride = a_stride_reg[cmd_job];
      `BMX_LD_B: cmd_stride = b_stride_reg[cmd_job];
      `BMX_LD_SCALE_A: cmd_stride = {{(STRIDE_W - DIM_W) {1'b0}}, m_reg[cmd_job]};
      default: cmd_stride = {{(STRIDE_W - DIM_W) {1'b0}}, n_reg[cmd_job]};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_move) begin
      s1_valid_reg <= cmd_load;
    end
  end

  always @(posedge clk) begin
    if (cmd_load) begin
      s1_job_reg    <= cmd_job;
      s1_kind_reg   <= cmd_kind;
      s1_half_reg   <= cmd_half;
      s1_tm0_reg    <= cmd_tm0;
      s1_tn0_reg    <= cmd_tn0;
      s1_bm_reg     <= cmd_bm;
      s1_bn_reg     <= cmd_bn;
      s1_k0_reg     <= cmd_k0;
      s1_kv_reg     <= cmd_kv;
      s1_pitch_reg  <= cmd_pitch;
      s1_base_reg   <= cmd_base;
      s1_mx_reg     <= mx_reg[cmd_job];
      s1_trans_reg  <= cmd_is_b ? trans_b_reg[cmd_job] : trans_a_reg[cmd_job];
      s1_m_left_reg <= m_reg[cmd_job] - {cmd_tm0, 5'd0};
      s1_n_left_reg <= n_reg[cmd_job] - {cmd_tn0, 5'd0};
      s1_stride_reg <= cmd_stride;
    end
  end

  // stage 2 shape
  wire [DIM_W-1:0] s1_m_span = {{(DIM_W - 10) {1'b0}}, s1_bm_reg, 5'd0};
  wire [DIM_W-1:0] s1_n_span = {{(DIM_W - 10) {1'b0}}, s1_bn_reg, 5'd0};
  wire [ROWS_W-1:0] s1_m_valid = (s1_m_left_reg < s1_m_span) ? s1_m_left_reg[ROWS_W-1:0] :
      s1_m_span[ROWS_W-1:0];
  wire [ROWS_W-1:0] s1_n_valid = (s1_n_left_reg < s1_n_span) ? s1_n_left_reg[ROWS_W-1:0] :
      s1_n_span[ROWS_W-1:0];
  wire [ROWS_W-1:0] s1_kv = {1'b0, s1_kv_reg};
  wire [ROWS_W-1:0] s1_groups = {5'd0, s1_kv_reg[8:5]} + {9'd0, (s1_kv_reg[4:0] != 5'd0)};
  wire [DIM_W-1:0] s1_m_off = {s1_tm0_reg, 5'd0};
  wire [DIM_W-1:0] s1_n_off = {s1_tn0_reg, 5'd0};

  reg [ROWS_W-1:0] s1_rows;
  reg [ROWS_W-1:0] s1_row_elems;
  reg [DIM_W-1:0] s1_elem_off;
  reg [DIM_W-1:0] s1_start_idx;

  always @(*) begin
    case (s1_kind_reg)
      `BMX_LD_A: begin
        s1_rows      = s1_trans_reg ? s1_kv : s1_m_valid;
        s1_row_elems = s1_trans_reg ? s1_m_valid : s1_kv;
        s1_elem_off  = s1_trans_reg ? s1_m_off : s1_k0_reg;
        s1_start_idx = s1_trans_reg ? s1_k0_reg : s1_m_off;
      end
      `BMX_LD_B: begin
        s1_rows      = s1_trans_reg ? s1_n_valid : s1_kv;
        s1_row_elems = s1_trans_reg ? s1_kv : s1_n_valid;
        s1_elem_off  = s1_trans_reg ? s1_k0_reg : s1_n_off;
        s1_start_idx = s1_trans_reg ? s1_n_off : s1_k0_reg;
      end
      `BMX_LD_SCALE_A: begin
        s1_rows      = s1_groups;
        s1_row_elems = s1_m_valid;
        s1_elem_off  = s1_m_off;
        s1_start_idx = {5'd0, s1_k0_reg[DIM_W-1:5]};
      end
      default: begin
        s1_rows      = s1_groups;
        s1_row_elems = s1_n_valid;
        s1_elem_off  = s1_n_off;
        s1_start_idx = {5'd0, s1_k0_reg[DIM_W-1:5]};
      end
    endcase
  end

  // mxfp4 packs two elements per byte, scales are one byte each
  wire s1_packed = s1_mx_reg && !s1_kind_reg[1];
  wire [ROWS_W-1:0] s1_row_bytes = s1_packed ? ({1'b0, s1_row_elems[ROWS_W-1:1]} +
      {{(ROWS_W - 1) {1'b0}}, s1_row_elems[0]}) : s1_row_elems;
  wire [DIM_W-1:0] s1_col_off = s1_packed ? {1'b0, s1_elem_off[DIM_W-1:1]} : s1_elem_off;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
    end else if (s2_move) begin
      s2_valid_reg <= s1_load;
    end
  end

  always @(posedge clk) begin
    if (s1_load) begin
      s2_job_reg       <= s1_job_reg;
      s2_kind_reg      <= s1_kind_reg;
      s2_half_reg      <= s1_half_reg;
      s2_pitch_reg     <= s1_pitch_reg;
      s2_base_reg      <= s1_base_reg;
      s2_rows_reg      <= s1_rows;
      s2_row_bytes_reg <= s1_row_bytes;
      s2_col_off_reg   <= s1_col_off;
      s2_start_idx_reg <= s1_start_idx;
      s2_stride_reg    <= s1_stride_reg;
    end
  end

  // pointer choice
  wire [3:0] s2_slot = {s2_job_reg, s2_kind_reg};
  reg [ADDR_W-1:0] s2_base_ptr;

  always @(*) begin
    case (s2_kind_reg)
      `BMX_LD_A: s2_base_ptr = a_base_reg[s2_job_reg];
      `BMX_LD_B: s2_base_ptr = b_base_reg[s2_job_reg];
      `BMX_LD_SCALE_A: s2_base_ptr = sa_base_reg[s2_job_reg];
      default: s2_base_ptr = sb_base_reg[s2_job_reg];
    endcase
  end

  wire s2_at_base = (s2_start_idx_reg == {DIM_W{1'b0}});
  wire s2_at_end = (s2_start_idx_reg == end_idx_reg[s2_slot]);
  wire s2_at_cur = (s2_start_idx_reg == cur_idx_reg[s2_slot]);
  /* verilator lint_off UNUSEDSIGNAL */
  // observed by the bound checker
  wire s2_ptr_known = s2_at_base || s2_at_end || s2_at_cur;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_W-1:0] s2_ptr = s2_at_base ? s2_base_ptr :
      s2_at_cur ? cur_ptr_reg[s2_slot] : end_ptr_reg[s2_slot];

  wire [RUN_W-1:0] s2_row_span = {3'd0, s2_row_bytes_reg};
  wire [RUN_W-1:0] s2_pitch_span = {3'd0, s2_pitch_reg, 5'd0};
  wire s2_coalesce = !s2_kind_reg[1] && (s2_row_span == s2_pitch_span) &&
      (s2_stride_reg == {{(STRIDE_W - RUN_W) {1'b0}}, s2_row_span});

  // walker step
  wire walk_last = (walk_left_reg == {{(ROWS_W - 1) {1'b0}}, 1'b1});
  wire [RUN_W-1:0] walk_span = {3'd0, walk_row_bytes_reg};
  wire [RUN_W-1:0] walk_room = (run_open_reg ? run_room_reg : RUN_MAX) - walk_span;
  wire walk_close = walk_last || !walk_coalesce_reg || (walk_room < walk_span);
  wire walk_run = walk_active_reg && !walk_prime_reg && !walk_poisoned;
  wire walk_step = walk_run && (!walk_close || out_free);
  wire walk_emit = walk_step && walk_close;
  wire [RUN_W-1:0] walk_bytes = (run_open_reg ? run_bytes_reg : {RUN_W{1'b0}}) + walk_span;
  wire [2:0] walk_bank_next = walk_bank_reg + 3'd1;
  wire [2:0] walk_wrap = walk_kind_reg[0] ? `BMX_B_BANK_OFFSET : `BMX_A_BANK_OFFSET;
  wire [`BMX_DEST_ADDR_W-1:0] walk_dest = walk_scale ? walk_scale_dest_reg :
      {walk_half_reg, walk_bank_reg, walk_word_reg};
  wire [ADDR_W-1:0] walk_ptr_next = walk_ptr_reg + {{(ADDR_W - STRIDE_W) {1'b0}}, walk_stride_reg};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_active_reg <= 1'b0;
      walk_prime_reg  <= 1'b0;
      run_open_reg    <= 1'b0;
    end else if (s2_load) begin
      walk_active_reg <= 1'b1;
      walk_prime_reg  <= 1'b1;
      run_open_reg    <= 1'b0;
    end else if (walk_active_reg && walk_poisoned) begin
      walk_active_reg <= 1'b0;
      run_open_reg    <= 1'b0;
    end else begin
      if (walk_prime_reg) begin
        walk_prime_reg <= 1'b0;
      end
      if (walk_step) begin
        run_open_reg <= !walk_close;
        if (walk_last) begin
          walk_active_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s2_load) begin
      walk_job_reg        <= s2_job_reg;
      walk_kind_reg       <= s2_kind_reg;
      walk_half_reg       <= s2_half_reg;
      walk_pitch_reg      <= s2_pitch_reg;
      walk_left_reg       <= s2_rows_reg;
      walk_row_bytes_reg  <= s2_row_bytes_reg;
      walk_col_off_reg    <= s2_col_off_reg;
      walk_stride_reg     <= s2_stride_reg;
      walk_end_idx_reg    <= s2_start_idx_reg + {{(DIM_W - ROWS_W) {1'b0}}, s2_rows_reg};
      walk_coalesce_reg   <= s2_coalesce;
      walk_ptr_reg        <= s2_ptr;
      walk_bank_reg       <= s2_kind_reg[0] ? `BMX_B_BANK_OFFSET : `BMX_A_BANK_OFFSET;
      walk_word_reg       <= s2_base_reg;
      walk_scale_dest_reg <= {4'd0, s2_half_reg, 7'd0};
      walk_count_reg      <= 11'd0;
    end else if (walk_prime_reg) begin
      walk_addr_reg <= walk_ptr_reg + {{(ADDR_W - DIM_W) {1'b0}}, walk_col_off_reg};
    end else if (walk_step) begin
      walk_ptr_reg        <= walk_ptr_next;
      walk_addr_reg       <= walk_addr_reg + {{(ADDR_W - STRIDE_W) {1'b0}}, walk_stride_reg};
      walk_left_reg       <= walk_left_reg - 1'b1;
      walk_bank_reg       <= walk_bank_next;
      walk_scale_dest_reg <= walk_scale_dest_reg + SCALE_GROUP_STEP;
      if (walk_bank_next == walk_wrap) begin
        walk_word_reg <= walk_word_reg + {3'd0, walk_pitch_reg};
      end
      if (walk_emit) begin
        walk_count_reg <= walk_count_reg + 11'd1;
      end else begin
        run_bytes_reg <= walk_bytes;
        run_room_reg  <= walk_room;
        if (!run_open_reg) begin
          run_addr_reg <= walk_addr_reg;
          run_dest_reg <= walk_dest;
        end
      end
    end
  end

  // pointer bookkeeping
  always @(posedge clk) begin : cur_idx_update
    integer i;
    if (ctx_valid) begin
      for (i = 0; i < 4; i = i + 1) begin
        cur_idx_reg[{ctx_job, i[1:0]}] <= {DIM_W{1'b0}};
        end_idx_reg[{ctx_job, i[1:0]}] <= {DIM_W{1'b0}};
      end
      cur_ptr_reg[{ctx_job, SLOT_A}] <= {ctx_desc[`BMX_DESC_A_HI], ctx_desc[`BMX_DESC_A_LO]};
      cur_ptr_reg[{ctx_job, SLOT_B}] <= {ctx_desc[`BMX_DESC_B_HI], ctx_desc[`BMX_DESC_B_LO]};
      cur_ptr_reg[{
        ctx_job, SLOT_SCALE_A
      }] <= {
        ctx_desc[`BMX_DESC_SA_HI], ctx_desc[`BMX_DESC_SA_LO]
      };
      cur_ptr_reg[{
        ctx_job, SLOT_SCALE_B
      }] <= {
        ctx_desc[`BMX_DESC_SB_HI], ctx_desc[`BMX_DESC_SB_LO]
      };
      end_ptr_reg[{ctx_job, SLOT_A}] <= {ctx_desc[`BMX_DESC_A_HI], ctx_desc[`BMX_DESC_A_LO]};
      end_ptr_reg[{ctx_job, SLOT_B}] <= {ctx_desc[`BMX_DESC_B_HI], ctx_desc[`BMX_DESC_B_LO]};
      end_ptr_reg[{
        ctx_job, SLOT_SCALE_A
      }] <= {
        ctx_desc[`BMX_DESC_SA_HI], ctx_desc[`BMX_DESC_SA_LO]
      };
      end_ptr_reg[{
        ctx_job, SLOT_SCALE_B
      }] <= {
        ctx_desc[`BMX_DESC_SB_HI], ctx_desc[`BMX_DESC_SB_LO]
      };
    end
    if (s2_load) begin
      cur_idx_reg[s2_slot] <= s2_start_idx_reg;
      cur_ptr_reg[s2_slot] <= s2_ptr;
    end
    if (walk_step && walk_last) begin
      end_idx_reg[{walk_job_reg, walk_kind_reg}] <= walk_end_idx_reg;
      end_ptr_reg[{walk_job_reg, walk_kind_reg}] <= walk_ptr_next;
    end
  end

  // request register
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= walk_emit;
    end
  end

  always @(posedge clk) begin
    if (walk_emit) begin
      out_addr_reg      <= run_open_reg ? run_addr_reg : walk_addr_reg;
      out_bytes_reg     <= walk_bytes;
      out_job_reg       <= walk_job_reg;
      out_dest_addr_reg <= run_open_reg ? run_dest_reg : walk_dest;
      out_last_reg      <= walk_last;
      out_half_reg      <= walk_half_reg;
      out_kind_reg      <= walk_kind_reg;
      out_count_reg     <= walk_count_reg + 11'd1;
      case (walk_kind_reg)
        `BMX_LD_A: out_dest_reg <= `BMX_DEST_SPAD_A;
        `BMX_LD_B: out_dest_reg <= `BMX_DEST_SPAD_B;
        `BMX_LD_SCALE_A: out_dest_reg <= `BMX_DEST_SCALE_A;
        default: out_dest_reg <= `BMX_DEST_SCALE_B;
      endcase
      out_pitch_reg <= walk_scale ? 5'd0 : walk_pitch_reg;
      out_wrap_reg  <= walk_scale ? 3'd0 : walk_wrap;
    end
  end

  // issue report
  wire out_accept = rq_valid && rq_ready;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      issued_reg <= 1'b0;
    end else begin
      issued_reg <= out_accept && out_last_reg;
    end
  end

  always @(posedge clk) begin
    if (out_accept && out_last_reg) begin
      issued_half_reg  <= out_half_reg;
      issued_kind_reg  <= out_kind_reg;
      issued_count_reg <= out_count_reg;
    end
  end

  assign rq_valid = out_valid_reg && !out_poisoned;
  assign rq_addr = out_addr_reg;
  assign rq_bytes = out_bytes_reg;
  assign rq_job = out_job_reg;
  assign rq_dest = out_dest_reg;
  assign rq_dest_addr = out_dest_addr_reg;
  assign rq_pitch = out_pitch_reg;
  assign rq_wrap_bank = out_wrap_reg;

  assign ld_issued = issued_reg;
  assign ld_issued_half = issued_half_reg;
  assign ld_issued_kind = issued_kind_reg;
  assign ld_issued_count = issued_count_reg;

  assign load_idle = !cmd_valid && !s1_valid_reg && !s2_valid_reg && !walk_active_reg &&
      !out_valid_reg && !issued_reg;

endmodule

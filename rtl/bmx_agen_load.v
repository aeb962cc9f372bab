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
  localparam KIND_W = `BMX_KIND_W;
  localparam SLOT_W = JOB_W + KIND_W;
  localparam SLOTS = JOBS << KIND_W;
  localparam ROWS_W = `BMX_PANEL_ROWS_W;
  localparam BYTES_W = `BMX_BYTES_W;
  localparam COUNT_W = `BMX_ISSUE_W;
  localparam WALKERS = 2;
  localparam HALF_W = ADDR_W / 2;
  localparam BLOCK_W = `BMX_BLOCK_W;
  localparam KP_W = `BMX_KP_W;
  localparam PITCH_W = `BMX_PITCH_W;
  localparam EDGE_W = `BMX_ROW_W;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam GROUP_SHIFT = $clog2(`BMX_GROUP);
  localparam [KIND_W-1:0] SLOT_A = `BMX_LD_A;
  localparam [KIND_W-1:0] SLOT_B = `BMX_LD_B;
  localparam [KIND_W-1:0] SLOT_SCALE_A = `BMX_LD_SCALE_A;
  localparam [KIND_W-1:0] SLOT_SCALE_B = `BMX_LD_SCALE_B;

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

  // commands enter stage 1 directly, the sequencer's command register being the queue
  wire cmd_valid = ld_valid;
  wire [JOB_W-1:0] cmd_job = ld_job;
  wire [KIND_W-1:0] cmd_kind = ld_kind;
  wire cmd_half = ld_half;
  wire [TILE_W-1:0] cmd_tm0 = ld_tm0;
  wire [TILE_W-1:0] cmd_tn0 = ld_tn0;
  wire [BLOCK_W-1:0] cmd_bm = ld_bm;
  wire [BLOCK_W-1:0] cmd_bn = ld_bn;
  wire [DIM_W-1:0] cmd_k0 = ld_k0;
  wire [KP_W-1:0] cmd_kv = ld_kv;
  wire [PITCH_W-1:0] cmd_pitch = ld_pitch;
  wire [`BMX_BANK_AW-1:0] cmd_base = ld_base;

  // setup stage 1: descriptor lookup and edge distances
  reg s1_valid_reg;
  reg [JOB_W-1:0] s1_job_reg;
  reg [KIND_W-1:0] s1_kind_reg;
  reg s1_half_reg;
  reg [TILE_W-1:0] s1_tm0_reg;
  reg [TILE_W-1:0] s1_tn0_reg;
  reg [BLOCK_W-1:0] s1_bm_reg;
  reg [BLOCK_W-1:0] s1_bn_reg;
  reg [DIM_W-1:0] s1_k0_reg;
  reg [KP_W-1:0] s1_kv_reg;
  reg [PITCH_W-1:0] s1_pitch_reg;
  reg [`BMX_BANK_AW-1:0] s1_base_reg;
  reg s1_mx_reg;
  reg s1_trans_reg;
  reg [DIM_W-1:0] s1_m_left_reg;
  reg [DIM_W-1:0] s1_n_left_reg;
  reg [STRIDE_W-1:0] s1_stride_reg;

  // setup stage 2: rows, row bytes, column offset and start index
  reg s2_valid_reg;
  reg [JOB_W-1:0] s2_job_reg;
  reg [KIND_W-1:0] s2_kind_reg;
  reg s2_half_reg;
  reg [PITCH_W-1:0] s2_pitch_reg;
  reg [`BMX_BANK_AW-1:0] s2_base_reg;
  reg [ROWS_W-1:0] s2_rows_reg;
  reg [ROWS_W-1:0] s2_row_bytes_reg;
  reg [DIM_W-1:0] s2_col_off_reg;
  reg [DIM_W-1:0] s2_start_idx_reg;
  reg [STRIDE_W-1:0] s2_stride_reg;

  // issue report
  reg issued_reg;
  reg issued_half_reg;
  reg [`BMX_KIND_W-1:0] issued_kind_reg;
  reg [COUNT_W-1:0] issued_count_reg;

  // stage moves; a and a scales go to walker 0, b and b scales to walker 1
  wire [WALKERS-1:0] walk_busy;
  wire s2_walker = s2_kind_reg[`BMX_KIND_B_BIT];
  wire [WALKERS-1:0] walk_busy_half;

  // the next panel starts only once both walkers are done with the current one, so that its
  // reads do not slow the panel that the array waits for
  wire s2_other_free = !walk_busy[!s2_walker] || (walk_busy_half[!s2_walker] == s2_half_reg);
  wire s2_take = s2_valid_reg && !walk_busy[s2_walker] && s2_other_free;
  wire s2_move = !s2_valid_reg || s2_take || poison[s2_job_reg];
  wire s1_move = !s1_valid_reg || s2_move || poison[s1_job_reg];
  assign ld_ready = s1_move;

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
      s1_m_left_reg <= m_reg[cmd_job] - {cmd_tm0, {EDGE_W{1'b0}}};
      s1_n_left_reg <= n_reg[cmd_job] - {cmd_tn0, {EDGE_W{1'b0}}};
      s1_stride_reg <= cmd_stride;
    end
  end

  // stage 2 shape
  wire [DIM_W-1:0] s1_m_span = {{(DIM_W - BLOCK_W - EDGE_W) {1'b0}}, s1_bm_reg, {EDGE_W{1'b0}}};
  wire [DIM_W-1:0] s1_n_span = {{(DIM_W - BLOCK_W - EDGE_W) {1'b0}}, s1_bn_reg, {EDGE_W{1'b0}}};
  wire [ROWS_W-1:0] s1_m_valid = (s1_m_left_reg < s1_m_span) ? s1_m_left_reg[ROWS_W-1:0] :
      s1_m_span[ROWS_W-1:0];
  wire [ROWS_W-1:0] s1_n_valid = (s1_n_left_reg < s1_n_span) ? s1_n_left_reg[ROWS_W-1:0] :
      s1_n_span[ROWS_W-1:0];
  wire [ROWS_W-1:0] s1_kv = {1'b0, s1_kv_reg};
  wire [ROWS_W-1:0] s1_groups = {{(ROWS_W - KP_W + GROUP_SHIFT) {1'b0}}, s1_kv_reg[KP_W-1:GROUP_SHIFT]} +
      {{(ROWS_W - 1) {1'b0}}, (s1_kv_reg[GROUP_SHIFT-1:0] != {GROUP_SHIFT{1'b0}})};
  wire [DIM_W-1:0] s1_m_off = {s1_tm0_reg, {EDGE_W{1'b0}}};
  wire [DIM_W-1:0] s1_n_off = {s1_tn0_reg, {EDGE_W{1'b0}}};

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
        s1_start_idx = s1_k0_reg >> GROUP_SHIFT;
      end
      default: begin
        s1_rows      = s1_groups;
        s1_row_elems = s1_n_valid;
        s1_elem_off  = s1_n_off;
        s1_start_idx = s1_k0_reg >> GROUP_SHIFT;
      end
    endcase
  end

  // mxfp4 packs two elements per byte, scales are one byte each
  wire s1_packed = s1_mx_reg && !s1_kind_reg[`BMX_KIND_SCALE_BIT];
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
  wire [SLOT_W-1:0] s2_slot = {s2_job_reg, s2_kind_reg};
  reg  [ADDR_W-1:0] s2_base_ptr;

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

  // first byte of the first row, low half only. The column offset is added to each candidate
  // pointer so that the choice waits only for its select.
  wire [HALF_W:0] s2_col_off_ext = {{(HALF_W - DIM_W + 1) {1'b0}}, s2_col_off_reg};
  wire [HALF_W:0] s2_base_low = {1'b0, s2_base_ptr[HALF_W-1:0]} + s2_col_off_ext;
  wire [HALF_W:0] s2_cur_low = {1'b0, cur_ptr_reg[s2_slot][HALF_W-1:0]} + s2_col_off_ext;
  wire [HALF_W:0] s2_end_low = {1'b0, end_ptr_reg[s2_slot][HALF_W-1:0]} + s2_col_off_ext;
  wire [HALF_W:0] s2_addr_low = s2_at_base ? s2_base_low : (s2_at_cur ? s2_cur_low : s2_end_low);

  wire [BYTES_W-1:0] s2_row_span = {{(BYTES_W - ROWS_W) {1'b0}}, s2_row_bytes_reg};
  wire [BYTES_W-1:0] s2_pitch_span = {
    {(BYTES_W - PITCH_W - OFFSET_W) {1'b0}}, s2_pitch_reg, {OFFSET_W{1'b0}}
  };
  wire s2_coalesce = !s2_kind_reg[`BMX_KIND_SCALE_BIT] && (s2_row_span == s2_pitch_span) &&
      (s2_stride_reg == {{(STRIDE_W - BYTES_W) {1'b0}}, s2_row_span});

  // walkers
  wire [WALKERS-1:0] walk_end_valid;
  wire [WALKERS*JOB_W-1:0] walk_end_job;
  wire [WALKERS*`BMX_KIND_W-1:0] walk_end_kind;
  wire [WALKERS*DIM_W-1:0] walk_end_idx;
  wire [WALKERS*ADDR_W-1:0] walk_end_ptr;
  wire [WALKERS-1:0] walk_rq_valid;
  wire [WALKERS-1:0] walk_rq_ready;
  wire [WALKERS*ADDR_W-1:0] walk_rq_addr;
  wire [WALKERS*BYTES_W-1:0] walk_rq_bytes;
  wire [WALKERS*JOB_W-1:0] walk_rq_job;
  wire [WALKERS*`BMX_DEST_W-1:0] walk_rq_dest;
  wire [WALKERS*`BMX_DEST_ADDR_W-1:0] walk_rq_dest_addr;
  wire [WALKERS*`BMX_PITCH_W-1:0] walk_rq_pitch;
  wire [WALKERS*`BMX_HALF_BANK_W-1:0] walk_rq_wrap_bank;
  wire [WALKERS-1:0] walk_rq_last;
  wire [WALKERS-1:0] walk_rq_half;
  wire [WALKERS*`BMX_KIND_W-1:0] walk_rq_kind;
  wire [WALKERS*COUNT_W-1:0] walk_rq_count;
  wire [WALKERS-1:0] walk_idle;

  genvar w;
  generate
    for (w = 0; w < WALKERS; w = w + 1) begin : g_walk
      bmx_agen_walk u_walk (
          .clk           (clk),
          .rst_n         (rst_n),
          .flush         (flush),
          .poison        (poison),
          .run_load      (s2_load && (s2_walker == w)),
          .run_job       (s2_job_reg),
          .run_kind      (s2_kind_reg),
          .run_half      (s2_half_reg),
          .run_pitch     (s2_pitch_reg),
          .run_base      (s2_base_reg),
          .run_rows      (s2_rows_reg),
          .run_row_bytes (s2_row_bytes_reg),
          .run_start_idx (s2_start_idx_reg),
          .run_stride    (s2_stride_reg),
          .run_coalesce  (s2_coalesce),
          .run_ptr       (s2_ptr),
          .run_addr_low  (s2_addr_low[HALF_W-1:0]),
          .run_addr_carry(s2_addr_low[HALF_W]),
          .run_busy      (walk_busy[w]),
          .run_busy_half (walk_busy_half[w]),
          .end_valid     (walk_end_valid[w]),
          .end_job       (walk_end_job[w*JOB_W+:JOB_W]),
          .end_kind      (walk_end_kind[w*`BMX_KIND_W+:`BMX_KIND_W]),
          .end_idx       (walk_end_idx[w*DIM_W+:DIM_W]),
          .end_ptr       (walk_end_ptr[w*ADDR_W+:ADDR_W]),
          .rq_valid      (walk_rq_valid[w]),
          .rq_ready      (walk_rq_ready[w]),
          .rq_addr       (walk_rq_addr[w*ADDR_W+:ADDR_W]),
          .rq_bytes      (walk_rq_bytes[w*BYTES_W+:BYTES_W]),
          .rq_job        (walk_rq_job[w*JOB_W+:JOB_W]),
          .rq_dest       (walk_rq_dest[w*`BMX_DEST_W+:`BMX_DEST_W]),
          .rq_dest_addr  (walk_rq_dest_addr[w*`BMX_DEST_ADDR_W+:`BMX_DEST_ADDR_W]),
          .rq_pitch      (walk_rq_pitch[w*`BMX_PITCH_W+:`BMX_PITCH_W]),
          .rq_wrap_bank  (walk_rq_wrap_bank[w*`BMX_HALF_BANK_W+:`BMX_HALF_BANK_W]),
          .rq_last       (walk_rq_last[w]),
          .rq_half       (walk_rq_half[w]),
          .rq_kind       (walk_rq_kind[w*`BMX_KIND_W+:`BMX_KIND_W]),
          .rq_count      (walk_rq_count[w*COUNT_W+:COUNT_W]),
          .walk_idle     (walk_idle[w])
      );
    end
  endgenerate

  // pointer bookkeeping
  wire [SLOT_W-1:0] end0_slot = {walk_end_job[0+:JOB_W], walk_end_kind[0+:KIND_W]};
  wire [SLOT_W-1:0] end1_slot = {walk_end_job[JOB_W+:JOB_W], walk_end_kind[KIND_W+:KIND_W]};

  always @(posedge clk) begin : cur_idx_update
    integer i;
    if (ctx_valid) begin
      for (i = 0; i < 4; i = i + 1) begin
        cur_idx_reg[{ctx_job, i[KIND_W-1:0]}] <= {DIM_W{1'b0}};
        end_idx_reg[{ctx_job, i[KIND_W-1:0]}] <= {DIM_W{1'b0}};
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
    if (walk_end_valid[0]) begin
      end_idx_reg[end0_slot] <= walk_end_idx[0+:DIM_W];
      end_ptr_reg[end0_slot] <= walk_end_ptr[0+:ADDR_W];
    end
    if (walk_end_valid[1]) begin
      end_idx_reg[end1_slot] <= walk_end_idx[DIM_W+:DIM_W];
      end_ptr_reg[end1_slot] <= walk_end_ptr[ADDR_W+:ADDR_W];
    end
  end

  // request arbitration, alternating between the walkers; a request that has been offered
  // keeps the port until it is taken
  reg  grant_last_reg;
  reg  hold_reg;
  reg  hold_walker_reg;

  wire both = walk_rq_valid[0] && walk_rq_valid[1];
  wire pick = hold_reg ? hold_walker_reg : (both ? !grant_last_reg : walk_rq_valid[1]);
  wire accept = rq_valid && rq_ready;

  assign walk_rq_ready = {rq_ready && pick, rq_ready && !pick};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      grant_last_reg <= 1'b0;
      hold_reg       <= 1'b0;
    end else begin
      hold_reg <= rq_valid && !rq_ready;
      if (accept) begin
        grant_last_reg <= pick;
      end
    end
  end

  always @(posedge clk) begin
    hold_walker_reg <= pick;
  end

  // issue report
  wire accept_last = accept && walk_rq_last[pick];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      issued_reg <= 1'b0;
    end else begin
      issued_reg <= accept_last;
    end
  end

  always @(posedge clk) begin
    if (accept_last) begin
      issued_half_reg  <= walk_rq_half[pick];
      issued_kind_reg  <= walk_rq_kind[pick*`BMX_KIND_W+:`BMX_KIND_W];
      issued_count_reg <= walk_rq_count[pick*COUNT_W+:COUNT_W];
    end
  end

  assign rq_valid = walk_rq_valid[pick];
  assign rq_addr = walk_rq_addr[pick*ADDR_W+:ADDR_W];
  assign rq_bytes = walk_rq_bytes[pick*BYTES_W+:BYTES_W];
  assign rq_job = walk_rq_job[pick*JOB_W+:JOB_W];
  assign rq_dest = walk_rq_dest[pick*`BMX_DEST_W+:`BMX_DEST_W];
  assign rq_dest_addr = walk_rq_dest_addr[pick*`BMX_DEST_ADDR_W+:`BMX_DEST_ADDR_W];
  assign rq_pitch = walk_rq_pitch[pick*`BMX_PITCH_W+:`BMX_PITCH_W];
  assign rq_wrap_bank = walk_rq_wrap_bank[pick*`BMX_HALF_BANK_W+:`BMX_HALF_BANK_W];

  assign ld_issued = issued_reg;
  assign ld_issued_half = issued_half_reg;
  assign ld_issued_kind = issued_kind_reg;
  assign ld_issued_count = issued_count_reg;

  assign load_idle = !s1_valid_reg && !s2_valid_reg && (&walk_idle) && !issued_reg;

endmodule

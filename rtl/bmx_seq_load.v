`include "bmx_defs.vh"

module bmx_seq_load (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // job under the walker
    output wire [  `BMX_JOB_W-1:0] walk_job,
    input  wire                    walk_ready,
    output wire                    walk_take,
    input  wire [  `BMX_ROW_W-1:0] walk_m_tail,
    input  wire [  `BMX_ROW_W-1:0] walk_n_tail,
    input  wire [  `BMX_DIM_W-1:0] walk_k,
    input  wire [`BMX_TILES_W-1:0] walk_mt,
    input  wire [`BMX_TILES_W-1:0] walk_nt,
    input  wire [`BMX_BLOCK_W-1:0] walk_bm,
    input  wire [`BMX_BLOCK_W-1:0] walk_bn,
    input  wire [   `BMX_KP_W-1:0] walk_kp,
    input  wire [`BMX_BANK_AW-1:0] walk_a_words,
    input  wire                    walk_mx,
    input  wire                    walk_trans_a,
    input  wire                    walk_trans_b,
    input  wire                    walk_fence,

    // job order
    input wire [ `BMX_JOBS-1:0] poison,
    input wire                  gate_open,
    input wire [`BMX_JOB_W-1:0] gate_job,

    // load commands
    output wire                       ld_valid,
    input  wire                       ld_ready,
    output wire [     `BMX_JOB_W-1:0] ld_job,
    output wire [    `BMX_KIND_W-1:0] ld_kind,
    output wire                       ld_half,
    output wire [`BMX_TILE_IDX_W-1:0] ld_tm0,
    output wire [`BMX_TILE_IDX_W-1:0] ld_tn0,
    output wire [   `BMX_BLOCK_W-1:0] ld_bm,
    output wire [   `BMX_BLOCK_W-1:0] ld_bn,
    output wire [     `BMX_DIM_W-1:0] ld_k0,
    output wire [      `BMX_KP_W-1:0] ld_kv,
    output wire [   `BMX_PITCH_W-1:0] ld_pitch,
    output wire [   `BMX_BANK_AW-1:0] ld_base,
    input  wire                       ld_issued,
    input  wire                       ld_issued_half,
    input  wire [    `BMX_KIND_W-1:0] ld_issued_kind,
    input  wire [   `BMX_ISSUE_W-1:0] ld_issued_count,

    // read completions
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the half bits of the destination address are read
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    /* verilator lint_on UNUSEDSIGNAL */

    // half seen by the compute walker
    input  wire                         view_half,
    input  wire                         view_start,
    output wire [`BMX_HALF_STATE_W-1:0] view_state,
    output wire                         view_loaded,
    output wire [       `BMX_JOB_W-1:0] view_job,
    output wire [  `BMX_TILE_IDX_W-1:0] view_tm0,
    output wire [  `BMX_TILE_IDX_W-1:0] view_tn0,
    output wire [     `BMX_BLOCK_W-1:0] view_bm,
    output wire [     `BMX_BLOCK_W-1:0] view_bn,
    output wire [    `BMX_GROUPS_W-1:0] view_groups,
    output wire [     `BMX_VALID_W-1:0] view_kv_last,
    output wire [     `BMX_PITCH_W-1:0] view_a_pitch,
    output wire [     `BMX_PITCH_W-1:0] view_b_pitch,
    output wire [     `BMX_BANK_AW-1:0] view_b_base,
    output wire                         view_first,
    output wire                         view_last,
    output wire                         view_edge_row,
    output wire                         view_edge_col,
    output wire                         view_job_end,
    output wire [     `BMX_VALID_W-1:0] view_mv_edge,
    output wire [     `BMX_VALID_W-1:0] view_nv_edge,

    // feeders done with a half
    input wire half_free,
    input wire half_free_id
);

  localparam TILES_W = `BMX_TILES_W;
  localparam TILE_IDX_W = `BMX_TILE_IDX_W;
  localparam DIM_W = `BMX_DIM_W;
  localparam BLOCK_W = `BMX_BLOCK_W;
  localparam KP_W = `BMX_KP_W;
  localparam ROW_W = `BMX_ROW_W;
  localparam VALID_W = `BMX_VALID_W;
  localparam GROUPS_W = `BMX_GROUPS_W;
  localparam PITCH_W = `BMX_PITCH_W;
  localparam WORDS_W = `BMX_BANK_AW;
  localparam STATE_W = `BMX_HALF_STATE_W;
  localparam KIND_W = `BMX_KIND_W;
  localparam COUNT_W = `BMX_ISSUE_W;
  localparam KINDS = 1 << KIND_W;
  localparam GROUP_SHIFT = $clog2(`BMX_GROUP);
  localparam PAIR_SHIFT = GROUP_SHIFT + 1;
  localparam PAIRS_W = KP_W - PAIR_SHIFT;
  localparam SPAD_HALF_BIT = `BMX_HALF_BANK_W + `BMX_BANK_AW;
  localparam SCALE_HALF_BIT = `BMX_SCALE_WORD_W;
  localparam [VALID_W-1:0] FULL_TILE = `BMX_ROWS;
  localparam [VALID_W-1:0] FULL_GROUP = `BMX_GROUP;
  localparam [KINDS-1:0] KINDS_MX = {KINDS{1'b1}};
  localparam [KINDS-1:0] KINDS_PLAIN = (1 << `BMX_LD_A) | (1 << `BMX_LD_B);

  // walker position: next panel in loop order
  reg pos_valid_reg;
  reg pos_valid_next;
  reg [`BMX_JOB_W-1:0] pos_job_reg;
  reg [`BMX_JOB_W-1:0] pos_job_next;
  reg [`BMX_TILE_IDX_W-1:0] pos_tm0_reg;
  reg [`BMX_TILE_IDX_W-1:0] pos_tm0_next;
  reg [`BMX_TILE_IDX_W-1:0] pos_tn0_reg;
  reg [`BMX_TILE_IDX_W-1:0] pos_tn0_next;
  reg [`BMX_DIM_W-1:0] pos_k0_reg;
  reg [`BMX_DIM_W-1:0] pos_k0_next;
  reg [TILES_W-1:0] pos_rows_reg;
  reg [TILES_W-1:0] pos_rows_next;
  reg [TILES_W-1:0] pos_cols_reg;
  reg [TILES_W-1:0] pos_cols_next;
  reg [`BMX_DIM_W-1:0] pos_kleft_reg;
  reg [`BMX_DIM_W-1:0] pos_kleft_next;

  // staged panel
  reg stage_valid_reg;
  reg stage_valid_next;
  reg [`BMX_JOB_W-1:0] stage_job_reg;
  reg [`BMX_TILE_IDX_W-1:0] stage_tm0_reg;
  reg [`BMX_TILE_IDX_W-1:0] stage_tn0_reg;
  reg [`BMX_DIM_W-1:0] stage_k0_reg;
  reg [BLOCK_W-1:0] stage_bm_reg;
  reg [BLOCK_W-1:0] stage_bn_reg;
  reg [KP_W-1:0] stage_kv_reg;
  reg stage_first_reg;
  reg stage_last_reg;
  reg stage_edge_row_reg;
  reg stage_edge_col_reg;
  reg stage_job_end_reg;
  reg [VALID_W-1:0] stage_mv_edge_reg;
  reg [VALID_W-1:0] stage_nv_edge_reg;
  reg [WORDS_W-1:0] stage_a_words_reg;
  reg stage_mx_reg;
  reg stage_trans_a_reg;
  reg stage_trans_b_reg;
  reg stage_fence_reg;

  // half table
  reg fill_half_reg;
  reg [STATE_W-1:0] half_state_reg[0:1];
  reg [STATE_W-1:0] half_state_next[0:1];
  reg [`BMX_JOB_W-1:0] half_job_reg[0:1];
  reg [`BMX_TILE_IDX_W-1:0] half_tm0_reg[0:1];
  reg [`BMX_TILE_IDX_W-1:0] half_tn0_reg[0:1];
  reg [BLOCK_W-1:0] half_bm_reg[0:1];
  reg [BLOCK_W-1:0] half_bn_reg[0:1];
  reg [GROUPS_W-1:0] half_groups_reg[0:1];
  reg [VALID_W-1:0] half_kv_last_reg[0:1];
  reg [PITCH_W-1:0] half_a_pitch_reg[0:1];
  reg [PITCH_W-1:0] half_b_pitch_reg[0:1];
  reg [`BMX_BANK_AW-1:0] half_b_base_reg[0:1];
  reg half_first_reg[0:1];
  reg half_last_reg[0:1];
  reg half_edge_row_reg[0:1];
  reg half_edge_col_reg[0:1];
  reg half_job_end_reg[0:1];
  reg [VALID_W-1:0] half_mv_edge_reg[0:1];
  reg [VALID_W-1:0] half_nv_edge_reg[0:1];
  reg [KINDS-1:0] half_kinds_reg[0:1];

  // load accounting, index {half, kind}
  reg [2*KINDS-1:0] issued_reg;
  reg [2*KINDS-1:0] issued_next;
  reg [COUNT_W-1:0] issued_count_reg[0:2*KINDS-1];
  reg [COUNT_W-1:0] rdone_count_reg[0:2*KINDS-1];
  reg [COUNT_W-1:0] rdone_count_next[0:2*KINDS-1];

  // load command register
  reg cmd_valid_reg;
  reg cmd_valid_next;
  reg [`BMX_JOB_W-1:0] cmd_job_reg;
  reg [KIND_W-1:0] cmd_kind_reg;
  reg [KIND_W-1:0] cmd_kind_next;
  reg cmd_half_reg;
  reg [`BMX_TILE_IDX_W-1:0] cmd_tm0_reg;
  reg [`BMX_TILE_IDX_W-1:0] cmd_tn0_reg;
  reg [BLOCK_W-1:0] cmd_bm_reg;
  reg [BLOCK_W-1:0] cmd_bn_reg;
  reg [`BMX_DIM_W-1:0] cmd_k0_reg;
  reg [KP_W-1:0] cmd_kv_reg;
  reg [PITCH_W-1:0] cmd_pitch_reg;
  reg [PITCH_W-1:0] cmd_pitch_next;
  reg [`BMX_BANK_AW-1:0] cmd_base_reg;
  reg [`BMX_BANK_AW-1:0] cmd_base_next;
  reg cmd_mx_reg;

  // position to staged panel; a job just set up is taken at its origin
  wire cur_valid = pos_valid_reg || walk_ready;
  wire [`BMX_TILE_IDX_W-1:0] cur_tm0 = pos_valid_reg ? pos_tm0_reg : {`BMX_TILE_IDX_W{1'b0}};
  wire [`BMX_TILE_IDX_W-1:0] cur_tn0 = pos_valid_reg ? pos_tn0_reg : {`BMX_TILE_IDX_W{1'b0}};
  wire [`BMX_DIM_W-1:0] cur_k0 = pos_valid_reg ? pos_k0_reg : {`BMX_DIM_W{1'b0}};
  wire [TILES_W-1:0] cur_rows = pos_valid_reg ? pos_rows_reg : walk_mt;
  wire [TILES_W-1:0] cur_cols = pos_valid_reg ? pos_cols_reg : walk_nt;
  wire [`BMX_DIM_W-1:0] cur_kleft = pos_valid_reg ? pos_kleft_reg : walk_k;

  wire pos_last_row = (cur_rows <= {{(TILES_W - BLOCK_W) {1'b0}}, walk_bm});
  wire pos_last_col = (cur_cols <= {{(TILES_W - BLOCK_W) {1'b0}}, walk_bn});
  wire pos_last_panel = (cur_kleft <= {{(DIM_W - KP_W) {1'b0}}, walk_kp});
  wire [BLOCK_W-1:0] pos_bm = pos_last_row ? cur_rows[BLOCK_W-1:0] : walk_bm;
  wire [BLOCK_W-1:0] pos_bn = pos_last_col ? cur_cols[BLOCK_W-1:0] : walk_bn;
  wire [KP_W-1:0] pos_kv = pos_last_panel ? cur_kleft[KP_W-1:0] : walk_kp;
  wire [VALID_W-1:0] mv_edge = (walk_m_tail == {ROW_W{1'b0}}) ? FULL_TILE : {1'b0, walk_m_tail};
  wire [VALID_W-1:0] nv_edge = (walk_n_tail == {ROW_W{1'b0}}) ? FULL_TILE : {1'b0, walk_n_tail};

  // start a panel in the half being filled
  wire fence_open = !stage_fence_reg || (gate_open && (gate_job == stage_job_reg));
  wire cmd_last_kind = cmd_mx_reg ? (cmd_kind_reg == `BMX_LD_SCALE_B) : (cmd_kind_reg == `BMX_LD_B);
  wire cmd_fire = cmd_valid_reg && ld_ready;
  wire cmd_free = !cmd_valid_reg || (ld_ready && cmd_last_kind);
  wire start = stage_valid_reg && (half_state_reg[fill_half_reg] == `BMX_HALF_FREE)
               && !poison[stage_job_reg] && fence_open && cmd_free && !flush;
  wire stage_load = cur_valid && (!stage_valid_reg || start);

  // panel placement
  wire [GROUPS_W-1:0] groups = stage_kv_reg[KP_W-1:GROUP_SHIFT] +
      {{(GROUPS_W - 1) {1'b0}}, |stage_kv_reg[GROUP_SHIFT-1:0]};
  wire [PAIRS_W-1:0] pairs = stage_kv_reg[KP_W-1:PAIR_SHIFT] +
      {{(PAIRS_W - 1) {1'b0}}, |stage_kv_reg[PAIR_SHIFT-1:0]};
  wire [PITCH_W-1:0] k_pitch = stage_mx_reg ? {{(PITCH_W - PAIRS_W) {1'b0}}, pairs} :
      {{(PITCH_W - GROUPS_W) {1'b0}}, groups};
  wire [PITCH_W-1:0] a_row_pitch = stage_mx_reg ?
      (stage_bm_reg >> 1) + {{(BLOCK_W - 1) {1'b0}}, stage_bm_reg[0]} : stage_bm_reg;
  wire [PITCH_W-1:0] b_row_pitch = stage_mx_reg ?
      (stage_bn_reg >> 1) + {{(BLOCK_W - 1) {1'b0}}, stage_bn_reg[0]} : stage_bn_reg;
  wire [PITCH_W-1:0] a_pitch = stage_trans_a_reg ? a_row_pitch : k_pitch;
  wire [PITCH_W-1:0] b_pitch = stage_trans_b_reg ? k_pitch : b_row_pitch;
  wire [VALID_W-1:0] kv_last = (stage_kv_reg[GROUP_SHIFT-1:0] == {GROUP_SHIFT{1'b0}}) ? FULL_GROUP :
      {1'b0, stage_kv_reg[GROUP_SHIFT-1:0]};

  // read completions by kind and half
  reg rdone_hit;
  reg [KIND_W-1:0] rdone_kind;
  reg rdone_half;

  always @(*) begin
    rdone_hit  = rdone_valid;
    rdone_kind = `BMX_LD_A;
    rdone_half = rdone_addr[SPAD_HALF_BIT];
    case (rdone_dest)
      `BMX_DEST_SPAD_A: rdone_kind = `BMX_LD_A;
      `BMX_DEST_SPAD_B: rdone_kind = `BMX_LD_B;
      `BMX_DEST_SCALE_A: begin
        rdone_kind = `BMX_LD_SCALE_A;
        rdone_half = rdone_addr[SCALE_HALF_BIT];
      end
      `BMX_DEST_SCALE_B: begin
        rdone_kind = `BMX_LD_SCALE_B;
        rdone_half = rdone_addr[SCALE_HALF_BIT];
      end
      default: rdone_hit = 1'b0;
    endcase
  end

  // loaded when every kind of the panel has its issue count and as many completions
  reg [1:0] half_loaded;

  always @(*) begin : half_loaded_logic
    integer i;
    integer k;
    for (i = 0; i < 2; i = i + 1) begin
      half_loaded[i] = (half_state_reg[i] == `BMX_HALF_LOADING);
      for (k = 0; k < KINDS; k = k + 1) begin
        if (half_kinds_reg[i][k] &&
            (!issued_reg[i*KINDS+k] || (rdone_count_reg[i*KINDS+k] != issued_count_reg[i*KINDS+k]))) begin
          half_loaded[i] = 1'b0;
        end
      end
    end
  end

  // walker
  always @(*) begin
    pos_valid_next = cur_valid;
    pos_job_next   = pos_job_reg;
    pos_tm0_next   = cur_tm0;
    pos_tn0_next   = cur_tn0;
    pos_k0_next    = cur_k0;
    pos_rows_next  = cur_rows;
    pos_cols_next  = cur_cols;
    pos_kleft_next = cur_kleft;

    if (stage_load) begin
      if (!pos_last_panel) begin
        pos_k0_next    = cur_k0 + {{(DIM_W - KP_W) {1'b0}}, walk_kp};
        pos_kleft_next = cur_kleft - {{(DIM_W - KP_W) {1'b0}}, walk_kp};
      end else begin
        pos_k0_next    = {`BMX_DIM_W{1'b0}};
        pos_kleft_next = walk_k;
        if (!pos_last_col) begin
          pos_tn0_next  = cur_tn0 + {{(TILE_IDX_W - BLOCK_W) {1'b0}}, walk_bn};
          pos_cols_next = cur_cols - {{(TILES_W - BLOCK_W) {1'b0}}, walk_bn};
        end else begin
          pos_tn0_next  = {`BMX_TILE_IDX_W{1'b0}};
          pos_cols_next = walk_nt;
          if (!pos_last_row) begin
            pos_tm0_next  = cur_tm0 + {{(TILE_IDX_W - BLOCK_W) {1'b0}}, walk_bm};
            pos_rows_next = cur_rows - {{(TILES_W - BLOCK_W) {1'b0}}, walk_bm};
          end else begin
            pos_valid_next = 1'b0;
            pos_job_next   = pos_job_reg + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pos_valid_reg <= 1'b0;
      pos_job_reg   <= {`BMX_JOB_W{1'b0}};
    end else begin
      pos_valid_reg <= pos_valid_next;
      pos_job_reg   <= pos_job_next;
    end
  end

  always @(posedge clk) begin
    pos_tm0_reg   <= pos_tm0_next;
    pos_tn0_reg   <= pos_tn0_next;
    pos_k0_reg    <= pos_k0_next;
    pos_rows_reg  <= pos_rows_next;
    pos_cols_reg  <= pos_cols_next;
    pos_kleft_reg <= pos_kleft_next;
  end

  // staged panel
  always @(*) begin
    stage_valid_next = stage_valid_reg;
    if (stage_load) begin
      stage_valid_next = 1'b1;
    end else if (start) begin
      stage_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= stage_valid_next;
    end
  end

  always @(posedge clk) begin
    if (stage_load) begin
      stage_job_reg      <= pos_job_reg;
      stage_tm0_reg      <= cur_tm0;
      stage_tn0_reg      <= cur_tn0;
      stage_k0_reg       <= cur_k0;
      stage_bm_reg       <= pos_bm;
      stage_bn_reg       <= pos_bn;
      stage_kv_reg       <= pos_kv;
      stage_first_reg    <= (cur_k0 == {`BMX_DIM_W{1'b0}});
      stage_last_reg     <= pos_last_panel;
      stage_edge_row_reg <= pos_last_row;
      stage_edge_col_reg <= pos_last_col;
      stage_job_end_reg  <= pos_last_row && pos_last_col;
      stage_mv_edge_reg  <= mv_edge;
      stage_nv_edge_reg  <= nv_edge;
      stage_a_words_reg  <= walk_a_words;
      stage_mx_reg       <= walk_mx;
      stage_trans_a_reg  <= walk_trans_a;
      stage_trans_b_reg  <= walk_trans_b;
      stage_fence_reg    <= walk_fence;
    end
  end

  // half states
  always @(*) begin : half_state_logic
    integer i;
    for (i = 0; i < 2; i = i + 1) begin
      half_state_next[i] = half_state_reg[i];
      case (half_state_reg[i])
        `BMX_HALF_FREE: begin
          if (start && (fill_half_reg == i[0])) begin
            half_state_next[i] = `BMX_HALF_LOADING;
          end
        end
        `BMX_HALF_LOADING: begin
          if (half_loaded[i]) begin
            half_state_next[i] = (view_start && (view_half == i[0])) ? `BMX_HALF_COMPUTING : `BMX_HALF_LOADED;
          end
        end
        `BMX_HALF_LOADED: begin
          if (view_start && (view_half == i[0])) begin
            half_state_next[i] = `BMX_HALF_COMPUTING;
          end
        end
        default: begin
          if (half_free && (half_free_id == i[0])) begin
            half_state_next[i] = `BMX_HALF_FREE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_half_reg     <= 1'b0;
      half_state_reg[0] <= `BMX_HALF_FREE;
      half_state_reg[1] <= `BMX_HALF_FREE;
    end else begin
      fill_half_reg     <= fill_half_reg ^ start;
      half_state_reg[0] <= half_state_next[0];
      half_state_reg[1] <= half_state_next[1];
    end
  end

  always @(posedge clk) begin
    if (start) begin
      half_job_reg[fill_half_reg]      <= stage_job_reg;
      half_tm0_reg[fill_half_reg]      <= stage_tm0_reg;
      half_tn0_reg[fill_half_reg]      <= stage_tn0_reg;
      half_bm_reg[fill_half_reg]       <= stage_bm_reg;
      half_bn_reg[fill_half_reg]       <= stage_bn_reg;
      half_groups_reg[fill_half_reg]   <= groups;
      half_kv_last_reg[fill_half_reg]  <= kv_last;
      half_a_pitch_reg[fill_half_reg]  <= a_pitch;
      half_b_pitch_reg[fill_half_reg]  <= b_pitch;
      half_b_base_reg[fill_half_reg]   <= stage_a_words_reg;
      half_first_reg[fill_half_reg]    <= stage_first_reg;
      half_last_reg[fill_half_reg]     <= stage_last_reg;
      half_edge_row_reg[fill_half_reg] <= stage_edge_row_reg;
      half_edge_col_reg[fill_half_reg] <= stage_edge_col_reg;
      half_job_end_reg[fill_half_reg]  <= stage_job_end_reg;
      half_mv_edge_reg[fill_half_reg]  <= stage_mv_edge_reg;
      half_nv_edge_reg[fill_half_reg]  <= stage_nv_edge_reg;
      half_kinds_reg[fill_half_reg]    <= stage_mx_reg ? KINDS_MX : KINDS_PLAIN;
    end
  end

  // load accounting
  always @(*) begin : issued_logic
    integer i;
    issued_next = issued_reg;
    for (i = 0; i < 2 * KINDS; i = i + 1) begin
      rdone_count_next[i] = rdone_count_reg[i];
    end

    if (start) begin
      for (i = 0; i < KINDS; i = i + 1) begin
        issued_next[{fill_half_reg, i[KIND_W-1:0]}]      = 1'b0;
        rdone_count_next[{fill_half_reg, i[KIND_W-1:0]}] = {COUNT_W{1'b0}};
      end
    end
    if (ld_issued) begin
      issued_next[{ld_issued_half, ld_issued_kind}] = 1'b1;
    end
    if (rdone_hit) begin
      rdone_count_next[{rdone_half, rdone_kind}] = rdone_count_reg[{rdone_half, rdone_kind}] + 1'b1;
    end
  end

  always @(posedge clk) begin : issued_update
    integer i;
    if (!rst_n || flush) begin
      issued_reg <= {2 * KINDS{1'b0}};
      for (i = 0; i < 2 * KINDS; i = i + 1) begin
        rdone_count_reg[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      issued_reg <= issued_next;
      for (i = 0; i < 2 * KINDS; i = i + 1) begin
        rdone_count_reg[i] <= rdone_count_next[i];
      end
    end
  end

  always @(posedge clk) begin
    if (ld_issued) begin
      issued_count_reg[{ld_issued_half, ld_issued_kind}] <= ld_issued_count;
    end
  end

  // load commands, A and B, then the two scale kinds for MXFP4
  always @(*) begin
    cmd_valid_next = cmd_valid_reg;
    cmd_kind_next  = cmd_kind_reg;
    cmd_pitch_next = cmd_pitch_reg;
    cmd_base_next  = cmd_base_reg;

    if (start) begin
      cmd_valid_next = 1'b1;
      cmd_kind_next  = `BMX_LD_A;
      cmd_pitch_next = a_pitch;
      cmd_base_next  = {`BMX_BANK_AW{1'b0}};
    end else if (cmd_fire) begin
      if (cmd_last_kind || poison[cmd_job_reg]) begin
        cmd_valid_next = 1'b0;
      end else begin
        cmd_kind_next = cmd_kind_reg + 1'b1;
        if (cmd_kind_reg == `BMX_LD_A) begin
          cmd_pitch_next = half_b_pitch_reg[cmd_half_reg];
          cmd_base_next  = half_b_base_reg[cmd_half_reg];
        end else begin
          cmd_pitch_next = {PITCH_W{1'b0}};
          cmd_base_next  = {`BMX_BANK_AW{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cmd_valid_reg <= 1'b0;
    end else begin
      cmd_valid_reg <= cmd_valid_next;
    end
  end

  always @(posedge clk) begin
    cmd_kind_reg  <= cmd_kind_next;
    cmd_pitch_reg <= cmd_pitch_next;
    cmd_base_reg  <= cmd_base_next;
    if (start) begin
      cmd_job_reg  <= stage_job_reg;
      cmd_half_reg <= fill_half_reg;
      cmd_tm0_reg  <= stage_tm0_reg;
      cmd_tn0_reg  <= stage_tn0_reg;
      cmd_bm_reg   <= stage_bm_reg;
      cmd_bn_reg   <= stage_bn_reg;
      cmd_k0_reg   <= stage_k0_reg;
      cmd_kv_reg   <= stage_kv_reg;
      cmd_mx_reg   <= stage_mx_reg;
    end
  end

  assign walk_job      = pos_job_reg;
  assign walk_take     = !pos_valid_reg && walk_ready;

  assign ld_valid      = cmd_valid_reg;
  assign ld_job        = cmd_job_reg;
  assign ld_kind       = cmd_kind_reg;
  assign ld_half       = cmd_half_reg;
  assign ld_tm0        = cmd_tm0_reg;
  assign ld_tn0        = cmd_tn0_reg;
  assign ld_bm         = cmd_bm_reg;
  assign ld_bn         = cmd_bn_reg;
  assign ld_k0         = cmd_k0_reg;
  assign ld_kv         = cmd_kv_reg;
  assign ld_pitch      = cmd_pitch_reg;
  assign ld_base       = cmd_base_reg;

  assign view_state    = half_state_reg[view_half];
  assign view_loaded   = half_loaded[view_half];
  assign view_job      = half_job_reg[view_half];
  assign view_tm0      = half_tm0_reg[view_half];
  assign view_tn0      = half_tn0_reg[view_half];
  assign view_bm       = half_bm_reg[view_half];
  assign view_bn       = half_bn_reg[view_half];
  assign view_groups   = half_groups_reg[view_half];
  assign view_kv_last  = half_kv_last_reg[view_half];
  assign view_a_pitch  = half_a_pitch_reg[view_half];
  assign view_b_pitch  = half_b_pitch_reg[view_half];
  assign view_b_base   = half_b_base_reg[view_half];
  assign view_first    = half_first_reg[view_half];
  assign view_last     = half_last_reg[view_half];
  assign view_edge_row = half_edge_row_reg[view_half];
  assign view_edge_col = half_edge_col_reg[view_half];
  assign view_job_end  = half_job_end_reg[view_half];
  assign view_mv_edge  = half_mv_edge_reg[view_half];
  assign view_nv_edge  = half_nv_edge_reg[view_half];

endmodule

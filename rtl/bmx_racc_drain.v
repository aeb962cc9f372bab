`include "bmx_defs.vh"

module bmx_racc_drain #(
    parameter ROWS = 32
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 flush,
    input wire [`BMX_JOBS-1:0] poison,
    input wire                 frame_odd,

    // commands
    input  wire                    dr_valid,
    output wire                    dr_ready,
    input  wire [  `BMX_JOB_W-1:0] dr_job,
    input  wire [ `BMX_SLOT_W-1:0] dr_slot0,
    input  wire [`BMX_BLOCK_W-1:0] dr_bn,
    input  wire [`BMX_VALID_W-1:0] dr_mv,
    output wire                    dr_done,

    // row units
    input  wire [      `BMX_SLOTS-1:0] slot_fp,
    input  wire [ ROWS*`BMX_SLOTS-1:0] unit_final,
    output wire [            ROWS-1:0] drain_read,
    output wire [     `BMX_ACC_AW-1:0] drain_addr,
    output wire                        final_clear,
    output wire [      `BMX_SLOTS-1:0] final_clear_mask,
    input  wire [ROWS*`BMX_DATA_W-1:0] unit_rd_data,

    // epilogue
    output wire                   ep_valid,
    input  wire                   ep_ready,
    output wire [ `BMX_JOB_W-1:0] ep_job,
    output wire [ `BMX_ROW_W-1:0] ep_row,
    output wire [`BMX_ACC_AW-1:0] ep_word,
    output wire                   ep_fp,
    output wire [`BMX_DATA_W-1:0] ep_data,
    output wire                   ep_last,
    output wire                   idle
);

  localparam JOB_W = `BMX_JOB_W;
  localparam ACC_AW = `BMX_ACC_AW;
  localparam SLOT_W = `BMX_SLOT_W;
  localparam SLOTS = `BMX_SLOTS;
  localparam DATA_W = `BMX_DATA_W;
  localparam ROW_W = `BMX_ROW_W;
  localparam ROW_SPAN = 1 << ROW_W;
  localparam [ROW_W:0] ROW_LIMIT = ROWS;
  localparam PAIR_W = ROW_W - 1;
  localparam BN_W = `BMX_BLOCK_W;
  localparam MV_W = `BMX_VALID_W;
  localparam WORD_W = `BMX_ACC_AW;
  localparam TILE_WORD_W = 2;
  localparam COUNT_W = BN_W + TILE_WORD_W;
  localparam CMD_W = JOB_W + SLOT_W + BN_W + MV_W;
  localparam OUT_DEPTH = 4;
  localparam OUT_PTR_W = 2;
  localparam OUT_W = JOB_W + ROW_W + WORD_W + 1 + 1 + DATA_W;

  // command queue
  wire             cmd_valid;
  wire             cmd_pop;
  wire [CMD_W-1:0] cmd_data;

  bmx_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(dr_valid),
      .s_ready(dr_ready),
      .s_data ({dr_job, dr_slot0, dr_bn, dr_mv}),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data (cmd_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // fill level not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [   JOB_W-1:0] cmd_job = cmd_data[CMD_W-1-:JOB_W];
  wire [  SLOT_W-1:0] cmd_slot0 = cmd_data[MV_W+BN_W+:SLOT_W];
  wire [    BN_W-1:0] cmd_bn = cmd_data[MV_W+:BN_W];
  wire [    MV_W-1:0] cmd_mv = cmd_data[MV_W-1:0];

  // slots of the command, bn consecutive from slot0, modulo 16
  wire [ 2*SLOTS-1:0] span = {{SLOTS{1'b0}}, ~({SLOTS{1'b1}} << cmd_bn)} << cmd_slot0;
  wire [   SLOTS-1:0] cmd_mask = span[SLOTS-1:0] | span[2*SLOTS-1:SLOTS];

  // active command
  reg                 act_valid_reg;
  reg                 act_settled_reg;
  reg  [   JOB_W-1:0] act_job_reg;
  reg  [  SLOT_W-1:0] act_slot0_reg;
  reg  [ COUNT_W-1:0] act_words_reg;
  reg  [    MV_W-1:0] act_mv_reg;
  reg  [   SLOTS-1:0] act_mask_reg;
  reg  [  PAIR_W-1:0] pair_reg;
  reg  [ COUNT_W-1:0] even_count_reg;
  reg  [ COUNT_W-1:0] odd_count_reg;

  // rows whose unit has written the last value of every slot of the command
  reg  [ROW_SPAN-1:0] row_ready_reg;
  reg  [ROW_SPAN-1:0] row_ready_next;

  always @(*) begin : row_ready_logic
    integer r;
    row_ready_next = {ROW_SPAN{1'b0}};
    for (r = 0; r < ROWS; r = r + 1) begin
      row_ready_next[r] = &(unit_final[SLOTS*r+:SLOTS] | ~act_mask_reg);
    end
  end

  always @(posedge clk) begin
    row_ready_reg <= row_ready_next;
  end

  // reads are chosen one cycle ahead and alternate every cycle: the even row
  // of the pair is read while its unit is in an odd frame phase, the odd row
  // in the other cycles
  wire even_turn = !frame_odd;
  wire [ROW_W-1:0] even_row = {pair_reg, 1'b0};
  wire [ROW_W-1:0] odd_row = {pair_reg, 1'b1};
  wire [ROW_W-1:0] turn_row = even_turn ? even_row : odd_row;
  wire even_present = ({1'b0, even_row} < act_mv_reg) && ({1'b0, even_row} < ROW_LIMIT);
  wire odd_present = ({1'b0, odd_row} < act_mv_reg) && ({1'b0, odd_row} < ROW_LIMIT);
  wire even_left = even_present && (even_count_reg != act_words_reg);
  wire odd_left = odd_present && (odd_count_reg != act_words_reg);
  wire turn_left = even_turn ? even_left : odd_left;
  wire last_pair = ({1'b0, even_row} + 6'd2 >= act_mv_reg) || ({1'b0, even_row} + 6'd2 >= ROW_LIMIT);

  reg [OUT_PTR_W:0] outstanding_reg;
  wire credit = (outstanding_reg < OUT_DEPTH[OUT_PTR_W:0]);
  wire abandon = act_valid_reg && poison[act_job_reg];

  wire issue = act_settled_reg && !abandon && turn_left && row_ready_reg[turn_row] && credit;

  // pair and command progress after this cycle's read
  wire [   COUNT_W-1:0] even_count_next = even_count_reg + {{(COUNT_W - 1) {1'b0}}, issue && even_turn};
  wire [COUNT_W-1:0] odd_count_next = odd_count_reg + {{(COUNT_W - 1) {1'b0}}, issue && !even_turn};
  wire even_done_next = !even_present || (even_count_next == act_words_reg);
  wire odd_done_next = !odd_present || (odd_count_next == act_words_reg);
  wire pair_done = act_settled_reg && even_done_next && odd_done_next;
  wire words_read = pair_done && last_pair;
  wire word_last = issue && words_read;

  // rows at or beyond mv are not read, but their units may still be writing
  // the slots, so the command ends only once every unit has its last value
  wire all_final = &row_ready_reg[ROWS-1:0];
  wire complete = words_read && all_final;
  wire finish = complete || abandon;

  assign cmd_pop = cmd_valid && (!act_valid_reg || finish);

  wire [COUNT_W-1:0] cmd_words = {cmd_bn, {TILE_WORD_W{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      act_valid_reg   <= 1'b0;
      act_settled_reg <= 1'b0;
    end else begin
      act_valid_reg   <= cmd_pop || (act_valid_reg && !finish);
      act_settled_reg <= act_valid_reg && !finish;
    end
  end

  always @(posedge clk) begin
    if (cmd_pop) begin
      act_job_reg    <= cmd_job;
      act_slot0_reg  <= cmd_slot0;
      act_words_reg  <= cmd_words;
      act_mv_reg     <= cmd_mv;
      act_mask_reg   <= cmd_mask;
      pair_reg       <= {PAIR_W{1'b0}};
      even_count_reg <= {COUNT_W{1'b0}};
      odd_count_reg  <= {COUNT_W{1'b0}};
    end else if (pair_done && !last_pair) begin
      pair_reg       <= pair_reg + 1'b1;
      even_count_reg <= {COUNT_W{1'b0}};
      odd_count_reg  <= {COUNT_W{1'b0}};
    end else begin
      even_count_reg <= even_count_next;
      odd_count_reg  <= odd_count_next;
    end
  end

  // done and release of the slots, in the cycle of the last read
  reg             done_reg;
  reg [SLOTS-1:0] done_mask_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= act_valid_reg && finish;
    end
  end

  always @(posedge clk) begin
    if (act_valid_reg && finish) begin
      done_mask_reg <= act_mask_reg;
    end
  end

  assign dr_done          = done_reg;
  assign final_clear      = done_reg;
  assign final_clear_mask = done_mask_reg;

  // macro read
  wire [WORD_W-1:0] turn_word = even_turn ? even_count_reg[WORD_W-1:0] : odd_count_reg[WORD_W-1:0];

  reg  [  ROWS-1:0] drain_read_reg;
  reg  [ACC_AW-1:0] drain_addr_reg;
  wire [  ROWS-1:0] drain_read_next;

  genvar unit;
  generate
    for (unit = 0; unit < ROWS; unit = unit + 1) begin : g_read
      assign drain_read_next[unit] = issue && (turn_row == unit);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drain_read_reg <= {ROWS{1'b0}};
    end else begin
      drain_read_reg <= drain_read_next;
    end
  end

  always @(posedge clk) begin
    drain_addr_reg <= {act_slot0_reg, {TILE_WORD_W{1'b0}}} + turn_word;
  end

  assign drain_read = drain_read_reg;
  assign drain_addr = drain_addr_reg;

  // word tags, through the read and the cycle after it
  reg              req_valid_reg;
  reg [ JOB_W-1:0] req_job_reg;
  reg [ ROW_W-1:0] req_row_reg;
  reg [WORD_W-1:0] req_word_reg;
  reg              req_fp_reg;
  reg              req_last_reg;
  reg [  ROWS-1:0] read_sel_reg;
  reg              read_valid_reg;
  reg [ JOB_W-1:0] read_job_reg;
  reg [ ROW_W-1:0] read_row_reg;
  reg [WORD_W-1:0] read_word_reg;
  reg              read_fp_reg;
  reg              read_last_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      req_valid_reg  <= 1'b0;
      read_valid_reg <= 1'b0;
    end else begin
      req_valid_reg  <= issue;
      read_valid_reg <= req_valid_reg;
    end
  end

  always @(posedge clk) begin
    req_job_reg   <= act_job_reg;
    req_row_reg   <= turn_row;
    req_word_reg  <= turn_word;
    req_fp_reg    <= slot_fp[act_slot0_reg];
    req_last_reg  <= word_last;
    read_sel_reg  <= drain_read_reg;
    read_job_reg  <= req_job_reg;
    read_row_reg  <= req_row_reg;
    read_word_reg <= req_word_reg;
    read_fp_reg   <= req_fp_reg;
    read_last_reg <= req_last_reg;
  end

  // macro data of the unit read in the previous cycle, gathered in two
  // stages to keep the macro outputs off the long mux: eight units into a
  // group register, then one group into the output queue
  localparam GROUP_ROWS = 8;
  localparam GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

  reg [GROUPS*DATA_W-1:0] group_data_reg;
  reg                     gather_valid_reg;
  reg [        JOB_W-1:0] gather_job_reg;
  reg [        ROW_W-1:0] gather_row_reg;
  reg [       WORD_W-1:0] gather_word_reg;
  reg                     gather_fp_reg;
  reg                     gather_last_reg;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg [DATA_W-1:0] group_data;

      always @(*) begin : group_data_logic
        integer sel;
        group_data = {DATA_W{1'b0}};
        for (sel = 0; sel < GROUP_ROWS; sel = sel + 1) begin
          if (group * GROUP_ROWS + sel < ROWS) begin
            group_data = group_data | (unit_rd_data[DATA_W*(group*GROUP_ROWS+sel)+:DATA_W] &
                {DATA_W{read_sel_reg[group*GROUP_ROWS+sel]}});
          end
        end
      end

      always @(posedge clk) begin
        group_data_reg[DATA_W*group+:DATA_W] <= group_data;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gather_valid_reg <= 1'b0;
    end else begin
      gather_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    gather_job_reg  <= read_job_reg;
    gather_row_reg  <= read_row_reg;
    gather_word_reg <= read_word_reg;
    gather_fp_reg   <= read_fp_reg;
    gather_last_reg <= read_last_reg;
  end

  reg [DATA_W-1:0] read_data;

  always @(*) begin : read_data_logic
    integer sel;
    read_data = {DATA_W{1'b0}};
    for (sel = 0; sel < GROUPS; sel = sel + 1) begin
      read_data = read_data | group_data_reg[DATA_W*sel+:DATA_W];
    end
  end

  // output queue, with room reserved for every read in flight. A word that
  // finds the queue empty and the epilogue ready passes in the same cycle, so
  // the group register costs no cycle.
  wire             out_valid;
  wire [OUT_W-1:0] out_data;
  wire             out_pop = out_valid && ep_ready;
  wire [OUT_W-1:0] out_in;
  wire             out_bypass = !out_valid && gather_valid_reg && ep_ready;
  wire             out_push = gather_valid_reg && !out_bypass;

  assign out_in = {
    gather_job_reg, gather_row_reg, gather_word_reg, gather_fp_reg, gather_last_reg, read_data
  };

  bmx_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .PTR_W(OUT_PTR_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(out_push),
      /* verilator lint_off PINCONNECTEMPTY */
      // room is reserved by the outstanding count
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (out_in),
      .m_valid(out_valid),
      .m_ready(ep_ready),
      .m_data (out_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // fill level not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      outstanding_reg <= {(OUT_PTR_W + 1) {1'b0}};
    end else begin
      outstanding_reg <= outstanding_reg + {{OUT_PTR_W{1'b0}}, issue} -
          {{OUT_PTR_W{1'b0}}, out_pop || out_bypass};
    end
  end

  assign ep_valid = out_valid || gather_valid_reg;
  assign {ep_job, ep_row, ep_word, ep_fp, ep_last, ep_data} = out_valid ? out_data : out_in;

  assign idle = !act_valid_reg && !cmd_valid && (outstanding_reg == {(OUT_PTR_W + 1) {1'b0}});

endmodule

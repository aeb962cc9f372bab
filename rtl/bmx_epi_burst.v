`include "bmx_defs.vh"

module bmx_epi_burst (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // rows in segment order, each with its staging space reserved
    input  wire                                      row_push,
    input  wire [                    `BMX_JOB_W-1:0] row_job,
    input  wire [`BMX_ADDR_W-`BMX_BEAT_OFFSET_W-1:0] row_beat,
    input  wire [              `BMX_ROW_BEATS_W-1:0] row_beats,
    input  wire                                      row_last,
    input  wire                                      row_merge,
    input  wire                                      row_share,
    output wire                                      row_room,
    output wire [                 `BMX_STAGE_AW-1:0] row_start,
    output wire [                   `BMX_STAGE_AW:0] free_beats,

    // completed beats, two per cycle at most, on consecutive slots
    input wire                     first_en,
    input wire [`BMX_STAGE_AW-1:0] first_slot,
    input wire [  `BMX_DATA_W-1:0] first_data,
    input wire [  `BMX_STRB_W-1:0] first_strb,
    input wire                     second_en,
    input wire [  `BMX_DATA_W-1:0] second_data,
    input wire [  `BMX_STRB_W-1:0] second_strb,

    output wire                        wq_valid,
    input  wire                        wq_ready,
    output wire [     `BMX_ADDR_W-1:0] wq_addr,
    output wire [`BMX_BURST_LEN_W-1:0] wq_len,
    output wire [      `BMX_JOB_W-1:0] wq_job,
    output wire                        wq_drop,
    output wire                        wd_valid,
    input  wire                        wd_ready,
    output wire [     `BMX_DATA_W-1:0] wd_data,
    output wire [     `BMX_STRB_W-1:0] wd_strb,

    output wire                  st_done,
    output wire [`BMX_JOB_W-1:0] st_done_job,

    output wire burst_idle
);

  localparam JOB_W = `BMX_JOB_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam STRB_W = `BMX_STRB_W;
  localparam BEAT_W = `BMX_ADDR_W - `BMX_BEAT_OFFSET_W;
  localparam SLOT_W = `BMX_STAGE_AW;
  localparam SLOTS = 1 << SLOT_W;
  localparam BANK_AW = SLOT_W - 1;
  localparam BANK_WORDS = 1 << BANK_AW;
  localparam BEATS_W = `BMX_ROW_BEATS_W;
  localparam PAGE_BEAT_W = `BMX_PAGE_W - `BMX_BEAT_OFFSET_W;
  localparam ENTRY_W = DATA_W + STRB_W;
  localparam BYTE_W = 8;
  localparam ROW_W = JOB_W + BEAT_W + BEATS_W + 1 + 1 + 1;
  localparam LEN_W = `BMX_BURST_LEN_W;
  localparam HEAD_W = 1 + BEAT_W + LEN_W + JOB_W + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_PTR_W = 2;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [PAGE_BEAT_W-1:0] PAGE_LAST = {PAGE_BEAT_W{1'b1}};
  localparam [BEATS_W-1:0] ONE_BEAT = 1;
  localparam [SLOT_W:0] TWO_SLOTS = 2;

  // poison through a register for the drop flag, because wq_drop is an
  // output and the poison port would otherwise reach it in the same cycle. A
  // header accepted in the cycle a bit rises is therefore written.
  reg [`BMX_JOBS-1:0] poison_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      poison_reg <= {`BMX_JOBS{1'b0}};
    end else begin
      poison_reg <= poison;
    end
  end

  // staging space, freed as the walker passes each slot
  reg  [SLOT_W:0] alloc_reg;
  reg  [SLOT_W:0] walk_ptr_reg;
  wire [SLOT_W:0] used = alloc_reg - walk_ptr_reg;
  wire [SLOT_W:0] space = SLOTS[SLOT_W:0] - used;

  wire            row_fifo_ready;

  assign row_room   = row_fifo_ready && (space >= {{(SLOT_W + 1 - BEATS_W) {1'b0}}, row_beats});
  assign row_start  = alloc_reg[SLOT_W-1:0];
  assign free_beats = space;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      alloc_reg <= {(SLOT_W + 1) {1'b0}};
    end else if (row_push) begin
      alloc_reg <= alloc_reg + {{(SLOT_W + 1 - BEATS_W) {1'b0}}, row_beats};
    end
  end

  // row queue
  wire             next_valid;
  wire             next_pop;
  wire [ROW_W-1:0] next_data;

  bmx_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(8),
      .PTR_W(3)
  ) u_row_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(row_push),
      .s_ready(row_fifo_ready),
      .s_data ({row_job, row_beat, row_beats, row_last, row_merge, row_share}),
      .m_valid(next_valid),
      .m_ready(next_pop),
      .m_data (next_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [  JOB_W-1:0] next_job;
  wire [ BEAT_W-1:0] next_addr;
  wire [BEATS_W-1:0] next_beats;
  wire               next_last;
  wire               next_merge;
  wire               next_share;

  assign {next_job, next_addr, next_beats, next_last, next_merge, next_share} = next_data;

  // beats present in staging
  reg [SLOTS-1:0] present_reg;

  // walker: each beat leaves for the port as soon as it and every beat before
  // it are staged, and a header follows the last beat of its burst
  reg row_active_reg;
  reg [JOB_W-1:0] row_job_reg;
  reg [BEAT_W-1:0] row_addr_reg;
  reg [BEATS_W-1:0] row_left_reg;
  reg row_last_reg;
  reg open_reg;
  reg [BEAT_W-1:0] open_addr_reg;
  reg [LEN_W-1:0] open_len_reg;
  reg read_pending_reg;
  reg read_bank_reg;
  reg read_pair_reg;
  reg [SLOT_W-1:0] pair_slot_reg;

  wire [OUT_PTR_W:0] out_level;
  wire credit = ({1'b0, out_level} + {{(OUT_PTR_W + 1) {1'b0}}, read_pending_reg}) < OUT_DEPTH;
  wire head_ready;
  wire [SLOT_W-1:0] walk_slot = walk_ptr_reg[SLOT_W-1:0];
  wire row_poisoned = row_active_reg && poison[row_job_reg];

  // a poisoned row hands its open burst back as a drop, then skips its slots
  wire walk_drop = row_poisoned && (!open_reg || head_ready);
  wire row_end = (row_left_reg == ONE_BEAT);
  wire merge_next = !row_last_reg && next_valid && next_merge;

  // a row that starts inside the last beat of the row before takes that beat with it: both
  // slots are read at once and leave as one beat
  wire pair_next = row_end && merge_next && next_share;
  wire walk_take = row_active_reg && !row_poisoned && head_ready && credit &&
      present_reg[walk_slot] && (!pair_next || present_reg[pair_slot_reg]);
  wire walk_pair = walk_take && pair_next;
  wire walk_step = walk_drop || walk_take;
  wire [LEN_W-1:0] take_len = open_reg ? (open_len_reg + 1'b1) : {LEN_W{1'b0}};
  wire [BEAT_W-1:0] take_start = open_reg ? open_addr_reg : row_addr_reg;
  wire take_close = (take_len == LEN_MAX) || (row_addr_reg[PAGE_BEAT_W-1:0] == PAGE_LAST) ||
      (row_end && !merge_next);
  wire row_done = walk_step && row_end;
  wire row_load = next_valid && (!row_active_reg || row_done);

  assign next_pop = row_load;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      row_active_reg   <= 1'b0;
      open_reg         <= 1'b0;
      walk_ptr_reg     <= {(SLOT_W + 1) {1'b0}};
      pair_slot_reg    <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
      read_pending_reg <= 1'b0;
    end else begin
      if (row_load) begin
        row_active_reg <= 1'b1;
      end else if (row_done) begin
        row_active_reg <= 1'b0;
      end
      if (walk_drop) begin
        open_reg <= 1'b0;
      end else if (walk_take) begin
        open_reg <= !take_close;
      end
      if (walk_pair) begin
        walk_ptr_reg  <= walk_ptr_reg + TWO_SLOTS;
        pair_slot_reg <= pair_slot_reg + TWO_SLOTS[SLOT_W-1:0];
      end else if (walk_step) begin
        walk_ptr_reg  <= walk_ptr_reg + 1'b1;
        pair_slot_reg <= pair_slot_reg + 1'b1;
      end
      read_pending_reg <= walk_take;
    end
  end

  always @(posedge clk) begin
    if (walk_pair) begin
      row_job_reg  <= next_job;
      row_addr_reg <= row_addr_reg + 1'b1;
      row_left_reg <= next_beats - 1'b1;
      row_last_reg <= next_last;
    end else if (row_load) begin
      row_job_reg  <= next_job;
      row_addr_reg <= next_addr;
      row_left_reg <= next_beats;
      row_last_reg <= next_last;
    end else if (walk_step) begin
      row_addr_reg <= row_addr_reg + 1'b1;
      row_left_reg <= row_left_reg - 1'b1;
    end
    if (walk_take && !take_close) begin
      open_addr_reg <= take_start;
      open_len_reg  <= take_len;
    end
    if (walk_take) begin
      read_bank_reg <= walk_slot[0];
      read_pair_reg <= walk_pair;
    end
  end

  // burst headers in staging order
  wire drop_push = walk_drop && open_reg;
  wire head_push = drop_push || (walk_take && take_close);
  wire [HEAD_W-1:0] head_in = drop_push ? {1'b1, open_addr_reg, open_len_reg, row_job_reg, 1'b0} :
      {1'b0, take_start, take_len, row_job_reg, row_end && row_last_reg};
  wire head_valid;
  wire head_pop;
  wire [HEAD_W-1:0] head_data;

  bmx_fifo #(
      .WIDTH(HEAD_W),
      .DEPTH(4),
      .PTR_W(2)
  ) u_head_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(head_push),
      .s_ready(head_ready),
      .s_data (head_in),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_data),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed
      .level  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire              head_drop;
  wire [BEAT_W-1:0] head_addr;
  wire [ LEN_W-1:0] head_len;
  wire [ JOB_W-1:0] head_job;
  wire              head_store_last;

  assign {head_drop, head_addr, head_len, head_job, head_store_last} = head_data;

  // the beats of a header are already on their way, so a header of a job
  // poisoned meanwhile is handed over as a drop rather than discarded
  wire head_discard = head_drop || poison_reg[head_job];

  assign head_pop = head_valid && wq_ready;

  reg             done_reg;
  reg [JOB_W-1:0] done_job_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= head_pop && !head_discard && head_store_last;
    end
  end

  always @(posedge clk) begin
    if (head_pop) begin
      done_job_reg <= head_job;
    end
  end

  // presence of each staged beat
  wire [SLOT_W-1:0] second_slot = first_slot + 1'b1;

  always @(posedge clk) begin : present_update
    integer s;
    if (!rst_n || flush) begin
      present_reg <= {SLOTS{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if ((first_en && (first_slot == s[SLOT_W-1:0])) ||
            (second_en && (second_slot == s[SLOT_W-1:0]))) begin
          present_reg[s] <= 1'b1;
        end else if ((walk_step && (walk_slot == s[SLOT_W-1:0])) ||
                     (walk_pair && (pair_slot_reg == s[SLOT_W-1:0]))) begin
          present_reg[s] <= 1'b0;
        end
      end
    end
  end

  // staging banks, even and odd slots
  wire even_from_first = !first_slot[0];
  wire even_en = even_from_first ? first_en : second_en;
  wire odd_en = even_from_first ? second_en : first_en;
  wire [BANK_AW-1:0] even_addr = even_from_first ? first_slot[SLOT_W-1:1] : second_slot[SLOT_W-1:1];
  wire [BANK_AW-1:0] odd_addr = even_from_first ? second_slot[SLOT_W-1:1] : first_slot[SLOT_W-1:1];
  wire [ENTRY_W-1:0] first_entry = {first_strb, first_data};
  wire [ENTRY_W-1:0] second_entry = {second_strb, second_data};
  wire [ENTRY_W-1:0] even_rd_data;
  wire [ENTRY_W-1:0] odd_rd_data;

  bmx_ram_1r1w #(
      .WORDS (BANK_WORDS),
      .WIDTH (ENTRY_W),
      .ADDR_W(BANK_AW)
  ) u_even_ram (
      .clk    (clk),
      .wr_en  (even_en),
      .wr_addr(even_addr),
      .wr_data(even_from_first ? first_entry : second_entry),
      .rd_en  (walk_take && (!walk_slot[0] || pair_next)),
      .rd_addr(walk_slot[0] ? pair_slot_reg[SLOT_W-1:1] : walk_slot[SLOT_W-1:1]),
      .rd_data(even_rd_data)
  );

  bmx_ram_1r1w #(
      .WORDS (BANK_WORDS),
      .WIDTH (ENTRY_W),
      .ADDR_W(BANK_AW)
  ) u_odd_ram (
      .clk    (clk),
      .wr_en  (odd_en),
      .wr_addr(odd_addr),
      .wr_data(even_from_first ? second_entry : first_entry),
      .rd_en  (walk_take && (walk_slot[0] || pair_next)),
      .rd_addr(walk_slot[SLOT_W-1:1]),
      .rd_data(odd_rd_data)
  );

  // beat output queue
  wire [ENTRY_W-1:0] out_data;
  wire [ENTRY_W-1:0] read_first = read_bank_reg ? odd_rd_data : even_rd_data;
  wire [ENTRY_W-1:0] read_second = read_bank_reg ? even_rd_data : odd_rd_data;

  // shared beat, the strobes of the two rows are disjoint
  wire [ STRB_W-1:0] first_bytes = read_first[ENTRY_W-1:DATA_W];
  wire [ STRB_W-1:0] second_bytes = read_pair_reg ? read_second[ENTRY_W-1:DATA_W] : {STRB_W{1'b0}};
  reg  [ DATA_W-1:0] read_data;

  always @(*) begin : read_data_logic
    integer b;
    for (b = 0; b < STRB_W; b = b + 1) begin
      read_data[BYTE_W*b+:BYTE_W] = second_bytes[b] ? read_second[BYTE_W*b+:BYTE_W] :
          read_first[BYTE_W*b+:BYTE_W];
    end
  end

  wire [ENTRY_W-1:0] read_entry = {first_bytes | second_bytes, read_data};

  bmx_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(OUT_DEPTH),
      .PTR_W(OUT_PTR_W)
  ) u_out_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(read_pending_reg),
      /* verilator lint_off PINCONNECTEMPTY */
      // reads are issued against the level, so there is always room
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (read_entry),
      .m_valid(wd_valid),
      .m_ready(wd_ready),
      .m_data (out_data),
      .level  (out_level)
  );

  assign {wd_strb, wd_data} = out_data;

  assign wq_valid = head_valid;
  assign wq_addr = {head_addr, {`BMX_BEAT_OFFSET_W{1'b0}}};
  assign wq_len = head_len;
  assign wq_job = head_job;
  assign wq_drop = head_discard;
  assign st_done = done_reg;
  assign st_done_job = done_job_reg;

  assign burst_idle = !next_valid && !row_active_reg && !open_reg && !head_valid &&
      !read_pending_reg && !wd_valid && (used == {(SLOT_W + 1) {1'b0}});

endmodule

`include "bmx_att_defs.vh"

module bmx_att_walk_table (
    input wire clk,
    input wire rst_n,
    input wire kill,

    // job
    input wire                       start,
    input wire [     `BMX_JOB_W-1:0] job,
    input wire [    `BMX_ADDR_W-1:0] table_addr,
    input wire [`BMX_ATT_BLOCKS_W:0] pages,
    input wire [`BMX_ATT_BLOCKS_W:0] push_from,
    input wire [`BMX_ATT_BLOCKS_W:0] push_pages,

    // entries from the read stream
    // only the low bits of an address name a queue word, and only the error bit of a response
    // matters
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    input wire [      `BMX_JOB_W-1:0] rdone_job,
    input wire [     `BMX_RESP_W-1:0] rdone_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    // table reads
    output wire                        offer_valid,
    input  wire                        offer_take,
    output wire [     `BMX_ADDR_W-1:0] offer_addr,
    output wire [    `BMX_BYTES_W-1:0] offer_bytes,
    output wire [`BMX_DEST_ADDR_W-1:0] offer_dest_addr,

    // page numbers in order
    input  wire                           page_room,
    output wire                           page_reserve,
    output wire                           page_valid,
    output wire [`BMX_ATT_PAGE_NUM_W-1:0] page_num,
    output wire                           page_push,
    output wire [    `BMX_ATT_BLOCKS_W:0] page_index,

    output wire done,
    output wire idle
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam HALF_W = ADDR_W / 2;
  localparam DATA_W = `BMX_DATA_W;
  localparam COUNT_W = `BMX_ATT_BLOCKS_W + 1;
  localparam NUM_W = `BMX_ATT_PAGE_NUM_W;
  localparam LANES = DATA_W / NUM_W;
  localparam LANE_W = $clog2(LANES);
  localparam WORDS = `BMX_ATT_TABLE_ENTRIES / LANES;
  localparam WORD_W = $clog2(WORDS);
  localparam [COUNT_W-1:0] LANE_COUNT = LANES;
  localparam [WORD_W:0] WORDS_FULL = WORDS[WORD_W:0];
  localparam [HALF_W:0] WORD_STEP = `BMX_BEAT_BYTES;

  // job
  reg active_reg;
  reg [`BMX_JOB_W-1:0] job_reg;
  reg [COUNT_W-1:0] push_from_reg;
  reg [COUNT_W-1:0] push_to_reg;

  // requests: entries still to ask for, the next word and the words held
  reg [COUNT_W-1:0] ask_left_reg;
  reg [HALF_W-1:0] ask_low_reg;
  reg [HALF_W-1:0] ask_high_reg;
  reg ask_owed_reg;
  reg [WORD_W-1:0] ask_word_reg;
  reg [WORD_W:0] held_reg;
  reg [WORDS-1:0] filled_reg;

  // entries handed to the page pipeline
  reg [COUNT_W-1:0] take_left_reg;
  reg [COUNT_W-1:0] take_index_reg;
  reg [WORD_W-1:0] take_word_reg;
  reg [LANE_W-1:0] take_lane_reg;

  wire [COUNT_W-1:0] ask_entries = (ask_left_reg < LANE_COUNT) ? ask_left_reg : LANE_COUNT;
  wire ask = offer_take;
  wire take_push = (take_index_reg >= push_from_reg) && (take_index_reg < push_to_reg);
  wire take_last = (take_left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire take = active_reg && (take_left_reg != {COUNT_W{1'b0}}) && filled_reg[take_word_reg] &&
      (page_room || !take_push);
  wire word_free = take && ((take_lane_reg == {LANE_W{1'b1}}) || take_last);

  // entries of a word arrive with the completion of its read, an error leaves the word unfilled
  wire fill = active_reg && rdone_valid && (rdone_dest == `BMX_ATT_DEST_TABLE) &&
      (rdone_job == job_reg) && !rdone_resp[`BMX_RESP_ERROR_BIT];
  wire [WORD_W-1:0] fill_word = rdone_addr[WORD_W-1:0];

  wire [HALF_W:0] ask_low_sum = {1'b0, ask_low_reg} + WORD_STEP;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      active_reg <= 1'b0;
    end else if (start) begin
      active_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      ask_left_reg  <= {COUNT_W{1'b0}};
      take_left_reg <= {COUNT_W{1'b0}};
      held_reg      <= {(WORD_W + 1) {1'b0}};
      filled_reg    <= {WORDS{1'b0}};
    end else if (start) begin
      ask_left_reg  <= pages;
      take_left_reg <= pages;
      held_reg      <= {(WORD_W + 1) {1'b0}};
      filled_reg    <= {WORDS{1'b0}};
    end else begin
      if (ask) begin
        ask_left_reg <= ask_left_reg - ask_entries;
      end
      if (take) begin
        take_left_reg <= take_left_reg - 1'b1;
      end
      held_reg <= held_reg + {{WORD_W{1'b0}}, ask} - {{WORD_W{1'b0}}, word_free};
      if (fill) begin
        filled_reg[fill_word] <= 1'b1;
      end
      if (word_free) begin
        filled_reg[take_word_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      job_reg       <= job;
      push_from_reg <= push_from;
      push_to_reg   <= push_from + push_pages;
      ask_low_reg   <= table_addr[HALF_W-1:0];
      ask_high_reg  <= table_addr[ADDR_W-1:HALF_W];
      ask_owed_reg  <= 1'b0;
    end else if (ask) begin
      ask_low_reg  <= ask_low_sum[HALF_W-1:0];
      ask_high_reg <= ask_high_reg + {{(HALF_W - 1) {1'b0}}, ask_owed_reg};
      ask_owed_reg <= ask_low_sum[HALF_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      ask_word_reg   <= {WORD_W{1'b0}};
      take_index_reg <= {COUNT_W{1'b0}};
      take_word_reg  <= {WORD_W{1'b0}};
      take_lane_reg  <= {LANE_W{1'b0}};
    end else begin
      if (ask) begin
        ask_word_reg <= ask_word_reg + 1'b1;
      end
      if (take) begin
        take_index_reg <= take_index_reg + 1'b1;
        take_lane_reg  <= take_lane_reg + 1'b1;
      end
      if (word_free) begin
        take_word_reg <= take_word_reg + 1'b1;
        take_lane_reg <= {LANE_W{1'b0}};
      end
    end
  end

  // queue of table words
  wire [DATA_W-1:0] word_data;

  bmx_ram_1r1w #(
      .WORDS (WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(WORD_W)
  ) u_queue (
      .clk    (clk),
      .wr_en  (rw_valid && (rw_dest == `BMX_ATT_DEST_TABLE)),
      .wr_addr(rw_addr[WORD_W-1:0]),
      .wr_data(rw_data),
      .rd_en  (take),
      .rd_addr(take_word_reg),
      .rd_data(word_data)
  );

  // lane select one cycle after the read
  reg sel_valid_reg;
  reg [LANE_W-1:0] sel_lane_reg;
  reg sel_push_reg;
  reg [COUNT_W-1:0] sel_index_reg;
  reg page_valid_reg;
  reg [NUM_W-1:0] page_num_reg;
  reg page_push_reg;
  reg [COUNT_W-1:0] page_index_reg;

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      sel_valid_reg  <= 1'b0;
      page_valid_reg <= 1'b0;
    end else begin
      sel_valid_reg  <= take;
      page_valid_reg <= sel_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      sel_lane_reg  <= take_lane_reg;
      sel_push_reg  <= take_push;
      sel_index_reg <= take_index_reg;
    end
    if (sel_valid_reg) begin
      page_num_reg   <= word_data[sel_lane_reg*NUM_W+:NUM_W];
      page_push_reg  <= sel_push_reg;
      page_index_reg <= sel_index_reg;
    end
  end

  assign offer_valid = active_reg && (ask_left_reg != {COUNT_W{1'b0}}) && (held_reg != WORDS_FULL);
  assign offer_addr = {ask_high_reg + {{(HALF_W - 1) {1'b0}}, ask_owed_reg}, ask_low_reg};
  assign offer_bytes = {ask_entries[`BMX_BYTES_W-3:0], 2'b00};
  assign offer_dest_addr = {{(`BMX_DEST_ADDR_W - WORD_W) {1'b0}}, ask_word_reg};

  assign page_reserve = take && take_push;
  assign page_valid = page_valid_reg;
  assign page_num = page_num_reg;
  assign page_push = page_push_reg;
  assign page_index = page_index_reg;

  assign done = (ask_left_reg == {COUNT_W{1'b0}}) && (take_left_reg == {COUNT_W{1'b0}});
  assign idle = !sel_valid_reg && !page_valid_reg;

endmodule

`include "bmx_att_defs.vh"

module bmx_att_walk_addr_formal (
    input wire clk,
    input wire rst_n,

    // job constants
    input wire                         start,
    input wire [                  2:0] row_shift,
    input wire                         coalesce,
    input wire [                  8:0] token_field,
    input wire [`BMX_ATT_BLOCKS_W-1:0] last_block,
    input wire [   `BMX_ATT_BLOCK_W:0] last_rows,
    input wire [   `BMX_ATT_POS_W-1:0] slice_start,
    input wire [ `BMX_ATT_BLOCK_W-1:0] page_block0,
    input wire [ `BMX_ATT_BLOCK_W-1:0] page_block_mask,

    input wire [                9:0] page_field,
    input wire [               22:0] k_field,
    input wire [               22:0] v_field,
    input wire [                3:0] page_word0,
    input wire [                3:0] page_word1,
    input wire [                3:0] page_word2,
    input wire [                3:0] page_word3,
    input wire                       page_reserve,
    input wire                       table_valid,

    input wire offer_take,
    input wire done_go,
    input wire kblk_ready,
    input wire vblk_ready,
    input wire kfree_valid,
    input wire vfree_valid
);

  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam AW = `BMX_ATT_RING_AW;
  localparam POS_W = `BMX_ATT_POS_W;
  localparam FLIGHT = 4;

  wire                        page_room;
  wire                        offer_valid;
  wire [     `BMX_ADDR_W-1:0] offer_addr;
  wire [    `BMX_BYTES_W-1:0] offer_bytes;
  wire [     `BMX_DEST_W-1:0] offer_dest;
  wire [`BMX_DEST_ADDR_W-1:0] offer_dest_addr;
  wire                        kv_open_valid;
  wire                        kv_open_v;
  wire [          SLOT_W-1:0] kv_open_slot;
  wire [  `BMX_ATT_CTX_W-1:0] kv_open_ctx;
  wire [  `BMX_ATT_BLOCK-1:0] kv_open_mask;
  wire                        kblk_valid;
  wire [  `BMX_ATT_CTX_W-1:0] kblk_ctx;
  wire [          SLOT_W-1:0] kblk_slot;
  wire [           POS_W-1:0] kblk_pos0;
  wire                        kblk_last;
  wire                        vblk_valid;
  wire [  `BMX_ATT_CTX_W-1:0] vblk_ctx;
  wire [          SLOT_W-1:0] vblk_slot;
  wire [           POS_W-1:0] vblk_pos0;
  wire                        vblk_last;
  wire                        kv_done;
  wire                        kv_idle;

  // completions in issue order
  reg  [                 2:0] flight_reg;
  reg  [          FLIGHT-1:0] flight_v_reg;
  reg  [              AW-1:0] flight_addr_reg                              [0:FLIGHT-1];
  wire                        done_valid = done_go && (flight_reg != 3'd0);
  wire                        offer_fire = offer_valid && offer_take;

  // block table words in page order through the page unit
  localparam NUM_W = `BMX_ATT_PAGE_NUM_W;
  localparam INDEX_W = `BMX_ATT_BLOCKS_W + 1;

  reg  [          2:0] sent_reg;
  // strides and bases are whole beats, kept narrow so that the products stay small
  wire [`BMX_STRIDE_W-1:0] token_stride = {18'd0, token_field, 5'd0};
  wire [`BMX_STRIDE_W-1:0] page_stride = {17'd0, page_field, 5'd0};
  wire [`BMX_ADDR_W-1:0] k_base = {k_field[22:19], 20'd0, k_field[18:0], 5'd0};
  wire [`BMX_ADDR_W-1:0] v_base = {v_field[22:19], 20'd0, v_field[18:0], 5'd0};
  wire [10:0] skip_rows = page_block0[1:0] * token_field;
  wire [`BMX_ATT_BLOCK_W+`BMX_ATT_P_CODE_W+`BMX_STRIDE_W:0] first_skip = {20'd0, skip_rows, 9'd0};

  wire [          3:0] page_word = (sent_reg == 3'd0) ? page_word0 :
      (sent_reg == 3'd1) ? page_word1 : (sent_reg == 3'd2) ? page_word2 : page_word3;
  wire                 page_out_valid;
  wire                 page_out_push;
  wire [INDEX_W-1:0]   page_out_index;
  wire [`BMX_ADDR_W-1:0] page_k;
  wire [`BMX_ADDR_W-1:0] page_v;
  wire                 page_fail;
  wire                 page_busy;
  wire                 page_valid = page_out_valid && page_out_push && !page_fail;

  bmx_att_walk_page u_page (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill       (1'b0),
      .page_stride(page_stride),
      .k_base     (k_base),
      .v_base     (v_base),
      .limit_base ({(`BMX_ADDR_W + 1) {1'b0}}),
      .in_valid   (table_valid),
      .in_page    ({{(NUM_W - 4) {1'b0}}, page_word}),
      .in_push    (1'b1),
      .in_index   ({{(INDEX_W - 3) {1'b0}}, sent_reg}),
      .out_valid  (page_out_valid),
      .out_push   (page_out_push),
      .out_index  (page_out_index),
      .out_k      (page_k),
      .out_v      (page_v),
      .out_fail   (page_fail),
      .busy       (page_busy)
  );

  bmx_att_walk_kv dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (1'b0),
      .poison         ({`BMX_JOBS{1'b0}}),
      .start          (start),
      .kill           (1'b0),
      .job            ({`BMX_JOB_W{1'b0}}),
      .ctx            ({`BMX_ATT_CTX_W{1'b0}}),
      .row_shift      (row_shift),
      .coalesce       (coalesce),
      .token_stride   (token_stride),
      .last_block     (last_block),
      .last_rows      (last_rows),
      .slice_start    (slice_start),
      .page_block0    (page_block0),
      .page_block_mask(page_block_mask),
      .hold_all       (1'b0),
      .hold_tail      (1'b0),
      .hold_block     ({`BMX_ATT_BLOCKS_W{1'b0}}),
      .page_reserve   (page_reserve),
      .page_room      (page_room),
      .page_valid     (page_valid),
      .page_k         (page_k),
      .page_v         (page_v),
      .first_skip     (first_skip),
      .offer_valid    (offer_valid),
      .offer_take     (offer_take),
      .offer_addr     (offer_addr),
      .offer_bytes    (offer_bytes),
      .offer_dest     (offer_dest),
      .offer_dest_addr(offer_dest_addr),
      .done_valid     (done_valid),
      .done_v         (flight_v_reg[0]),
      .done_addr      (flight_addr_reg[0]),
      .kv_open_valid  (kv_open_valid),
      .kv_open_v      (kv_open_v),
      .kv_open_slot   (kv_open_slot),
      .kv_open_ctx    (kv_open_ctx),
      .kv_open_mask   (kv_open_mask),
      .kblk_valid     (kblk_valid),
      .kblk_ready     (kblk_ready),
      .kblk_ctx       (kblk_ctx),
      .kblk_slot      (kblk_slot),
      .kblk_pos0      (kblk_pos0),
      .kblk_last      (kblk_last),
      .vblk_valid     (vblk_valid),
      .vblk_ready     (vblk_ready),
      .vblk_ctx       (vblk_ctx),
      .vblk_slot      (vblk_slot),
      .vblk_pos0      (vblk_pos0),
      .vblk_last      (vblk_last),
      .kfree_valid    (kfree_valid),
      .vfree_valid    (vfree_valid),
      .kv_done        (kv_done),
      .kv_idle        (kv_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= 3'd0;
    end else begin
      flight_reg <= flight_reg + {2'd0, offer_fire} - {2'd0, done_valid};
      if (done_valid) begin
        for (i = 0; i < FLIGHT - 1; i = i + 1) begin
          flight_v_reg[i]    <= flight_v_reg[i+1];
          flight_addr_reg[i] <= flight_addr_reg[i+1];
        end
      end
      if (offer_fire) begin
        flight_v_reg[flight_reg[1:0]-{1'b0, done_valid}] <= (offer_dest == `BMX_ATT_DEST_V);
        flight_addr_reg[flight_reg[1:0]-{1'b0, done_valid}] <= offer_dest_addr[AW-1:0];
      end
    end
  end

  // one job: its constants from the start pulse on, pages of 16 to 64 positions and up to
  // four blocks
  reg started_reg;
  reg [2:0] shift_reg;
  reg coalesce_reg;
  reg [`BMX_ATT_BLOCKS_W-1:0] last_block_reg;
  reg [`BMX_ATT_BLOCK_W:0] last_rows_reg;
  reg [POS_W-1:0] slice_start_reg;
  reg [`BMX_ATT_BLOCK_W-1:0] page_block0_reg;
  reg [`BMX_ATT_BLOCK_W-1:0] page_block_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
    end else if (start) begin
      started_reg <= 1'b1;
    end
    shift_reg           <= row_shift;
    coalesce_reg        <= coalesce;
    last_block_reg      <= last_block;
    last_rows_reg       <= last_rows;
    slice_start_reg     <= slice_start;
    page_block0_reg     <= page_block0;
    page_block_mask_reg <= page_block_mask;
  end

  // constants of the page side
  reg [8:0] token_field_reg;
  reg [9:0] page_field_reg;
  reg [22:0] k_field_reg;
  reg [22:0] v_field_reg;
  reg [3:0] page_word0_reg;
  reg [3:0] page_word1_reg;
  reg [3:0] page_word2_reg;
  reg [3:0] page_word3_reg;

  always @(posedge clk) begin
    token_field_reg <= token_field;
    page_field_reg  <= page_field;
    k_field_reg     <= k_field;
    v_field_reg     <= v_field;
    page_word0_reg   <= page_word0;
    page_word1_reg   <= page_word1;
    page_word2_reg   <= page_word2;
    page_word3_reg   <= page_word3;
  end

  // blocks opened, fully requested, taken and freed per ring, and pages asked for
  reg [2:0] opened_reg[0:1];
  reg [2:0] read_reg[0:1];
  reg [2:0] taken_reg[0:1];
  reg [3:0] owned_reg[0:1];
  reg [3:0] pages_reg;
  wire head_done;
  wire head_v;

  always @(posedge clk) begin
    if (!rst_n) begin
      opened_reg[0] <= 3'd0;
      opened_reg[1] <= 3'd0;
      read_reg[0]   <= 3'd0;
      read_reg[1]   <= 3'd0;
      taken_reg[0]  <= 3'd0;
      taken_reg[1]  <= 3'd0;
      owned_reg[0]  <= 4'd0;
      owned_reg[1]  <= 4'd0;
      pages_reg     <= 4'd0;
      sent_reg      <= 3'd0;
    end else begin
      if (table_valid) begin
        sent_reg <= sent_reg + 1'b1;
      end
      pages_reg <= pages_reg + {3'd0, page_reserve} - {3'd0, table_valid};
      if (head_done) begin
        read_reg[head_v] <= read_reg[head_v] + 1'b1;
      end
      if (kblk_valid && kblk_ready) begin
        taken_reg[0] <= taken_reg[0] + 1'b1;
      end
      if (vblk_valid && vblk_ready) begin
        taken_reg[1] <= taken_reg[1] + 1'b1;
      end
      if (kv_open_valid) begin
        opened_reg[kv_open_v] <= opened_reg[kv_open_v] + 1'b1;
      end
      owned_reg[0] <= owned_reg[0] + {3'd0, kblk_valid && kblk_ready} - {3'd0, kfree_valid};
      owned_reg[1] <= owned_reg[1] + {3'd0, vblk_valid && vblk_ready} - {3'd0, vfree_valid};
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!start || !started_reg);
      assume (row_shift >= 3'd1 && row_shift <= 3'd4);
      assume (last_block <= 3);
      assume (last_rows != 0 && last_rows <= 16);
      assume (slice_start[3:0] == 4'd0 && slice_start < 20'd256);
      assume (page_block_mask == 4'd0 || page_block_mask == 4'd1 || page_block_mask == 4'd3);
      assume ((page_block0 & ~page_block_mask) == 4'd0);
      assume (page_block0 == (slice_start[7:4] & page_block_mask));
      assume (!kfree_valid || owned_reg[0] != 4'd0);
      assume (!vfree_valid || owned_reg[1] != 4'd0);
      assume (!page_reserve || page_room);
      assume (!table_valid || (pages_reg != 4'd0 && sent_reg < 3'd4));
    end
    if (rst_n && started_reg) begin
      assume (row_shift == shift_reg && coalesce == coalesce_reg && last_block == last_block_reg);
      assume (last_rows == last_rows_reg && slice_start == slice_start_reg);
      assume (page_block0 == page_block0_reg && page_block_mask == page_block_mask_reg);
      assume (token_field == token_field_reg && page_field == page_field_reg);
      assume (k_field == k_field_reg && v_field == v_field_reg);
      assume (page_word0 == page_word0_reg && page_word1 == page_word1_reg);
      assume (page_word2 == page_word2_reg && page_word3 == page_word3_reg);
    end
  end

  // row sizes and the skip to the slice start as the job unit gives them, and the table read
  // only once the job has started
  wire [`BMX_STRIDE_W-1:0] row_bytes = 32'd32 << row_shift;

  always @(*) begin
    if (rst_n) begin
      assume (token_stride >= row_bytes);
      assume (!coalesce || token_stride == row_bytes);
      assume (!page_reserve || started_reg);
    end
  end


  // requests must cover the rows of the oldest opened block not yet requested, in order
  reg [1:0] queued_reg;
  reg [FLIGHT-1:0] block_v_reg;
  reg [AW-1:0] block_next_reg[0:FLIGHT-1];
  reg [8:0] block_left_reg[0:FLIGHT-1];
  reg [AW-1:0] block_base_reg[0:FLIGHT-1];
  reg [POS_W-1:0] block_pos_reg[0:FLIGHT-1];

  wire [AW-1:0] open_base = {{(AW - SLOT_W) {1'b0}}, kv_open_slot} << (row_shift + 3'd4);

  // rows from the mask, which covers positions 0 up to the block's last
  reg [4:0] mask_rows;

  always @(*) begin
    mask_rows = 5'd0;
    for (i = 0; i < 16; i = i + 1) begin
      mask_rows = mask_rows + {4'd0, kv_open_mask[i]};
    end
  end

  wire [8:0] open_beats = {4'd0, mask_rows} << row_shift;
  wire [8:0] offer_beats = {4'd0, offer_bytes[9:5]};
  wire head_here = (queued_reg != 2'd0);
  assign head_done = offer_fire && (offer_beats == block_left_reg[0]);
  assign head_v = block_v_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg <= 2'd0;
    end else begin
      queued_reg <= queued_reg + {1'b0, kv_open_valid} - {1'b0, head_done};
      if (head_done) begin
        for (i = 0; i < FLIGHT - 1; i = i + 1) begin
          block_v_reg[i]    <= block_v_reg[i+1];
          block_next_reg[i] <= block_next_reg[i+1];
          block_left_reg[i] <= block_left_reg[i+1];
          block_base_reg[i] <= block_base_reg[i+1];
          block_pos_reg[i]  <= block_pos_reg[i+1];
        end
      end else if (offer_fire) begin
        block_next_reg[0] <= block_next_reg[0] + {1'b0, offer_beats};
        block_left_reg[0] <= block_left_reg[0] - offer_beats;
      end
      if (kv_open_valid) begin
        block_v_reg[queued_reg-{1'b0, head_done}]    <= kv_open_v;
        block_next_reg[queued_reg-{1'b0, head_done}] <= open_base;
        block_left_reg[queued_reg-{1'b0, head_done}] <= open_beats;
        block_base_reg[queued_reg-{1'b0, head_done}] <= open_base;
        block_pos_reg[queued_reg-{1'b0, head_done}] <= slice_start_reg +
            {{(POS_W - 7) {1'b0}}, opened_reg[kv_open_v], 4'd0};
      end
    end
  end

  // page addresses as they reach the stream, each base + page * page stride
  reg [2:0] arrived_reg;
  reg [`BMX_ADDR_W-1:0] arrived_k_reg[0:3];
  reg [`BMX_ADDR_W-1:0] arrived_v_reg[0:3];
  wire [3:0] arrived_word = (arrived_reg == 3'd0) ? page_word0 : (arrived_reg == 3'd1) ? page_word1 :
      (arrived_reg == 3'd2) ? page_word2 : page_word3;
  wire [13:0] page_part = arrived_word * page_field;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrived_reg <= 3'd0;
    end else if (page_valid) begin
      arrived_reg <= arrived_reg + 1'b1;
      arrived_k_reg[arrived_reg[1:0]] <= page_k;
      arrived_v_reg[arrived_reg[1:0]] <= page_v;
    end
  end

  // memory address of the request: base + page[t / P] * page stride + (t mod P) * token stride
  wire [AW-1:0] row_offset = offer_dest_addr[AW-1:0] - block_base_reg[0];
  wire [POS_W-1:0] position = block_pos_reg[0] + ({{(POS_W - AW) {1'b0}}, row_offset} >> row_shift);
  wire [2:0] page_shift = (page_block_mask == 4'd0) ? 3'd4 : (page_block_mask == 4'd1) ? 3'd5 : 3'd6;
  wire [2:0] page_index = (position >> page_shift) - (slice_start_reg >> page_shift);
  wire [5:0] in_page = position[5:0] & {page_block_mask[1:0], 4'hf};
  wire [`BMX_ADDR_W-1:0] page_addr = (offer_dest == `BMX_ATT_DEST_V) ? arrived_v_reg[page_index[1:0]] :
      arrived_k_reg[page_index[1:0]];
  wire [14:0] row_part = in_page * token_field;
  wire [`BMX_ADDR_W-1:0] want_addr = page_addr + {28'd0, row_part, 5'd0};
  wire [8:0] row_beats = 9'd1 << row_shift;

  // rows each block should hold: 16, or last_rows for the job's last block
  wire open_last = ({1'b0, opened_reg[kv_open_v]} == last_block[3:0]);
  wire [4:0] want_rows = open_last ? last_rows : 5'd16;

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // blocks 0 to last of the slice are opened once in each ring, each with its rows
      a_block_count : assert (!kv_open_valid || {1'b0, opened_reg[kv_open_v]} <= last_block[3:0]);
      a_block_rows : assert (!kv_open_valid || mask_rows == want_rows);
      a_kblk_pos : assert (!kblk_valid || kblk_pos0 == slice_start_reg + {taken_reg[0], 4'd0});
      a_vblk_pos : assert (!vblk_valid || vblk_pos0 == slice_start_reg + {taken_reg[1], 4'd0});
      // each request reads the next rows of the oldest block not yet read, in its ring,
      // and no beat beyond that block's rows
      a_rq_block :
      assert (!offer_valid || (head_here && (offer_dest == `BMX_ATT_DEST_V) == block_v_reg[0]));
      a_rq_next : assert (!offer_valid || offer_dest_addr[AW-1:0] == block_next_reg[0]);
      a_rq_inside :
      assert (!offer_valid || (offer_beats != 9'd0 && offer_beats <= block_left_reg[0]));
      a_rq_size : assert (!offer_valid || offer_beats <= 9'd16);
      // each request starts on a row at its address in memory, and reads whole rows that lie
      // back to back in memory
      a_rq_row : assert (!offer_valid || (row_offset & ({1'b0, row_beats} - 1'b1)) == 10'd0);
      a_page_k : assert (!page_valid || page_k == k_base + {29'd0, page_part, 5'd0});
      a_page_v : assert (!page_valid || page_v == v_base + {29'd0, page_part, 5'd0});
      a_rq_page : assert (!offer_valid || page_index < arrived_reg);
      a_rq_addr : assert (!offer_valid || offer_addr == want_addr);
      a_rq_whole : assert (!offer_valid || coalesce || offer_beats == row_beats);
      // a block is announced only once every beat of it has been requested
      a_kblk_read : assert (!kblk_valid || read_reg[0] > taken_reg[0]);
      a_vblk_read : assert (!vblk_valid || read_reg[1] > taken_reg[1]);
    end
  end

endmodule

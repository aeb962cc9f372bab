`include "bmx_att_defs.vh"

module bmx_att_walk_kv (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire [`BMX_JOBS-1:0] poison,

    // job constants, held from start to the end of the job
    input wire                         start,
    input wire                         kill,
    input wire [       `BMX_JOB_W-1:0] job,
    input wire [   `BMX_ATT_CTX_W-1:0] ctx,
    input wire [                  2:0] row_shift,
    input wire                         coalesce,
    input wire [    `BMX_STRIDE_W-1:0] token_stride,
    input wire [`BMX_ATT_BLOCKS_W-1:0] last_block,
    input wire [   `BMX_ATT_BLOCK_W:0] last_rows,
    input wire [   `BMX_ATT_POS_W-1:0] slice_start,
    input wire [ `BMX_ATT_BLOCK_W-1:0] page_block0,
    input wire [ `BMX_ATT_BLOCK_W-1:0] page_block_mask,

    // append order: every block held, or the blocks from hold_block on
    input wire                         hold_all,
    input wire                         hold_tail,
    input wire [`BMX_ATT_BLOCKS_W-1:0] hold_block,

    // page addresses in page order
    input  wire                   page_reserve,
    output wire                   page_room,
    input  wire                   page_valid,
    input  wire [`BMX_ADDR_W-1:0] page_k,
    input  wire [`BMX_ADDR_W-1:0] page_v,

    // offset of the first position of the slice in its page
    input wire [`BMX_ATT_BLOCK_W+`BMX_ATT_P_CODE_W+`BMX_STRIDE_W:0] first_skip,

    // reads
    output wire                        offer_valid,
    input  wire                        offer_take,
    output wire [     `BMX_ADDR_W-1:0] offer_addr,
    output wire [    `BMX_BYTES_W-1:0] offer_bytes,
    output wire [     `BMX_DEST_W-1:0] offer_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] offer_dest_addr,

    // read completions, already delayed by the commit time
    input wire                        done_valid,
    input wire                        done_v,
    input wire [`BMX_ATT_RING_AW-1:0] done_addr,

    // ring slots
    output wire                       kv_open_valid,
    output wire                       kv_open_v,
    output wire [`BMX_ATT_SLOT_W-1:0] kv_open_slot,
    output wire [ `BMX_ATT_CTX_W-1:0] kv_open_ctx,
    output wire [ `BMX_ATT_BLOCK-1:0] kv_open_mask,
    output wire                       kblk_valid,
    input  wire                       kblk_ready,
    output wire [ `BMX_ATT_CTX_W-1:0] kblk_ctx,
    output wire [`BMX_ATT_SLOT_W-1:0] kblk_slot,
    output wire [ `BMX_ATT_POS_W-1:0] kblk_pos0,
    output wire                       kblk_last,
    output wire                       vblk_valid,
    input  wire                       vblk_ready,
    output wire [ `BMX_ATT_CTX_W-1:0] vblk_ctx,
    output wire [`BMX_ATT_SLOT_W-1:0] vblk_slot,
    output wire [ `BMX_ATT_POS_W-1:0] vblk_pos0,
    output wire                       vblk_last,
    input  wire                       kfree_valid,
    input  wire                       vfree_valid,

    output wire kv_done,
    output wire kv_idle
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam HALF_W = ADDR_W / 2;
  localparam STRIDE_W = `BMX_STRIDE_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam POS_W = `BMX_ATT_POS_W;
  localparam BLOCKS_W = `BMX_ATT_BLOCKS_W;
  localparam COUNT_W = BLOCKS_W + 1;
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam ROWS_W = BLOCK_W + 1;
  localparam SLOTS = `BMX_ATT_SLOTS;
  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam RING_AW = `BMX_ATT_RING_AW;
  localparam BEATS_W = `BMX_ATT_ROW_BEATS_W + BLOCK_W;
  localparam SHIFT_W = 3;
  localparam SKIP_W = BLOCK_W + `BMX_ATT_P_CODE_W + 1 + STRIDE_W;
  localparam REQ_W = `BMX_BURST_LEN_W + 1;
  localparam PAGES = 8;
  localparam PAGE_W = 3;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam [BEATS_W-1:0] BURST = `BMX_MAX_BURST;
  localparam [STRIDE_W-1:0] BURST_BYTES = `BMX_MAX_BURST * `BMX_BEAT_BYTES;
  localparam [ROWS_W-1:0] FULL_ROWS = BLOCK;
  localparam [SHIFT_W-1:0] WIDE_SHIFT = 3'd4;
  localparam [SHIFT_W:0] SLOT_SHIFT = BLOCK_W;
  localparam [PAGE_W:0] PAGES_FULL = PAGES;

  // kind 0 is the K stream and ring, kind 1 the V stream and ring
  reg run_reg;
  reg [SHIFT_W-1:0] ring_shift_reg;
  reg [1:0] lead_reg;

  // streams: next block with its flags, its place in its page, its page and first position.
  // Page indices are kept modulo 16, which is exact because no stream runs more than eight
  // pages ahead of the V stream.
  reg [COUNT_W-1:0] blk_reg[0:1];
  reg [1:0] more_reg;
  reg [1:0] first_reg;
  reg [1:0] last_reg;
  reg [1:0] held_reg;
  reg [BLOCK_W-1:0] in_page_reg[0:1];
  reg [PAGE_W:0] page_idx_reg[0:1];
  reg [POS_W-1:0] pos_reg[0:1];

  // page addresses by page index, freed as the V stream leaves a page
  reg [ADDR_W-1:0] page_k_reg[0:PAGES-1];
  reg [ADDR_W-1:0] page_v_reg[0:PAGES-1];
  reg [PAGE_W:0] written_reg;
  reg [PAGE_W:0] reserved_reg;

  // opened element waiting for the emitter, and the element being emitted
  reg prep_valid_reg;
  reg prep_v_reg;
  reg [SLOT_W-1:0] prep_slot_reg;
  reg [BEATS_W-1:0] prep_beats_reg;
  reg prep_load_reg;
  reg [PAGE_W-1:0] prep_entry_reg;
  reg cur_valid_reg;
  reg cur_v_reg;
  reg [RING_AW-1:0] cur_dest_reg;
  reg [BEATS_W-1:0] cur_left_reg;

  reg open_valid_reg;
  reg open_v_reg;
  reg [SLOT_W-1:0] open_slot_reg;
  reg [CTX_W-1:0] open_ctx_reg;
  reg [BLOCK-1:0] open_mask_reg;

  // per ring results
  wire [SLOT_W:0] used[0:1];
  wire [SLOT_W-1:0] alloc[0:1];
  wire [1:0] pending;

  // next element: K leads V by one block, and by two only until V catches up
  wire sel_v = (lead_reg == 2'd2) || !more_reg[0];
  wire sel_more = more_reg[sel_v];

  wire [COUNT_W-1:0] sel_blk = blk_reg[sel_v];
  wire [COUNT_W-1:0] sel_blk_next = sel_blk + 1'b1;
  wire sel_first = first_reg[sel_v];
  wire sel_new_page = sel_first || (in_page_reg[sel_v] == {BLOCK_W{1'b0}});
  wire [PAGE_W:0] sel_page = sel_first ? {(PAGE_W + 1) {1'b0}} :
      page_idx_reg[sel_v] + {{PAGE_W{1'b0}}, sel_new_page};
  wire sel_page_ready = (sel_page != written_reg);
  wire sel_last = last_reg[sel_v];
  wire [ROWS_W-1:0] sel_rows = sel_last ? last_rows : FULL_ROWS;
  wire [BEATS_W-1:0] sel_beats = {{(BEATS_W - ROWS_W) {1'b0}}, sel_rows} << row_shift;
  /* verilator lint_off UNUSEDSIGNAL */  // a block is at most 16 bursts
  wire [BEATS_W-1:0] sel_bursts = (sel_beats + BURST - 1'b1) >> BLOCK_W;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROWS_W-1:0] sel_expect = coalesce ? sel_bursts[ROWS_W-1:0] : sel_rows;
  wire [BLOCK-1:0] sel_mask = ~({BLOCK{1'b1}} << sel_rows);
  wire sel_held = hold_all || (hold_tail && held_reg[sel_v]);

  wire [SLOT_W:0] slots = (ring_shift_reg == WIDE_SHIFT) ? 4'd4 : 4'd8;
  wire ring_match = (ring_shift_reg == row_shift);
  wire ring_room = (used[sel_v] != slots);
  wire rings_empty = (used[0] == {(SLOT_W + 1) {1'b0}}) && (used[1] == {(SLOT_W + 1) {1'b0}});
  wire ring_reset = run_reg && !ring_match && rings_empty;

  // emitter
  wire [BEATS_W-1:0] chunk = coalesce ? BURST : ({{(BEATS_W - 1) {1'b0}}, 1'b1} << row_shift);
  wire cur_last = (cur_left_reg <= chunk);
  wire cur_step = cur_valid_reg && offer_take;
  wire cur_finish = cur_step && cur_last;
  wire prep_move = prep_valid_reg && (!cur_valid_reg || cur_finish);
  wire prep_free = !prep_valid_reg || prep_move;
  wire open = run_reg && sel_more && !sel_held && ring_match && ring_room && sel_page_ready &&
      prep_free;
  wire page_free = open && sel_v && sel_new_page && !sel_first;

  wire [STRIDE_W-1:0] step_bytes = coalesce ? BURST_BYTES : token_stride;
  wire [RING_AW-1:0] prep_dest = {{(RING_AW - SLOT_W) {1'b0}}, prep_slot_reg} <<
      ({1'b0, row_shift} + SLOT_SHIFT);

  // job and ring configuration
  always @(posedge clk) begin
    if (!rst_n || flush || kill) begin
      run_reg <= 1'b0;
    end else if (start) begin
      run_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ring_shift_reg <= {SHIFT_W{1'b0}};
    end else if (ring_reset) begin
      ring_shift_reg <= row_shift;
    end
  end

  // stream counters
  always @(posedge clk) begin : stream_update
    integer kind;
    if (!rst_n || flush) begin
      lead_reg  <= 2'd0;
      more_reg  <= 2'b00;
      first_reg <= 2'b00;
      last_reg  <= 2'b00;
      held_reg  <= 2'b00;
      for (kind = 0; kind < 2; kind = kind + 1) begin
        blk_reg[kind]      <= {COUNT_W{1'b0}};
        in_page_reg[kind]  <= {BLOCK_W{1'b0}};
        page_idx_reg[kind] <= {(PAGE_W + 1) {1'b0}};
        pos_reg[kind]      <= {POS_W{1'b0}};
      end
    end else if (start) begin
      lead_reg  <= 2'd0;
      more_reg  <= 2'b11;
      first_reg <= 2'b11;
      last_reg  <= {2{last_block == {BLOCKS_W{1'b0}}}};
      held_reg  <= {2{hold_block == {BLOCKS_W{1'b0}}}};
      for (kind = 0; kind < 2; kind = kind + 1) begin
        blk_reg[kind]      <= {COUNT_W{1'b0}};
        in_page_reg[kind]  <= page_block0;
        page_idx_reg[kind] <= {(PAGE_W + 1) {1'b0}};
        pos_reg[kind]      <= slice_start;
      end
    end else if (open) begin
      lead_reg            <= sel_v ? lead_reg - 1'b1 : lead_reg + 1'b1;
      more_reg[sel_v]     <= !sel_last;
      first_reg[sel_v]    <= 1'b0;
      last_reg[sel_v]     <= (sel_blk_next == {1'b0, last_block});
      held_reg[sel_v]     <= held_reg[sel_v] || (sel_blk_next == {1'b0, hold_block});
      blk_reg[sel_v]      <= sel_blk_next;
      in_page_reg[sel_v]  <= (in_page_reg[sel_v] + 1'b1) & page_block_mask;
      page_idx_reg[sel_v] <= sel_page;
      pos_reg[sel_v]      <= pos_reg[sel_v] + {{(POS_W - ROWS_W) {1'b0}}, FULL_ROWS};
    end
  end

  // row pointers, loaded at the first block of a page and stepped by each read
  wire [ADDR_W-1:0] entry_addr = prep_v_reg ? page_v_reg[prep_entry_reg] :
      page_k_reg[prep_entry_reg];
  wire [HALF_W-1:0] step_high = {{(ADDR_W - STRIDE_W) {1'b0}}, step_bytes[STRIDE_W-1:HALF_W]};
  wire [ADDR_W-1:0] row_addr[0:1];

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_stream
      reg [HALF_W-1:0] low_reg;
      reg [HALF_W-1:0] high_reg;
      reg owed_reg;

      wire [HALF_W:0] low_sum = {1'b0, low_reg} + {1'b0, step_bytes[HALF_W-1:0]};
      wire load = prep_move && prep_load_reg && (prep_v_reg == s);
      wire step = cur_step && (cur_v_reg == s);

      always @(posedge clk) begin
        if (load) begin
          low_reg  <= entry_addr[HALF_W-1:0];
          high_reg <= entry_addr[ADDR_W-1:HALF_W];
          owed_reg <= 1'b0;
        end else if (step) begin
          low_reg  <= low_sum[HALF_W-1:0];
          high_reg <= high_reg + step_high + {{(HALF_W - 1) {1'b0}}, owed_reg};
          owed_reg <= low_sum[HALF_W];
        end
      end

      assign row_addr[s] = {high_reg + {{(HALF_W - 1) {1'b0}}, owed_reg}, low_reg};
    end
  endgenerate

  // page addresses, the first page of the job moved on by the skip to the slice start, the
  // high half added in the cycle after the low half
  reg arrived_reg;
  reg write_reg;
  reg [HALF_W:0] write_k_low_reg;
  reg [HALF_W:0] write_v_low_reg;
  reg [HALF_W-1:0] write_k_high_reg;
  reg [HALF_W-1:0] write_v_high_reg;
  reg [HALF_W-1:0] write_skip_reg;

  wire [HALF_W-1:0] skip_low = arrived_reg ? {HALF_W{1'b0}} : first_skip[HALF_W-1:0];
  wire [HALF_W-1:0] skip_high = arrived_reg ? {HALF_W{1'b0}} :
      {{(ADDR_W - SKIP_W) {1'b0}}, first_skip[SKIP_W-1:HALF_W]};

  always @(posedge clk) begin
    if (!rst_n || flush || kill || start) begin
      arrived_reg <= 1'b0;
      write_reg   <= 1'b0;
    end else begin
      write_reg <= page_valid;
      if (page_valid) begin
        arrived_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (page_valid) begin
      write_k_low_reg  <= {1'b0, page_k[HALF_W-1:0]} + {1'b0, skip_low};
      write_v_low_reg  <= {1'b0, page_v[HALF_W-1:0]} + {1'b0, skip_low};
      write_k_high_reg <= page_k[ADDR_W-1:HALF_W];
      write_v_high_reg <= page_v[ADDR_W-1:HALF_W];
      write_skip_reg   <= skip_high;
    end
    if (write_reg) begin
      page_k_reg[written_reg[PAGE_W-1:0]] <= {
        write_k_high_reg + write_skip_reg + {{(HALF_W - 1) {1'b0}}, write_k_low_reg[HALF_W]},
        write_k_low_reg[HALF_W-1:0]
      };
      page_v_reg[written_reg[PAGE_W-1:0]] <= {
        write_v_high_reg + write_skip_reg + {{(HALF_W - 1) {1'b0}}, write_v_low_reg[HALF_W]},
        write_v_low_reg[HALF_W-1:0]
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || kill || start) begin
      written_reg  <= {(PAGE_W + 1) {1'b0}};
      reserved_reg <= {(PAGE_W + 1) {1'b0}};
    end else begin
      if (write_reg) begin
        written_reg <= written_reg + 1'b1;
      end
      reserved_reg <= reserved_reg + {{PAGE_W{1'b0}}, page_reserve} - {{PAGE_W{1'b0}}, page_free};
    end
  end

  // element registers
  always @(posedge clk) begin
    if (!rst_n || flush || kill) begin
      prep_valid_reg <= 1'b0;
      cur_valid_reg  <= 1'b0;
    end else begin
      if (prep_free) begin
        prep_valid_reg <= open;
      end
      if (prep_move) begin
        cur_valid_reg <= 1'b1;
      end else if (cur_finish) begin
        cur_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (open) begin
      prep_v_reg     <= sel_v;
      prep_slot_reg  <= alloc[sel_v];
      prep_beats_reg <= sel_beats;
      prep_load_reg  <= sel_new_page;
      prep_entry_reg <= sel_page[PAGE_W-1:0];
    end
    if (prep_move) begin
      cur_v_reg    <= prep_v_reg;
      cur_dest_reg <= prep_dest;
      cur_left_reg <= prep_beats_reg;
    end else if (cur_step) begin
      cur_dest_reg <= cur_dest_reg + {{(RING_AW - BEATS_W) {1'b0}}, chunk};
      cur_left_reg <= cur_left_reg - chunk;
    end
  end

  // slot open pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid_reg <= 1'b0;
    end else begin
      open_valid_reg <= open;
    end
  end

  always @(posedge clk) begin
    if (open) begin
      open_v_reg    <= sel_v;
      open_slot_reg <= alloc[sel_v];
      open_ctx_reg  <= ctx;
      open_mask_reg <= sel_mask;
    end
  end

  // completion slot under the ring's slot size
  /* verilator lint_off UNUSEDSIGNAL */  // the ring holds at most 8 slots
  wire [RING_AW-1:0] done_index = done_addr >> ({1'b0, ring_shift_reg} + SLOT_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] done_slot = done_index[SLOT_W-1:0];

  // rings
  wire [1:0] blk_valid;
  wire [1:0] blk_ready = {vblk_ready, kblk_ready};
  wire [1:0] free = {vfree_valid, kfree_valid};
  wire [CTX_W-1:0] blk_ctx[0:1];
  wire [SLOT_W-1:0] blk_slot[0:1];
  wire [POS_W-1:0] blk_pos0[0:1];
  wire [1:0] blk_last;

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_ring
      reg [SLOT_W-1:0] alloc_reg;
      reg [SLOT_W-1:0] head_reg;
      reg [SLOT_W-1:0] ann_reg;
      reg [SLOT_W:0] used_reg;
      reg [SLOT_W:0] opened_reg;
      reg [CTX_W-1:0] slot_ctx_reg[0:SLOTS-1];
      reg [POS_W-1:0] slot_pos0_reg[0:SLOTS-1];
      reg [SLOTS-1:0] slot_last_reg;
      reg [JOB_W-1:0] slot_job_reg[0:SLOTS-1];
      reg [ROWS_W-1:0] slot_expect_reg[0:SLOTS-1];
      reg [ROWS_W-1:0] slot_done_reg[0:SLOTS-1];
      reg [SLOTS-1:0] slot_complete_reg;
      reg out_valid_reg;
      reg [CTX_W-1:0] out_ctx_reg;
      reg [SLOT_W-1:0] out_slot_reg;
      reg [POS_W-1:0] out_pos0_reg;
      reg out_last_reg;
      reg [JOB_W-1:0] out_job_reg;

      wire [SLOT_W-1:0] wrap = slots[SLOT_W-1:0] - 1'b1;
      wire opening = open && (sel_v == r);
      wire counting = done_valid && (done_v == r);
      wire [ROWS_W-1:0] count_next = slot_done_reg[done_slot] + 1'b1;
      wire out_poisoned = poison[out_job_reg];
      wire out_free = !out_valid_reg || blk_ready[r] || out_poisoned;
      wire head_poisoned = poison[slot_job_reg[ann_reg]];
      wire ann_ready = (opened_reg != {(SLOT_W + 1) {1'b0}}) && slot_complete_reg[ann_reg] &&
          !head_poisoned;
      wire announce = out_free && ann_ready;

      // pointers and counts
      always @(posedge clk) begin
        if (!rst_n || flush || ring_reset) begin
          alloc_reg  <= {SLOT_W{1'b0}};
          head_reg   <= {SLOT_W{1'b0}};
          ann_reg    <= {SLOT_W{1'b0}};
          used_reg   <= {(SLOT_W + 1) {1'b0}};
          opened_reg <= {(SLOT_W + 1) {1'b0}};
        end else begin
          if (opening) begin
            alloc_reg <= (alloc_reg + 1'b1) & wrap;
          end
          if (free[r]) begin
            head_reg <= (head_reg + 1'b1) & wrap;
          end
          if (announce) begin
            ann_reg <= (ann_reg + 1'b1) & wrap;
          end
          used_reg   <= used_reg + {{SLOT_W{1'b0}}, opening} - {{SLOT_W{1'b0}}, free[r]};
          opened_reg <= opened_reg + {{SLOT_W{1'b0}}, opening} - {{SLOT_W{1'b0}}, announce};
        end
      end

      // block of each slot and its read completions
      always @(posedge clk) begin
        if (opening) begin
          slot_ctx_reg[alloc_reg]    <= ctx;
          slot_pos0_reg[alloc_reg]   <= pos_reg[r];
          slot_last_reg[alloc_reg]   <= sel_last;
          slot_job_reg[alloc_reg]    <= job;
          slot_expect_reg[alloc_reg] <= sel_expect;
        end
      end

      always @(posedge clk) begin
        if (opening) begin
          slot_done_reg[alloc_reg]     <= {ROWS_W{1'b0}};
          slot_complete_reg[alloc_reg] <= 1'b0;
        end
        if (counting) begin
          slot_done_reg[done_slot]     <= count_next;
          slot_complete_reg[done_slot] <= (count_next == slot_expect_reg[done_slot]);
        end
      end

      // announcement in slot order
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          out_valid_reg <= 1'b0;
        end else if (out_free) begin
          out_valid_reg <= ann_ready;
        end
      end

      always @(posedge clk) begin
        if (announce) begin
          out_ctx_reg  <= slot_ctx_reg[ann_reg];
          out_slot_reg <= ann_reg;
          out_pos0_reg <= slot_pos0_reg[ann_reg];
          out_last_reg <= slot_last_reg[ann_reg];
          out_job_reg  <= slot_job_reg[ann_reg];
        end
      end

      assign used[r] = used_reg;
      assign alloc[r] = alloc_reg;
      assign blk_valid[r] = out_valid_reg && !out_poisoned;
      assign blk_ctx[r] = out_ctx_reg;
      assign blk_slot[r] = out_slot_reg;
      assign blk_pos0[r] = out_pos0_reg;
      assign blk_last[r] = out_last_reg;
      assign pending[r] = (out_valid_reg && !out_poisoned) ||
          ((opened_reg != {(SLOT_W + 1) {1'b0}}) && !head_poisoned);
    end
  endgenerate

  assign page_room   = (reserved_reg != PAGES_FULL);

  assign offer_valid = cur_valid_reg;
  assign offer_addr  = row_addr[cur_v_reg];
  /* verilator lint_off UNUSEDSIGNAL */  // a request is at most one burst
  wire [BEATS_W-1:0] offer_beats = cur_last ? cur_left_reg : chunk;
  /* verilator lint_on UNUSEDSIGNAL */

  assign offer_bytes = {
    {(`BMX_BYTES_W - REQ_W - OFFSET_W) {1'b0}}, offer_beats[REQ_W-1:0], {OFFSET_W{1'b0}}
  };
  assign offer_dest = cur_v_reg ? `BMX_ATT_DEST_V : `BMX_ATT_DEST_K;
  assign offer_dest_addr = {{(`BMX_DEST_ADDR_W - RING_AW) {1'b0}}, cur_dest_reg};

  assign kv_open_valid = open_valid_reg;
  assign kv_open_v = open_v_reg;
  assign kv_open_slot = open_slot_reg;
  assign kv_open_ctx = open_ctx_reg;
  assign kv_open_mask = open_mask_reg;

  assign kblk_valid = blk_valid[0];
  assign kblk_ctx = blk_ctx[0];
  assign kblk_slot = blk_slot[0];
  assign kblk_pos0 = blk_pos0[0];
  assign kblk_last = blk_last[0];
  assign vblk_valid = blk_valid[1];
  assign vblk_ctx = blk_ctx[1];
  assign vblk_slot = blk_slot[1];
  assign vblk_pos0 = blk_pos0[1];
  assign vblk_last = blk_last[1];

  assign kv_done = run_reg && !(|more_reg) && !prep_valid_reg && !cur_valid_reg;
  assign kv_idle = !prep_valid_reg && !cur_valid_reg && !open_valid_reg && !(|pending);

endmodule

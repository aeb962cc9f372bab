`include "bmx_att_defs.vh"

module bmx_att_walk_checker (
    input logic clk,
    input logic rst_n,

    input logic                        ctx_valid,
    input logic [  `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input logic                        flush,
    input logic [       `BMX_JOBS-1:0] write_open,
    input logic                        walk_valid,
    input logic                        walk_ready,
    input logic [  `BMX_ATT_CTX_W-1:0] walk_ctx,
    input logic                        rq_valid,
    input logic                        rq_ready,
    input logic [     `BMX_ADDR_W-1:0] rq_addr,
    input logic [    `BMX_BYTES_W-1:0] rq_bytes,
    input logic [      `BMX_JOB_W-1:0] rq_job,
    input logic [     `BMX_DEST_W-1:0] rq_dest,
    input logic [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    input logic                        rdone_valid,
    input logic [     `BMX_DEST_W-1:0] rdone_dest,
    /* verilator lint_off UNUSEDSIGNAL */  // a ring address fits in 10 bits
    input logic [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        kv_open_valid,
    input logic                        kv_open_v,
    input logic [ `BMX_ATT_SLOT_W-1:0] kv_open_slot,
    input logic [  `BMX_ATT_BLOCK-1:0] kv_open_mask,
    input logic                        kblk_valid,
    input logic                        kblk_ready,
    input logic [  `BMX_ATT_CTX_W-1:0] kblk_ctx,
    input logic [ `BMX_ATT_SLOT_W-1:0] kblk_slot,
    input logic [  `BMX_ATT_POS_W-1:0] kblk_pos0,
    input logic                        kblk_last,
    input logic                        vblk_valid,
    input logic                        vblk_ready,
    input logic [  `BMX_ATT_CTX_W-1:0] vblk_ctx,
    input logic [ `BMX_ATT_SLOT_W-1:0] vblk_slot,
    input logic [  `BMX_ATT_POS_W-1:0] vblk_pos0,
    input logic                        vblk_last,
    input logic                        kfree_valid,
    input logic                        vfree_valid,
    input logic                        qload_valid,
    input logic                        apd_valid,
    input logic                        apd_ready,
    input logic [     `BMX_ADDR_W-1:0] apd_addr,
    input logic                        apbuf_free_valid,
    input logic                        perr_valid,
    input logic [      `BMX_JOB_W-1:0] perr_job,
    input logic                        walk_idle,

    // walker state
    input logic [ `BMX_JOBS-1:0] poison_reg,
    input logic [`BMX_JOB_W-1:0] job_tag,
    input logic                  active_reg,
    input logic                  started_reg,
    input logic                  drop,
    input logic                  perr_fire,
    input logic [ `BMX_JOBS-1:0] append_open_reg,
    input logic                  hold_all
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  localparam int COMMIT = `BMX_ATT_KV_COMMIT;
  localparam int RING_BEATS = `BMX_ATT_RING_BEATS;

  logic rq_fire;
  logic kblk_fire;
  logic vblk_fire;

  assign rq_fire   = rq_valid && rq_ready;
  assign kblk_fire = kblk_valid && kblk_ready;
  assign vblk_fire = vblk_valid && vblk_ready;

  // no unknown valid or ready after reset
  a_known :
  assert property (!$isunknown(
      {rq_valid, kv_open_valid, kblk_valid, vblk_valid, qload_valid, apd_valid, perr_valid}
  ) && !$isunknown(
      {walk_ready, walk_idle}
  ));

  // handshakes: valid held with its data until ready, unless its job is poisoned meanwhile
  a_rq_held :
  assert property (rq_valid && !rq_ready |=> (rq_valid || poison_reg[$past(rq_job)]));
  a_rq_stable :
  assert property (rq_valid && !rq_ready ##1 rq_valid |-> $stable(
      {rq_addr, rq_bytes, rq_job, rq_dest, rq_dest_addr}
  ));
  a_kblk_held :
  assert property (kblk_valid && !kblk_ready |=> kblk_valid ||
                   poison_reg[u_kv.g_ring[0].out_job_reg]);
  a_kblk_stable :
  assert property (kblk_valid && !kblk_ready ##1 kblk_valid |-> $stable(
      {kblk_ctx, kblk_slot, kblk_pos0, kblk_last}
  ));
  a_vblk_held :
  assert property (vblk_valid && !vblk_ready |=> vblk_valid ||
                   poison_reg[u_kv.g_ring[1].out_job_reg]);
  a_vblk_stable :
  assert property (vblk_valid && !vblk_ready ##1 vblk_valid |-> $stable(
      {vblk_ctx, vblk_slot, vblk_pos0, vblk_last}
  ));
  a_apd_held :
  assert property (apd_valid && !apd_ready |=> apd_valid ||
                   poison_reg[u_append.fifo_head[`BMX_ADDR_W+:`BMX_JOB_W]]);
  a_apd_stable :
  assert property (apd_valid && !apd_ready ##1 apd_valid |-> $stable(apd_addr));
  a_walk_ready_held :
  assert property (walk_ready && !walk_valid |=> walk_ready);

  // the job fields are read after the context is written
  a_ctx_before_load :
  assert property (u_job.load |-> !(ctx_valid && (ctx_ctx == u_job.job_ctx_reg)));

  // requests: sizes, places and the write gate
  a_rq_size :
  assert property (rq_valid |-> (rq_bytes != 0) && (rq_bytes <= 13'd512));
  a_rq_kv_aligned :
  assert property (rq_valid && ((rq_dest == `BMX_ATT_DEST_K) || (rq_dest == `BMX_ATT_DEST_V)) |->
                   (rq_addr[4:0] == 5'd0) && (rq_bytes[4:0] == 5'd0) &&
                   (int'(rq_dest_addr) + int'(rq_bytes) / 32 <= RING_BEATS));
  a_rq_kv_slot :
  assert property (rq_valid && ((rq_dest == `BMX_ATT_DEST_K) || (rq_dest == `BMX_ATT_DEST_V)) |->
                   ((int'(rq_dest_addr) >> (u_kv.ring_shift_reg + 4)) ==
                    ((int'(rq_dest_addr) + int'(rq_bytes) / 32 - 1) >> (u_kv.ring_shift_reg + 4))));
  a_rq_table :
  assert property (rq_valid && (rq_dest == `BMX_ATT_DEST_TABLE) |->
                   (rq_bytes <= 13'd32) && (rq_addr[1:0] == 2'd0) && (rq_dest_addr < 12'd16));
  a_rq_q :
  assert property (rq_valid && (rq_dest == `BMX_ATT_DEST_Q) |->
                   (rq_dest_addr[3:0] == 4'd0) && (rq_dest_addr[11:9] == 3'd0) &&
                   (int'(rq_dest_addr[7:4]) < int'(u_job.cx_rows_reg[rq_dest_addr[8]])));
  a_rq_dest :
  assert property (rq_valid |-> (rq_dest >= `BMX_ATT_DEST_TABLE) &&
                   (rq_dest <= `BMX_ATT_DEST_APPEND));
  a_append_gate :
  assert property (rq_fire && (rq_dest == `BMX_ATT_DEST_APPEND) |-> write_open[rq_job]);
  a_append_staging :
  assert property (rq_valid && (rq_dest == `BMX_ATT_DEST_APPEND) |->
                   (rq_dest_addr == 12'd0) || (rq_dest_addr == 12'd16));
  a_kv_after_appends :
  assert property (u_kv.open |-> !hold_all);

  // a later job's append bit is set when the walker starts it, while the last read of this job
  // may still wait in the request register, so of a later job only the write gate must be shut
  logic kv_fire;
  logic [`BMX_JOBS-1:0] later_jobs;

  assign kv_fire = rq_fire && ((rq_dest == `BMX_ATT_DEST_K) || (rq_dest == `BMX_ATT_DEST_V));

  always_comb begin
    later_jobs = '0;
    for (int age = 1; age < `BMX_JOBS; age++) begin
      if (`BMX_JOB_W'(age) <= `BMX_JOB_W'(job_tag - rq_job)) begin
        later_jobs[`BMX_JOB_W'(rq_job+`BMX_JOB_W'(age))] = 1'b1;
      end
    end
  end

  a_kv_after_earlier_appends :
  assert property (kv_fire |->
                   ((append_open_reg & ~(`BMX_JOBS'(1) << rq_job) & ~later_jobs) == '0));
  a_kv_before_later_writes :
  assert property (kv_fire |-> ((write_open & later_jobs) == '0));

  // every read of a job is issued before the first read of the next one; tags come in turn
  logic [`BMX_JOB_W-1:0] last_job;
  logic any_fired;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      any_fired <= 1'b0;
    end else if (rq_fire) begin
      any_fired <= 1'b1;
      last_job  <= rq_job;
    end
  end

  a_job_order :
  assert property (rq_fire && any_fired |-> (rq_job == last_job) || (rq_job == last_job + 1'b1));

  // slots: taken in order, only when free, and announced in order once every read of the
  // block has landed and the commit time has passed
  int unsigned slots;
  assign slots = (u_kv.ring_shift_reg == 3'd4) ? 4 : 8;

  for (genvar r = 0; r < 2; r++) begin : g_ring
    logic [7:0] busy;
    int unsigned alloc_ptr;
    int unsigned head_ptr;
    int unsigned ann_ptr;
    int unsigned reads[8];
    int unsigned quiet[8];
    logic free;
    logic fire;
    logic valid;
    logic [2:0] slot;
    logic rq_here;
    logic done_here;
    int unsigned rq_slot;
    int unsigned done_slot;

    assign free = r ? vfree_valid : kfree_valid;
    assign fire = r ? vblk_fire : kblk_fire;
    assign valid = r ? vblk_valid : kblk_valid;
    assign slot = r ? vblk_slot : kblk_slot;
    assign rq_here = rq_fire && (rq_dest == (r ? `BMX_ATT_DEST_V : `BMX_ATT_DEST_K));
    assign done_here = rdone_valid && (rdone_dest == (r ? `BMX_ATT_DEST_V : `BMX_ATT_DEST_K));
    assign rq_slot = int'(rq_dest_addr[9:0]) >> (u_kv.ring_shift_reg + 4);
    assign done_slot = int'(rdone_addr[9:0]) >> (u_kv.ring_shift_reg + 4);

    always_ff @(posedge clk) begin
      if (!rst_n || flush || u_kv.ring_reset) begin
        busy <= '0;
        alloc_ptr <= 0;
        head_ptr <= 0;
        ann_ptr <= 0;
        foreach (reads[s]) reads[s] <= 0;
        foreach (quiet[s]) quiet[s] <= COMMIT;
      end else begin
        if (kv_open_valid && (kv_open_v == r)) begin
          busy[kv_open_slot] <= 1'b1;
          alloc_ptr <= (alloc_ptr + 1) % slots;
        end
        if (free) begin
          busy[head_ptr] <= 1'b0;
          head_ptr <= (head_ptr + 1) % slots;
        end
        if (fire) begin
          ann_ptr <= (ann_ptr + 1) % slots;
        end
        foreach (reads[s]) begin
          reads[s] <= reads[s] + ((rq_here && rq_slot == s) ? 1 : 0) -
              ((done_here && done_slot == s) ? 1 : 0);
          quiet[s] <= (done_here && done_slot == s) ? 0 : ((quiet[s] < COMMIT) ? quiet[s] + 1 :
                                                                                quiet[s]);
        end
      end
    end

    a_open_in_order :
    assert property (kv_open_valid && (kv_open_v == r) |-> int'(kv_open_slot) == alloc_ptr);
    a_open_free :
    assert property (kv_open_valid && (kv_open_v == r) |-> !busy[kv_open_slot]);
    a_free_used :
    assert property (free |-> busy[head_ptr]);
    a_announce_in_order :
    assert property (valid |-> int'(slot) == ann_ptr);
    a_announce_landed :
    assert property (valid |-> reads[slot] == 0);
    a_announce_commit :
    assert property (valid |-> quiet[slot] >= COMMIT);
    a_read_into_open_slot :
    assert property (rq_here |-> busy[rq_slot] || (kv_open_valid && (kv_open_v == r) &&
                                                    (int'(kv_open_slot) == rq_slot)));
    a_used_bound :
    assert property (int'(u_kv.used[r]) <= slots);
  end

  // the open mask covers positions 0 up to the block's last
  a_open_mask :
  assert property (kv_open_valid |-> (kv_open_mask != 0) &&
                   ((kv_open_mask & (kv_open_mask + 16'd1)) == 16'd0));

  // K leads V by at most two blocks
  a_lead :
  assert property (u_kv.lead_reg <= 2'd2);

  // queues and credits
  a_table_held :
  assert property (u_table.held_reg <= 5'd16);
  a_table_take_filled :
  assert property (u_table.take |-> u_table.filled_reg[u_table.take_word_reg]);
  a_page_reserved :
  assert property (u_kv.reserved_reg <= 4'd8);
  a_page_written :
  assert property (u_kv.run_reg |-> 4'(u_kv.written_reg - u_kv.page_idx_reg[1]) <= 4'd8);
  a_staging_credit :
  assert property (u_append.credit_reg <= 2'd2);
  a_staging_take :
  assert property (u_append.take |-> u_append.credit_reg != 2'd0);
  a_staging_free :
  assert property (apbuf_free_valid |-> (u_append.credit_reg != 2'd2) || u_append.take);

  // page errors name the job under the walker, and that job issues nothing after its error
  a_perr_job :
  assert property (perr_fire |=> perr_valid && (perr_job == $past(job_tag)));
  a_no_read_after_perr :
  assert property (perr_fire |=> !(u_kv.offer_valid || u_table.offer_valid ||
                                   u_append.offer_valid || u_q.active_reg));

  // idle means no job, no request and no read of a live job in flight
  a_idle_job :
  assert property (walk_idle |-> !active_reg && !(rq_valid));
  a_idle_reads :
  assert property (walk_idle |-> (&u_land.tag_quiet));

  // covers
  c_coalesced :
  cover property (rq_fire && (rq_dest == `BMX_ATT_DEST_K) && (rq_bytes == 13'd512));
  c_single_row :
  cover property (rq_fire && (rq_dest == `BMX_ATT_DEST_V) && !u_kv.coalesce);
  c_ring_full :
  cover property (u_kv.used[0] == 4'd8);
  c_ring_resize :
  cover property (u_kv.ring_reset);
  c_block_backpressure :
  cover property (kblk_valid && !kblk_ready);
  c_table_full :
  cover property (u_table.held_reg == 5'd16);
  c_perr :
  cover property (perr_valid);
  c_drop :
  cover property (drop && started_reg);
  c_append_read :
  cover property (rq_fire && (rq_dest == `BMX_ATT_DEST_APPEND));
  c_append_second_page :
  cover property (u_append.second_go);
  c_append_hold :
  cover property (u_kv.run_reg && u_kv.sel_more && u_kv.sel_held);
  c_kv_behind_later_append :
  cover property (kv_fire && ((append_open_reg & later_jobs) != '0));
  c_walk_same_cycle :
  cover property (walk_valid && ctx_valid && (walk_ctx == ctx_ctx));

endmodule

bind bmx_att_walk bmx_att_walk_checker u_checker (.*);

// K and V rows: the requests of each opened block cover its rows once, in order, with no
// beat past its last row, before the block is announced
module bmx_att_walk_proof_checker (
    input logic clk,
    input logic rst_n,

    input logic                        flush,
    input logic                        rq_valid,
    input logic                        rq_ready,
    input logic [    `BMX_BYTES_W-1:0] rq_bytes,
    input logic [     `BMX_DEST_W-1:0] rq_dest,
    input logic [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    input logic                        kv_open_valid,
    input logic                        kv_open_v,
    input logic [ `BMX_ATT_SLOT_W-1:0] kv_open_slot,
    input logic [  `BMX_ATT_BLOCK-1:0] kv_open_mask,
    input logic                        kblk_valid,
    input logic                        kblk_ready,
    input logic                        vblk_valid,
    input logic                        vblk_ready,
    input logic [                 2:0] ring_shift
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  typedef struct {
    logic v;
    int unsigned next;
    int unsigned left;
  } block_t;

  block_t opened_reg[$];
  int unsigned read_reg[2];
  int unsigned taken_reg[2];
  logic rq_kv;
  logic rq_v;
  int unsigned rq_beats;
  logic head_done;

  assign rq_kv = rq_valid && rq_ready &&
      ((rq_dest == `BMX_ATT_DEST_K) || (rq_dest == `BMX_ATT_DEST_V));
  assign rq_v = (rq_dest == `BMX_ATT_DEST_V);
  assign rq_beats = int'(rq_bytes) / 32;
  assign head_done = rq_kv && (opened_reg.size() != 0) && (rq_beats == opened_reg[0].left);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      opened_reg.delete();
      read_reg  <= '{0, 0};
      taken_reg <= '{0, 0};
    end else begin
      if (head_done) begin
        read_reg[opened_reg[0].v] <= read_reg[opened_reg[0].v] + 1;
        void'(opened_reg.pop_front());
      end else if (rq_kv && (opened_reg.size() != 0)) begin
        // the head is replaced whole, because a queue element takes no nonblocking write
        opened_reg.push_front('{opened_reg[0].v, opened_reg[0].next + rq_beats,
                              opened_reg[0].left - rq_beats});
        opened_reg.delete(1);
      end
      if (kv_open_valid) begin
        opened_reg.push_back('{kv_open_v, int'(kv_open_slot) << (ring_shift + 4),
                             $countones(kv_open_mask) << ring_shift});
      end
      if (kblk_valid && kblk_ready) taken_reg[0] <= taken_reg[0] + 1;
      if (vblk_valid && vblk_ready) taken_reg[1] <= taken_reg[1] + 1;
    end
  end

  a_rq_block :
  assert property (rq_kv |-> (opened_reg.size() != 0) && (rq_v == opened_reg[0].v));
  a_rq_next :
  assert property (rq_kv |-> int'(rq_dest_addr) == opened_reg[0].next);
  a_rq_inside :
  assert property (rq_kv |-> (rq_beats != 0) && (rq_beats <= opened_reg[0].left));
  a_kblk_read :
  assert property (kblk_valid |-> read_reg[0] > taken_reg[0]);
  a_vblk_read :
  assert property (vblk_valid |-> read_reg[1] > taken_reg[1]);

endmodule

bind bmx_att_walk bmx_att_walk_proof_checker u_proof_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .rq_valid     (rq_valid),
    .rq_ready     (rq_ready),
    .rq_bytes     (rq_bytes),
    .rq_dest      (rq_dest),
    .rq_dest_addr (rq_dest_addr),
    .kv_open_valid(kv_open_valid),
    .kv_open_v    (kv_open_v),
    .kv_open_slot (kv_open_slot),
    .kv_open_mask (kv_open_mask),
    .kblk_valid   (kblk_valid),
    .kblk_ready   (kblk_ready),
    .vblk_valid   (vblk_valid),
    .vblk_ready   (vblk_ready),
    .ring_shift   (u_kv.ring_shift_reg)
);

// K and V rows at their memory addresses, and the append and fence order of the reads
module bmx_att_walk_order_checker (
    input logic clk,
    input logic rst_n,

    input logic                       flush,
    input logic                       ctx_valid,
    input logic [     `BMX_JOB_W-1:0] ctx_job,
    /* verilator lint_off UNUSEDSIGNAL */  // only the fence bit is kept
    input logic [`BMX_ATT_DESC_W-1:0] ctx_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       rq_valid,
    input logic                       rq_ready,
    input logic [     `BMX_JOB_W-1:0] rq_job,
    input logic                       kv_open_valid,
    input logic                       kv_open_v,
    input logic [ `BMX_ATT_BLOCK-1:0] kv_open_mask,
    input logic [      `BMX_JOBS-1:0] append_open_reg,
    input logic [      `BMX_JOBS-1:0] poison_reg,
    input logic [     `BMX_JOB_W-1:0] job_tag
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  localparam int ADDR_W = `BMX_ADDR_W;

  // page addresses as they reach the stream, by page of the job
  logic [ADDR_W-1:0] page_k[16];
  logic [ADDR_W-1:0] page_v[16];
  int unsigned pages_in;

  always_ff @(posedge clk) begin
    if (u_kv.start) begin
      pages_in <= 0;
    end else if (u_kv.page_valid) begin
      page_k[pages_in%16] <= u_kv.page_k;
      page_v[pages_in%16] <= u_kv.page_v;
      pages_in <= pages_in + 1;
    end
  end

  a_page_addr :
  assert property (u_page.out_valid && !u_page.out_fail |-> (u_page.out_k == ADDR_W'($past(
      u_page.k_base + 64'(u_page.in_page) * u_page.page_stride, 5
  ))) && (u_page.out_v == ADDR_W'($past(
      u_page.v_base + 64'(u_page.in_page) * u_page.page_stride, 5
  ))));

  // the first position of every opened block, in the order of the emitter
  typedef struct {
    int unsigned base;
    int unsigned pos0;
  } opened_t;

  opened_t opened[$];
  logic offer_fire;
  int unsigned page_shift;
  int unsigned row_beats;
  int unsigned offset;
  int unsigned position;
  int unsigned page_index;
  logic [ADDR_W-1:0] page_addr;
  logic [ADDR_W-1:0] row_addr;

  assign offer_fire = u_kv.offer_valid && u_kv.offer_take;
  assign page_shift = 4 + $countones(u_kv.page_block_mask);
  assign row_beats  = 1 << u_kv.row_shift;

  always_comb begin
    offset = 0;
    position = 0;
    page_index = 0;
    if (opened.size() != 0) begin
      offset = int'(u_kv.cur_dest_reg) - opened[0].base;
      position = opened[0].pos0 + (offset >> u_kv.row_shift);
      page_index = (position >> page_shift) - (int'(u_kv.slice_start) >> page_shift);
    end
    page_addr = u_kv.cur_v_reg ? page_v[page_index%16] : page_k[page_index%16];
    row_addr  = page_addr + ADDR_W'(64'(position % (1 << page_shift)) * u_kv.token_stride);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || u_kv.kill) begin
      opened.delete();
    end else begin
      if (u_kv.cur_finish && (opened.size() != 0)) begin
        void'(opened.pop_front());
      end
      if (u_kv.open) begin
        opened.push_back('{int'(u_kv.alloc[u_kv.sel_v]) << (u_kv.row_shift + 4),
                         int'(u_kv.pos_reg[u_kv.sel_v])});
      end
    end
  end

  a_kv_row_addr :
  assert property (offer_fire |-> (offset % row_beats == 0) && (u_kv.offer_addr == row_addr));
  a_kv_row_whole :
  assert property (offer_fire && !u_kv.coalesce |-> u_kv.offer_beats == row_beats);
  a_kv_rows_packed :
  assert property (offer_fire && u_kv.coalesce |-> u_kv.token_stride == (32 << u_kv.row_shift));
  a_kv_page_known :
  assert property (offer_fire |-> page_index < pages_in);

  // a block that holds an appended position waits for the job's own append writes
  logic [`BMX_ATT_POS_W-1:0] block_start;
  int unsigned block_first;
  int unsigned block_end;
  int unsigned append_first;

  // pos_reg has already stepped past the block and wraps to 0 after a block at the top of the
  // position space, so the step is undone in its own width
  assign block_start = u_kv.pos_reg[kv_open_v] - `BMX_ATT_POS_W'(`BMX_ATT_BLOCK);
  assign block_first = int'(block_start);
  assign block_end = block_first + $countones(kv_open_mask);
  assign append_first = int'(u_job.job_lseq_reg) - int'(u_job.job_t_reg);

  a_kv_after_own_append :
  assert property (kv_open_valid && u_job.job_append_reg && (block_end > append_first) |->
                   !append_open_reg[job_tag]);

  // a fenced job reads only with no read of another job in flight
  logic [`BMX_JOBS-1:0] fence;
  logic [`BMX_JOBS-1:0] others_quiet;

  always_ff @(posedge clk) begin
    if (ctx_valid) begin
      fence[ctx_job] <= ctx_desc[`BMX_ATT_CTL_FENCE];
    end
  end

  assign others_quiet = u_land.tag_quiet | (`BMX_JOBS'(1) << rq_job);

  a_fence_alone :
  assert property (rq_valid && rq_ready && fence[rq_job] && !poison_reg[rq_job] |->
                   (&others_quiet));

endmodule

bind bmx_att_walk bmx_att_walk_order_checker u_order_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .ctx_valid      (ctx_valid),
    .ctx_job        (ctx_job),
    .ctx_desc       (ctx_desc),
    .rq_valid       (rq_valid),
    .rq_ready       (rq_ready),
    .rq_job         (rq_job),
    .kv_open_valid  (kv_open_valid),
    .kv_open_v      (kv_open_v),
    .kv_open_mask   (kv_open_mask),
    .append_open_reg(append_open_reg),
    .poison_reg     (poison_reg),
    .job_tag        (job_tag)
);

`include "bmx_att_defs.vh"

module bmx_att_qk_checker (
    input logic clk,
    input logic rst_n,

    input logic                                       ctx_valid,
    input logic [                      `BMX_JOBS-1:0] poison,
    input logic                                       flush,
    input logic                                       rw_valid,
    input logic                                       qload_valid,
    input logic                                       kblk_valid,
    input logic                                       kblk_ready,
    input logic [                 `BMX_ATT_CTX_W-1:0] kblk_ctx,
    input logic [                     `BMX_JOB_W-1:0] kblk_job,
    input logic [                `BMX_ATT_SLOT_W-1:0] kblk_slot,
    input logic [                 `BMX_ATT_POS_W-1:0] kblk_pos0,
    input logic                                       kblk_last,
    input logic                                       kfree_valid,
    input logic                                       krd_valid,
    input logic [              `BMX_ATT_SLICES_W-1:0] krd_chunk,
    input logic [                    `BMX_DATA_W-1:0] krd_sig,
    input logic [               2*`BMX_ATT_SLICE-1:0] krd_class,
    input logic [                 `BMX_ATT_SLICE-1:0] krd_zero,
    input logic                                       sc_valid,
    input logic                                       sc_ready,
    input logic [                 `BMX_ATT_CTX_W-1:0] sc_ctx,
    input logic                                       sc_pass,
    input logic [               `BMX_ATT_BLOCK_W-1:0] sc_pos,
    input logic [      `BMX_ATT_LANES*`BMX_ACC_W-1:0] sc_score,
    input logic [`BMX_ATT_LANES*`BMX_ATT_CLASS_W-1:0] sc_class,
    input logic [                 `BMX_ATT_LANES-1:0] sc_visible,
    input logic                                       sc_job_last,
    input logic                                       qk_idle,

    // internal state
    input logic [                  3:0] credits,
    input logic                         position_done,
    input logic                         credit_return,
    input logic                         cb_valid,
    input logic                         cb_two_pass,
    input logic                         killed,
    input logic [`BMX_ATT_SLICES_W-1:0] cb_chunk_last,
    input logic                         go,
    input logic [`BMX_ATT_SLICES_W-1:0] chunk,
    input logic                         meta_push,
    input logic                         meta_ready,
    input logic                         meta_valid,
    input logic [   `BMX_ATT_LANES-1:0] lane_valid,
    input logic                         out_push,
    input logic                         out_ready,
    input logic                         feeding,
    input logic [                  1:0] feed_step,

    // query operands of the lanes
    input logic                                       chunk_valid,
    input logic [     `BMX_ATT_LANES*`BMX_DATA_W-1:0] q_sig,
    input logic [`BMX_ATT_LANES*2*`BMX_ATT_SLICE-1:0] q_class,
    input logic [  `BMX_ATT_LANES*`BMX_ATT_SLICE-1:0] q_zero
);

  localparam int CREDITS = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // no unknown control after reset
  a_known_inputs :
  assert property (!$isunknown(
      {ctx_valid, poison, flush, rw_valid, qload_valid, kblk_valid, sc_ready}
  ));
  a_known_outputs :
  assert property (!$isunknown({kblk_ready, kfree_valid, krd_valid, sc_valid, qk_idle}));

  // handshakes hold their payload; a block of a poisoned job may be
  // withdrawn, also in the cycle its poison bit rises
  a_kblk_hold :
  assert property (kblk_valid && !kblk_ready && !poison[kblk_job] |=> (kblk_valid && $stable(
      {kblk_ctx, kblk_slot, kblk_pos0, kblk_last}
  )) || poison[$past(
      kblk_job
  )]);
  a_sc_hold :
  assert property (sc_valid && !sc_ready |=> sc_valid && $stable(
      {sc_ctx, sc_pass, sc_pos, sc_score, sc_class, sc_visible, sc_job_last}
  ));

  // credits bound the positions in flight, and the queues have room for them
  a_credits :
  assert property (credits <= 4'(CREDITS));
  a_credit_step :
  assert property (!flush |=> credits == $past(
      credits
  ) + 4'($past(
      position_done
  )) - 4'($past(
      credit_return
  )));
  a_meta_room :
  assert property (meta_push |-> meta_ready);
  a_meta_order :
  assert property (lane_valid[0] |-> meta_valid);
  a_out_room :
  assert property (out_push |-> out_ready);
  a_lanes_together :
  assert property (lane_valid == {`BMX_ATT_LANES{lane_valid[0]}});

  // a position reaches the rounding feeder at most once every four cycles
  a_feed_gap :
  assert property (lane_valid[0] |-> !feeding || (feed_step == 2'd3));

  // chunk requests stay inside the row
  a_chunk_range :
  assert property (go |-> chunk <= cb_chunk_last);

  // positions of a pass leave in order
  logic [`BMX_ATT_BLOCK_W-1:0] last_pos_reg;
  logic last_pass_reg;
  logic [`BMX_ATT_CTX_W-1:0] last_ctx_reg;
  logic seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      seen_reg <= 1'b0;
    end else if (sc_valid && sc_ready) begin
      seen_reg      <= 1'b1;
      last_pos_reg  <= sc_pos;
      last_pass_reg <= sc_pass;
      last_ctx_reg  <= sc_ctx;
    end
  end

  a_sc_order :
  assert property (sc_valid && seen_reg && (poison == '0) && (sc_pos != '0) |->
                   (sc_pos == last_pos_reg + 1'b1) && (sc_pass == last_pass_reg) &&
                   (sc_ctx == last_ctx_reg));
  a_sc_start :
  assert property (sc_valid && seen_reg && (poison == '0) && (last_pos_reg != '1) |->
                   (sc_pos != '0));

  // one free per block taken, and never more frees than blocks
  logic [7:0] blocks_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      blocks_reg <= 8'd0;
    end else begin
      blocks_reg <= blocks_reg + 8'(kblk_valid && kblk_ready) - 8'(kfree_valid);
    end
  end

  a_free_taken :
  assert property (kfree_valid |-> blocks_reg != 8'd0);
  a_idle_quiet :
  assert property (qk_idle |-> !sc_valid && !krd_valid && (credits == 4'd0) && (blocks_reg == 8'd0));
  a_flush_idle :
  assert property (flush |-> qk_idle);

  // an infinity against a nonzero element that aligns to 0, on either side
  logic q_inf_k_tiny;
  logic k_inf_q_tiny;

  function automatic logic is_infinite(input logic [1:0] element_class);
    return (element_class == `BMX_ATT_CLASS_PINF) || (element_class == `BMX_ATT_CLASS_NINF);
  endfunction

  always_comb begin
    logic q_tiny;
    logic k_tiny;
    q_inf_k_tiny = 1'b0;
    k_inf_q_tiny = 1'b0;
    for (int lane = 0; lane < `BMX_ATT_LANES; lane++) begin
      for (int k = 0; k < `BMX_ATT_SLICE; k++) begin
        q_tiny = !q_zero[16*lane+k] && (q_sig[256*lane+16*k+:16] == 16'd0) &&
            (q_class[32*lane+2*k+:2] == `BMX_ATT_CLASS_FINITE);
        k_tiny = !krd_zero[k] && (krd_sig[16*k+:16] == 16'd0) &&
            (krd_class[2*k+:2] == `BMX_ATT_CLASS_FINITE);
        if (is_infinite(q_class[32*lane+2*k+:2]) && k_tiny) q_inf_k_tiny = 1'b1;
        if (is_infinite(krd_class[2*k+:2]) && q_tiny) k_inf_q_tiny = 1'b1;
      end
    end
  end

  // interesting cases
  c_q_inf_k_tiny :
  cover property (chunk_valid && q_inf_k_tiny);
  c_k_inf_q_tiny :
  cover property (chunk_valid && k_inf_q_tiny);
  c_backpressure :
  cover property (sc_valid && !sc_ready);
  c_two_pass :
  cover property (cb_valid && cb_two_pass);
  c_credits_full :
  cover property (credits == 4'(CREDITS));
  c_partial_rows :
  cover property (sc_valid && (sc_visible != '0) && (sc_visible != '1));
  c_job_last :
  cover property (sc_valid && sc_job_last);
  c_killed :
  cover property (killed);

endmodule

bind bmx_att_qk bmx_att_qk_checker u_qk_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctx_valid    (ctx_valid),
    .poison       (poison),
    .flush        (flush),
    .rw_valid     (rw_valid),
    .qload_valid  (qload_valid),
    .kblk_valid   (kblk_valid),
    .kblk_ready   (kblk_ready),
    .kblk_ctx     (kblk_ctx),
    .kblk_job     (u_issue.job_reg[kblk_ctx]),
    .kblk_slot    (kblk_slot),
    .kblk_pos0    (kblk_pos0),
    .kblk_last    (kblk_last),
    .kfree_valid  (kfree_valid),
    .krd_valid    (krd_valid),
    .krd_chunk    (krd_chunk),
    .krd_sig      (krd_sig),
    .krd_class    (krd_class),
    .krd_zero     (krd_zero),
    .sc_valid     (sc_valid),
    .sc_ready     (sc_ready),
    .sc_ctx       (sc_ctx),
    .sc_pass      (sc_pass),
    .sc_pos       (sc_pos),
    .sc_score     (sc_score),
    .sc_class     (sc_class),
    .sc_visible   (sc_visible),
    .sc_job_last  (sc_job_last),
    .qk_idle      (qk_idle),
    .credits      (u_issue.credits_reg),
    .position_done(u_issue.position_done),
    .credit_return(credit_return),
    .cb_valid     (u_issue.cb_valid_reg),
    .cb_two_pass  (u_issue.cb_two_pass_reg),
    .killed       (u_issue.killed),
    .cb_chunk_last(u_issue.cb_chunk_last_reg),
    .go           (u_issue.go),
    .chunk        (u_issue.chunk_reg),
    .meta_push    (meta_push),
    .meta_ready   (meta_ready),
    .meta_valid   (meta_valid),
    .lane_valid   (lane_valid),
    .out_push     (out_push),
    .out_ready    (out_ready),
    .feeding      (u_score.feeding_reg),
    .feed_step    (u_score.step_reg),
    .chunk_valid  (chunk_valid),
    .q_sig        (q_sig),
    .q_class      (q_class),
    .q_zero       (q_zero)
);

// key slots: freed once per block taken, oldest first, and read only while held
module bmx_att_qk_proof_checker (
    input logic clk,
    input logic rst_n,

    input logic                       flush,
    input logic                       kblk_valid,
    input logic                       kblk_ready,
    input logic [`BMX_ATT_SLOT_W-1:0] kblk_slot,
    input logic                       kfree_valid,
    input logic                       krd_valid,
    input logic [`BMX_ATT_SLOT_W-1:0] krd_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  logic [`BMX_ATT_SLOT_W-1:0] held_slot_reg[$];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_slot_reg.delete();
    end else begin
      if (kfree_valid && (held_slot_reg.size() != 0)) void'(held_slot_reg.pop_front());
      if (kblk_valid && kblk_ready) held_slot_reg.push_back(kblk_slot);
    end
  end

  a_kfree_owed :
  assert property (kfree_valid |-> held_slot_reg.size() != 0);
  a_held_bound :
  assert property (held_slot_reg.size() <= 3);
  // the request that ends a block's last pass comes with its kfree_valid at the latest
  a_krd_held :
  assert property (krd_valid |-> (held_slot_reg.size() != 0) && (krd_slot == held_slot_reg[0]));

endmodule

bind bmx_att_qk bmx_att_qk_proof_checker u_proof_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .kblk_valid (kblk_valid),
    .kblk_ready (kblk_ready),
    .kblk_slot  (kblk_slot),
    .kfree_valid(kfree_valid),
    .krd_valid  (krd_valid),
    .krd_slot   (krd_slot)
);

`include "bmx_att_defs.vh"

module bmx_att_pv_checker (
    input logic clk,
    input logic rst_n,
    input logic [`BMX_JOBS-1:0] poison,
    input logic flush,

    input logic                       vblk_valid,
    input logic                       vblk_ready,
    input logic [ `BMX_ATT_CTX_W-1:0] vblk_ctx,
    input logic [`BMX_ATT_SLOT_W-1:0] vblk_slot,
    input logic [ `BMX_ATT_POS_W-1:0] vblk_pos0,
    input logic                       vblk_last,
    input logic                       vfree_valid,
    input logic                       vrd_valid,

    input logic                                                  p_valid,
    input logic                                                  p_ready,
    input logic [                            `BMX_ATT_CTX_W-1:0] p_ctx,
    input logic                                                  p_pass,
    input logic [`BMX_ATT_LANES*`BMX_ATT_BLOCK*`BMX_ATT_P_W-1:0] p_value,
    input logic [               `BMX_ATT_LANES*`BMX_ATT_P_W-1:0] p_corr,
    input logic [                            `BMX_ATT_LANES-1:0] p_active,
    input logic [                            `BMX_ATT_LANES-1:0] p_first,
    input logic [             `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_visible,
    input logic [             `BMX_ATT_LANES*`BMX_ATT_BLOCK-1:0] p_zero,
    input logic                                                  p_job_last,

    input logic                      accdone_valid,
    input logic                      accdone_ready,
    input logic [`BMX_ATT_CTX_W-1:0] accdone_ctx,
    input logic                      acc_rd_valid,
    input logic                      pv_idle,

    // internal state
    input logic [`BMX_JOB_W-1:0] vblk_job,
    input logic [`BMX_JOB_W-1:0] p_job,
    input logic [`BMX_JOB_W-1:0] done_job,
    input logic                  start,
    input logic                  follow,
    input logic                  pass_end,
    input logic                  phase,
    input logic                  run,
    input logic                  pc_valid,
    input logic [`BMX_JOB_W-1:0] pc_job,
    input logic                  v_cur_valid,
    input logic [`BMX_JOB_W-1:0] v_cur_job,
    input logic                  v_next_valid,
    input logic [`BMX_JOB_W-1:0] v_next_job,
    input logic                  v_release,
    input logic                  hold_load,
    input logic                  win_run,
    input logic                  done_push,
    input logic                  done_push_ready,
    input logic [           3:0] macro_pv_read,
    input logic [           3:0] macro_pv_write,
    input logic [           3:0] macro_out_read,
    input logic                  win_read,
    input logic [           9:0] win_word,
    input logic                  ram_write,
    input logic [           9:0] write_word,
    input logic                  corr_one,
    input logic                  corr_zero
);

  // the write of a word comes this many cycles after its read
  localparam RMW_CYCLES = 15;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // handshakes hold their payload, unless the job is poisoned, which may
  // also withdraw an offer in the cycle the poison bit rises
  a_vblk_hold :
  assert property (vblk_valid && !vblk_ready && !poison[vblk_job] |=> (vblk_valid && $stable(
      {vblk_ctx, vblk_slot, vblk_pos0, vblk_last}
  )) || poison[$past(
      vblk_job
  )]);
  a_p_hold :
  assert property (p_valid && !p_ready && !poison[p_job] |=> (p_valid && $stable(
      {p_ctx, p_pass, p_value, p_corr, p_active, p_first, p_visible, p_zero, p_job_last}
  )) || poison[$past(
      p_job
  )]);
  a_accdone_hold :
  assert property (accdone_valid && !accdone_ready |=> (accdone_valid && $stable(
      accdone_ctx
  )) || poison[$past(
      done_job
  )]);
  a_known :
  assert property (!$isunknown(
      {vblk_ready, p_ready, vrd_valid, vfree_valid, accdone_valid, pv_idle}
  ));
  a_in_known :
  assert property (!$isunknown({vblk_valid, p_valid, accdone_ready, acc_rd_valid}));

  // passes meet the V block of their own job, and a new pass starts in the
  // even phase or straight after the previous one
  a_start_pair :
  assert property (start |-> pc_valid && v_cur_valid && (pc_job == v_cur_job) && phase);
  a_follow_pair :
  assert property (follow |-> v_release ? (v_next_valid && (v_next_job == p_job)) :
                   (v_cur_job == p_job));
  a_run_pass :
  assert property (run |-> pc_valid && v_cur_valid);
  a_queue_order :
  assert property (v_next_valid |-> v_cur_valid);

  // one window at a time
  a_window_single :
  assert property (hold_load |-> !win_run);

  // single-port macros: one access a cycle, and the output unit reads the
  // context that is not being accumulated
  for (genvar m = 0; m < 4; m++) begin : g_macro
    a_rmw_port :
    assert property (!(macro_pv_read[m] && macro_pv_write[m]));
    a_out_port :
    assert property (!(macro_out_read[m] && (macro_pv_read[m] || macro_pv_write[m])));
  end

  // no word is read again before its previous update is written
  logic [RMW_CYCLES-1:0] inflight_valid_reg;
  logic [           9:0] inflight_word_reg  [RMW_CYCLES];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      inflight_valid_reg <= '0;
    end else begin
      inflight_valid_reg <= {inflight_valid_reg[RMW_CYCLES-2:0], win_read};
    end
    inflight_word_reg[0] <= win_word;
    for (int i = 1; i < RMW_CYCLES; i++) inflight_word_reg[i] <= inflight_word_reg[i-1];
  end

  for (genvar i = 0; i < RMW_CYCLES - 1; i++) begin : g_inflight
    a_read_after_write :
    assert property (win_read && inflight_valid_reg[i] |-> win_word != inflight_word_reg[i]);
  end
  a_write_follows_read :
  assert property (ram_write && inflight_valid_reg[RMW_CYCLES-1] |->
                   write_word == inflight_word_reg[RMW_CYCLES-1]);

  a_done_room :
  assert property (done_push |-> done_push_ready);

  a_idle_quiet :
  assert property (pv_idle |-> !vrd_valid && !accdone_valid && !run);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> pv_idle);

  // interesting cases
  c_follow :
  cover property (follow);
  c_two_pass :
  cover property (pass_end && !v_release);
  c_first_write :
  cover property (ram_write && !$past(win_read, RMW_CYCLES));
  c_inf_zero_corr :
  cover property (corr_one && corr_zero);
  c_out_during_rmw :
  cover property (acc_rd_valid && (win_read || ram_write));
  c_accdone_wait :
  cover property (accdone_valid && !accdone_ready);
  c_poison_drop :
  cover property (!run && ((pc_valid && poison[pc_job]) || (v_cur_valid && poison[v_cur_job])));

endmodule

bind bmx_att_pv bmx_att_pv_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .poison(poison),
    .flush(flush),
    .vblk_valid(vblk_valid),
    .vblk_ready(vblk_ready),
    .vblk_ctx(vblk_ctx),
    .vblk_slot(vblk_slot),
    .vblk_pos0(vblk_pos0),
    .vblk_last(vblk_last),
    .vfree_valid(vfree_valid),
    .vrd_valid(vrd_valid),
    .p_valid(p_valid),
    .p_ready(p_ready),
    .p_ctx(p_ctx),
    .p_pass(p_pass),
    .p_value(p_value),
    .p_corr(p_corr),
    .p_active(p_active),
    .p_first(p_first),
    .p_visible(p_visible),
    .p_zero(p_zero),
    .p_job_last(p_job_last),
    .accdone_valid(accdone_valid),
    .accdone_ready(accdone_ready),
    .accdone_ctx(accdone_ctx),
    .acc_rd_valid(acc_rd_valid),
    .pv_idle(pv_idle),
    .vblk_job(job_reg[vblk_ctx]),
    .p_job(job_reg[p_ctx]),
    .done_job(job_reg[done_head]),
    .start(start),
    .follow(follow),
    .pass_end(pass_end),
    .phase(phase_reg),
    .run(run_reg),
    .pc_valid(pc_valid_reg),
    .pc_job(pc_job_reg),
    .v_cur_valid(v_cur_valid_reg),
    .v_cur_job(v_cur_job_reg),
    .v_next_valid(v_next_valid_reg),
    .v_next_job(v_next_job_reg),
    .v_release(v_release),
    .hold_load(hold_load),
    .win_run(u_acc.win_run_reg),
    .done_push(done_valid),
    .done_push_ready(done_ready),
    .macro_pv_read({
      u_acc.g_macro[3].pv_read,
      u_acc.g_macro[2].pv_read,
      u_acc.g_macro[1].pv_read,
      u_acc.g_macro[0].pv_read
    }),
    .macro_pv_write({
      u_acc.g_macro[3].pv_write,
      u_acc.g_macro[2].pv_write,
      u_acc.g_macro[1].pv_write,
      u_acc.g_macro[0].pv_write
    }),
    .macro_out_read({
      u_acc.g_macro[3].out_read,
      u_acc.g_macro[2].out_read,
      u_acc.g_macro[1].out_read,
      u_acc.g_macro[0].out_read
    }),
    .win_read(u_acc.win_read),
    .win_word({u_acc.win_ctx, u_acc.win_addr}),
    .ram_write(u_acc.ram_write),
    .write_word({u_acc.write_ctx, u_acc.write_addr}),
    .corr_one(u_acc.g_lane[0].u_mul.in_b == `BMX_ATT_FP32_ONE),
    .corr_zero(u_acc.corr_dly_reg == 32'd0)
);

// value slots: freed at most once per block taken, oldest first, read only while held, and
// freed only once the data of their last read has come back
module bmx_att_pv_proof_checker (
    input logic clk,
    input logic rst_n,

    input logic                       flush,
    input logic                       vblk_valid,
    input logic                       vblk_ready,
    input logic [`BMX_ATT_SLOT_W-1:0] vblk_slot,
    input logic                       vfree_valid,
    input logic                       vrd_valid,
    input logic [`BMX_ATT_SLOT_W-1:0] vrd_slot
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // a dropped block is never freed and stays here until the flush
  logic [`BMX_ATT_SLOT_W-1:0] held_slot_reg[$];
  logic [ `BMX_ATT_SLOTS-1:0] slot_held;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_slot_reg.delete();
    end else begin
      if (vfree_valid && (held_slot_reg.size() != 0)) void'(held_slot_reg.pop_front());
      if (vblk_valid && vblk_ready) held_slot_reg.push_back(vblk_slot);
    end
  end

  always_comb begin
    slot_held = '0;
    foreach (held_slot_reg[i]) slot_held[held_slot_reg[i]] = 1'b1;
  end

  a_vfree_owed :
  assert property (vfree_valid |-> held_slot_reg.size() != 0);
  a_vrd_held :
  assert property (vrd_valid |-> slot_held[vrd_slot]);
  // reads of the last two cycles
  logic [1:0] rd_past_valid_reg;
  logic [`BMX_ATT_SLOT_W-1:0] rd_past_slot_reg[2];

  always_ff @(posedge clk) begin
    rd_past_valid_reg   <= rst_n ? {rd_past_valid_reg[0], vrd_valid} : 2'b00;
    rd_past_slot_reg[0] <= vrd_slot;
    rd_past_slot_reg[1] <= rd_past_slot_reg[0];
  end

  a_vfree_landed :
  assert property (vfree_valid |-> !(vrd_valid && (vrd_slot == held_slot_reg[0])) &&
                   !(rd_past_valid_reg[0] && (rd_past_slot_reg[0] == held_slot_reg[0])) &&
                   !(rd_past_valid_reg[1] && (rd_past_slot_reg[1] == held_slot_reg[0])));

endmodule

bind bmx_att_pv bmx_att_pv_proof_checker u_proof_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .vblk_valid (vblk_valid),
    .vblk_ready (vblk_ready),
    .vblk_slot  (vblk_slot),
    .vfree_valid(vfree_valid),
    .vrd_valid  (vrd_valid),
    .vrd_slot   (vrd_slot)
);

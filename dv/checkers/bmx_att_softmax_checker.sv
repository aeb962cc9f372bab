`include "bmx_att_defs.vh"

module bmx_att_softmax_checker (
    input logic clk,
    input logic rst_n,
    input logic [`BMX_JOBS-1:0] poison,
    input logic flush,

    input logic                                       sc_valid,
    input logic                                       sc_ready,
    input logic [                 `BMX_ATT_CTX_W-1:0] sc_ctx,
    input logic                                       sc_pass,
    input logic [               `BMX_ATT_BLOCK_W-1:0] sc_pos,
    input logic [      `BMX_ATT_LANES*`BMX_ACC_W-1:0] sc_score,
    input logic [`BMX_ATT_LANES*`BMX_ATT_CLASS_W-1:0] sc_class,
    input logic [                 `BMX_ATT_LANES-1:0] sc_visible,
    input logic                                       sc_job_last,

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

    input logic                                st_valid,
    input logic                                st_ready,
    input logic [          `BMX_ATT_CTX_W-1:0] st_ctx,
    input logic [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_m,
    input logic [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_l,
    input logic [           `BMX_ATT_ROWS-1:0] st_seen,
    input logic [           `BMX_ATT_ROWS-1:0] st_nan,
    input logic                                softmax_idle,

    // internal state
    input logic [    `BMX_JOB_W-1:0] sc_job,
    input logic [    `BMX_JOB_W-1:0] o_job,
    input logic [    `BMX_JOB_W-1:0] st_job,
    input logic [`BMX_ATT_BLOCK_W:0] a_count,
    input logic [`BMX_ATT_CTX_W-1:0] a_ctx,
    input logic                      a_pass,
    input logic                      a_last,
    input logic                      take,
    input logic                      a_drop,
    input logic                      xfer,
    input logic                      b_valid,
    input logic                      start,
    input logic                      issuing,
    input logic [               1:0] out_state,
    input logic                      lreq_valid,
    input logic [               6:0] lreq_tag,
    input logic                      sum_valid,
    input logic [               6:0] sum_tag,
    input logic                      st_push,
    input logic                      st_push_ready,
    input logic [               7:0] e_valid,
    input logic [               7:0] e_kill,
    input logic [               7:0] e_negative
);

  localparam LANES = `BMX_ATT_LANES;
  localparam BLOCK = `BMX_ATT_BLOCK;
  localparam P_W = `BMX_ATT_P_W;
  localparam [1:0] OUT_EMPTY = 2'd0;
  localparam [1:0] OUT_FULL = 2'd2;
  localparam [P_W-1:0] P_ONE = 17'h1_0000;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // handshakes hold their payload, unless the job is poisoned
  a_sc_hold :
  assert property (sc_valid && !sc_ready && !poison[sc_job] |=> sc_valid && $stable(
      {sc_ctx, sc_pass, sc_pos, sc_score, sc_class, sc_visible, sc_job_last}
  ));
  a_p_hold :
  assert property (p_valid && !p_ready |=> (p_valid && $stable(
      {p_ctx, p_pass, p_value, p_corr, p_active, p_first, p_visible, p_zero, p_job_last}
  )) || poison[$past(
      o_job
  )]);
  a_st_hold :
  assert property (st_valid && !st_ready |=> (st_valid && $stable(
      {st_ctx, st_m, st_l, st_seen, st_nan}
  )) || poison[$past(
      st_job
  )]);
  a_known :
  assert property (!$isunknown({sc_ready, p_valid, st_valid, softmax_idle}));
  a_sc_known :
  assert property (!$isunknown(sc_valid));

  // collection
  a_count_bound :
  assert property (a_count <= 5'd16);
  a_take_order :
  assert property (take && !a_drop |-> sc_pos == a_count[3:0]);
  a_take_same_pass :
  assert property (take && (a_count != 5'd0) |-> (sc_ctx == a_ctx) && (sc_pass == a_pass) &&
                   (sc_job_last == a_last));
  a_take_not_dropped :
  assert property (!(take && a_drop));
  a_xfer_free :
  assert property (xfer |-> !b_valid);

  // issue and output buffer
  a_start_free :
  assert property (start |-> (out_state == OUT_EMPTY) || (p_valid && p_ready));
  a_start_idle_lanes :
  assert property (start |-> !issuing && b_valid);
  a_out_state :
  assert property (out_state != 2'd3);
  a_p_full :
  assert property (p_valid |-> out_state == OUT_FULL);

  // exp2 arguments: y >= x for every item that is not killed
  for (genvar k = 0; k < 8; k++) begin : g_exp2
    a_difference_sign :
    assert property (e_valid[k] && !e_kill[k] |-> !e_negative[k]);
  end

  // probabilities are at most 1.0, zero where not visible, and the first
  // visible block of a row is an active one
  for (genvar i = 0; i < LANES; i++) begin : g_lane
    a_first_active :
    assert property (p_valid && p_first[i] |-> p_active[i]);
    a_corr_bound :
    assert property (p_valid |-> p_corr[P_W*i+:P_W] <= P_ONE);
    a_inactive :
    assert property (p_valid && !p_active[i] |-> p_visible[BLOCK*i+:BLOCK] == 16'd0);
    for (genvar j = 0; j < BLOCK; j++) begin : g_pos
      a_p_bound :
      assert property (p_valid |-> p_value[P_W*(BLOCK*i+j)+:P_W] <= P_ONE);
      a_p_hidden :
      assert property (p_valid && !p_visible[BLOCK*i+j] |-> p_value[P_W*(BLOCK*i+j)+:P_W] == 0);
      a_p_zero :
      assert property (p_valid && p_zero[BLOCK*i+j] |-> p_visible[BLOCK*i+j] &&
                       (p_value[P_W*(BLOCK*i+j)+:P_W] == 0));
    end
  end

  // at most one update of a row's sum in flight
  logic [31:0] l_pending_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      l_pending_reg <= '0;
    end else begin
      if (sum_valid) l_pending_reg[sum_tag[4:0]] <= 1'b0;
      if (lreq_valid) l_pending_reg[lreq_tag[4:0]] <= 1'b1;
    end
  end

  a_l_single :
  assert property (lreq_valid |-> !l_pending_reg[lreq_tag[4:0]]);
  a_st_room :
  assert property (st_push |-> st_push_ready);

  // idle
  a_idle_quiet :
  assert property (softmax_idle |-> !p_valid && !st_valid && !lreq_valid && (a_count == 5'd0));
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> softmax_idle);

  // interesting cases
  c_rise :
  cover property (p_valid && p_ready && (p_active & ~p_first) != 8'd0 &&
                  p_corr[P_W-1:0] != P_ONE && p_corr[P_W-1:0] != 0);
  c_corr_zero :
  cover property (p_valid && p_ready && p_active[0] && !p_first[0] && p_corr[P_W-1:0] == 0);
  c_back_to_back :
  cover property (start && p_valid && p_ready);
  c_second_pass :
  cover property (p_valid && p_ready && p_pass);
  c_st_wait :
  cover property (st_valid && !st_ready);
  c_p_wait :
  cover property (p_valid && !p_ready);
  c_nan_row :
  cover property (st_valid && st_ready && st_nan != 16'd0);
  c_poison_drop :
  cover property (out_state == OUT_FULL && poison[o_job]);

endmodule

bind bmx_att_softmax bmx_att_softmax_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .poison(poison),
    .flush(flush),
    .sc_valid(sc_valid),
    .sc_ready(sc_ready),
    .sc_ctx(sc_ctx),
    .sc_pass(sc_pass),
    .sc_pos(sc_pos),
    .sc_score(sc_score),
    .sc_class(sc_class),
    .sc_visible(sc_visible),
    .sc_job_last(sc_job_last),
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
    .st_valid(st_valid),
    .st_ready(st_ready),
    .st_ctx(st_ctx),
    .st_m(st_m),
    .st_l(st_l),
    .st_seen(st_seen),
    .st_nan(st_nan),
    .softmax_idle(softmax_idle),
    .sc_job(job_reg[sc_ctx]),
    .o_job(u_gather.o_job_reg),
    .st_job(job_reg[st_head]),
    .a_count(u_collect.a_count_reg),
    .a_ctx(a_ctx),
    .a_pass(a_pass),
    .a_last(a_last),
    .take(u_collect.take),
    .a_drop(u_collect.a_drop),
    .xfer(xfer),
    .b_valid(b_valid),
    .start(start),
    .issuing(issuing),
    .out_state(u_gather.out_state_reg),
    .lreq_valid(u_gather.lreq_valid_reg),
    .lreq_tag(u_gather.lreq_tag_reg),
    .sum_valid(sum_valid),
    .sum_tag(sum_tag),
    .st_push(st_push),
    .st_push_ready(st_push_ready),
    .e_valid({
      u_issue.g_exp2[7].u_exp2.diff_valid,
      u_issue.g_exp2[6].u_exp2.diff_valid,
      u_issue.g_exp2[5].u_exp2.diff_valid,
      u_issue.g_exp2[4].u_exp2.diff_valid,
      u_issue.g_exp2[3].u_exp2.diff_valid,
      u_issue.g_exp2[2].u_exp2.diff_valid,
      u_issue.g_exp2[1].u_exp2.diff_valid,
      u_issue.g_exp2[0].u_exp2.diff_valid
    }),
    .e_kill({
      u_issue.g_exp2[7].u_exp2.diff_tag[5],
      u_issue.g_exp2[6].u_exp2.diff_tag[5],
      u_issue.g_exp2[5].u_exp2.diff_tag[5],
      u_issue.g_exp2[4].u_exp2.diff_tag[5],
      u_issue.g_exp2[3].u_exp2.diff_tag[5],
      u_issue.g_exp2[2].u_exp2.diff_tag[5],
      u_issue.g_exp2[1].u_exp2.diff_tag[5],
      u_issue.g_exp2[0].u_exp2.diff_tag[5]
    }),
    .e_negative({
      u_issue.g_exp2[7].u_exp2.diff[31] && (u_issue.g_exp2[7].u_exp2.diff[30:0] != 31'd0),
      u_issue.g_exp2[6].u_exp2.diff[31] && (u_issue.g_exp2[6].u_exp2.diff[30:0] != 31'd0),
      u_issue.g_exp2[5].u_exp2.diff[31] && (u_issue.g_exp2[5].u_exp2.diff[30:0] != 31'd0),
      u_issue.g_exp2[4].u_exp2.diff[31] && (u_issue.g_exp2[4].u_exp2.diff[30:0] != 31'd0),
      u_issue.g_exp2[3].u_exp2.diff[31] && (u_issue.g_exp2[3].u_exp2.diff[30:0] != 31'd0),
      u_issue.g_exp2[2].u_exp2.diff[31] && (u_issue.g_exp2[2].u_exp2.diff[30:0] != 31'd0),
      u_issue.g_exp2[1].u_exp2.diff[31] && (u_issue.g_exp2[1].u_exp2.diff[30:0] != 31'd0),
      u_issue.g_exp2[0].u_exp2.diff[31] && (u_issue.g_exp2[0].u_exp2.diff[30:0] != 31'd0)
    })
);

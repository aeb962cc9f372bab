`include "bmx_defs.vh"

module bmx_epi_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire [       `BMX_JOBS-1:0] poison,
    input wire                        flush,
    input wire                        ep_valid,
    input wire                        ep_ready,
    input wire                        seg_valid,
    input wire                        seg_ready,
    input wire                        wq_valid,
    input wire                        wq_ready,
    input wire [     `BMX_ADDR_W-1:0] wq_addr,
    input wire [`BMX_BURST_LEN_W-1:0] wq_len,
    input wire [      `BMX_JOB_W-1:0] wq_job,
    input wire                        wq_drop,
    input wire                        wd_valid,
    input wire                        wd_ready,
    input wire [     `BMX_DATA_W-1:0] wd_data,
    input wire [     `BMX_STRB_W-1:0] wd_strb,
    input wire                        st_done,
    input wire                        epi_idle,
    input wire                        word_use,
    input wire                        walk_take,
    input wire                        order_clash,
    input wire                        word_job_match,
    input wire                        first_en,
    input wire                        first_present,
    input wire                        second_en,
    input wire                        second_present,
    input wire                        pair_overlap,
    input wire [     `BMX_STAGE_AW:0] free_beats,
    input wire                        ring_write,
    input wire                        ring_write_live,
    input wire                        c_wait,
    input wire [                 7:0] vector_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // burst header handshake and shape
  a_wq_hold :
  assert property (wq_valid && !wq_ready |=> wq_valid || poison[$past(wq_job)]);
  a_wq_stable :
  assert property (wq_valid && !wq_ready && !poison[wq_job] ##1 wq_valid |-> $stable(
      wq_addr
  ) && $stable(
      wq_len
  ) && $stable(
      wq_job
  ) && $stable(
      wq_drop
  ));
  a_wq_aligned :
  assert property (wq_valid |-> wq_addr[4:0] == 5'd0);
  a_wq_page :
  assert property (wq_valid |-> ({1'b0, wq_addr[11:5]} + {4'd0, wq_len}) <= 8'd127);

  // beats leave in order once offered
  a_wd_hold :
  assert property (wd_valid && !wd_ready |=> wd_valid && $stable(wd_data) && $stable(wd_strb));
  a_wd_strobe :
  assert property (wd_valid |-> wd_strb != {`BMX_STRB_W{1'b0}});

  // every beat handed over is claimed by exactly one later header, and no
  // header claims a beat that has not been taken from staging
  int taken;
  int sent;
  int claimed;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      taken   <= 0;
      sent    <= 0;
      claimed <= 0;
    end else begin
      taken   <= taken + (walk_take ? 1 : 0);
      sent    <= sent + ((wd_valid && wd_ready) ? 1 : 0);
      claimed <= claimed + ((wq_valid && wq_ready) ? int'(wq_len) + 1 : 0);
    end
  end
  a_claim_taken :
  assert property (wq_valid |-> claimed + int'(wq_len) + 1 <= taken);
  a_sent_taken :
  assert property (sent <= taken);
  a_idle_claimed :
  assert property (epi_idle |-> claimed == sent && sent == taken);

  // a word entered at its latency never lands on a word already in flight
  a_order :
  assert property (!order_clash);

  // staging
  a_word_job :
  assert property (word_use |-> word_job_match);
  a_no_overwrite_first :
  assert property (first_en |-> !first_present);
  a_no_overwrite_second :
  assert property (second_en |-> !second_present);
  a_pair_disjoint :
  assert property (!pair_overlap);
  a_space :
  assert property (free_beats <= 9'd256);

  // c input ring and column vectors
  a_ring_no_overwrite :
  assert property (ring_write |-> !ring_write_live);
  a_vector_count :
  assert property (vector_count <= 8'd128);

  a_idle :
  assert property (epi_idle |-> !wq_valid && !wd_valid);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> epi_idle);

  c_ep_stall :
  cover property (ep_valid && !ep_ready);
  c_seg_stall :
  cover property (seg_valid && !seg_ready);
  c_full_burst :
  cover property (wq_valid && wq_ready && (wq_len == 4'd15));
  c_done :
  cover property (st_done);
  c_drop :
  cover property (wq_valid && wq_ready && wq_drop);
  c_header_late :
  cover property (wq_valid && wq_ready && !wq_drop && claimed + int'(wq_len) + 1 <= sent);
  c_c_wait :
  cover property (c_wait);

  // poison rising in the cycle of a header handshake or of a beat held by a full buffer
  logic [`BMX_JOBS-1:0] poison_last;
  always @(posedge clk) poison_last <= poison;
  c_poison_header :
  cover property (wq_valid && wq_ready && poison[wq_job] && !poison_last[wq_job]);
  c_poison_beat_held :
  cover property (wd_valid && !wd_ready && |(poison & ~poison_last));
  c_drop_before_beats :
  cover property (wq_valid && wq_ready && wq_drop &&
                  claimed + int'(wq_len) + 1 > sent + ((wd_valid && wd_ready) ? 1 : 0));

endmodule

bind bmx_epi bmx_epi_checker u_epi_checker (
    .clk(clk),
    .rst_n(rst_n),
    .poison(poison),
    .flush(flush),
    .ep_valid(ep_valid),
    .ep_ready(ep_ready),
    .seg_valid(seg_valid),
    .seg_ready(seg_ready),
    .wq_valid(wq_valid),
    .wq_ready(wq_ready),
    .wq_addr(wq_addr),
    .wq_len(wq_len),
    .wq_job(wq_job),
    .wq_drop(wq_drop),
    .wd_valid(wd_valid),
    .wd_ready(wd_ready),
    .wd_data(wd_data),
    .wd_strb(wd_strb),
    .st_done(st_done),
    .epi_idle(epi_idle),
    .word_use(u_word.word_use),
    .walk_take(u_burst.walk_take),
    .order_clash(u_pack.in_enter && !u_pack.in_steps && (u_pack.in_direct ?
        u_pack.meta_reg[u_pack.DIRECT_AT-1][u_pack.META_W-1] :
        u_pack.meta_reg[u_pack.CONVERT_AT-1][u_pack.META_W-1])),
    .word_job_match(u_word.ctx_job_reg[u_word.wh_ctx] == u_word.wh_job),
    .first_en(u_burst.first_en),
    .first_present(u_burst.present_reg[u_burst.first_slot]),
    .second_en(u_burst.second_en),
    .second_present(u_burst.present_reg[u_burst.second_slot]),
    .pair_overlap(u_burst.read_pending_reg && u_burst.read_pair_reg &&
        |(u_burst.first_bytes & u_burst.second_bytes)),
    .free_beats(free_beats),
    .ring_write(ring_write),
    .ring_write_live(u_word.ring_valid_reg[rw_addr[7:0]]),
    .c_wait(u_word.word_valid && u_word.ctx_active_reg[u_word.wh_ctx] && !u_word.wh_c_ready),
    .vector_count(u_segment.vector_count_reg)
);

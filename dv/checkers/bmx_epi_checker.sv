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
    input wire                        wd_valid,
    input wire                        wd_ready,
    input wire [     `BMX_DATA_W-1:0] wd_data,
    input wire [     `BMX_STRB_W-1:0] wd_strb,
    input wire                        wd_last,
    input wire                        st_done,
    input wire                        epi_idle,
    input wire                        word_use,
    input wire                        word_job_match,
    input wire                        first_en,
    input wire                        first_present,
    input wire                        second_en,
    input wire                        second_present,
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
  ));
  a_wq_aligned :
  assert property (wq_valid |-> wq_addr[4:0] == 5'd0);
  a_wq_page :
  assert property (wq_valid |-> ({1'b0, wq_addr[11:5]} + {4'd0, wq_len}) <= 8'd127);

  // beats leave in order once offered
  a_wd_hold :
  assert property (wd_valid && !wd_ready |=> wd_valid && $stable(
      wd_data
  ) && $stable(
      wd_strb
  ) && $stable(
      wd_last
  ));
  a_wd_strobe :
  assert property (wd_valid |-> wd_strb != {`BMX_STRB_W{1'b0}});

  // beats after accepted headers only
  int headers;
  int lasts;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      headers <= 0;
      lasts   <= 0;
    end else begin
      headers <= headers + ((wq_valid && wq_ready) ? 1 : 0);
      lasts   <= lasts + ((wd_valid && wd_ready && wd_last) ? 1 : 0);
    end
  end
  a_beat_after_header :
  assert property (wd_valid |-> headers > lasts);

  // staging
  a_word_job :
  assert property (word_use |-> word_job_match);
  a_no_overwrite_first :
  assert property (first_en |-> !first_present);
  a_no_overwrite_second :
  assert property (second_en |-> !second_present);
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
  c_c_wait :
  cover property (c_wait);

endmodule

bind bmx_epi bmx_epi_checker u_epi_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .poison         (poison),
    .flush          (flush),
    .ep_valid       (ep_valid),
    .ep_ready       (ep_ready),
    .seg_valid      (seg_valid),
    .seg_ready      (seg_ready),
    .wq_valid       (wq_valid),
    .wq_ready       (wq_ready),
    .wq_addr        (wq_addr),
    .wq_len         (wq_len),
    .wq_job         (wq_job),
    .wd_valid       (wd_valid),
    .wd_ready       (wd_ready),
    .wd_data        (wd_data),
    .wd_strb        (wd_strb),
    .wd_last        (wd_last),
    .st_done        (st_done),
    .epi_idle       (epi_idle),
    .word_use       (word_use),
    .word_job_match (ctx_job_reg[wh_ctx] == wh_job),
    .first_en       (u_burst.first_en),
    .first_present  (u_burst.present_reg[u_burst.first_slot]),
    .second_en      (u_burst.second_en),
    .second_present (u_burst.present_reg[u_burst.second_slot]),
    .free_beats     (free_beats),
    .ring_write     (ring_write),
    .ring_write_live(ring_valid_reg[rw_addr[7:0]]),
    .c_wait         (word_valid && ctx_active_reg[wh_ctx] && !wh_c_ready),
    .vector_count   (vector_count_reg)
);

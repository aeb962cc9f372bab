`include "bmx_defs.vh"

module bmx_axi_checker #(
    parameter int RD_BURSTS_PER_ID = `BMX_RD_BURSTS_PER_ID
) (
    input logic clk,
    input logic rst_n,

    input logic [       `BMX_ID_W-1:0] m_axi_arid,
    input logic [     `BMX_ADDR_W-1:0] m_axi_araddr,
    input logic [      `BMX_LEN_W-1:0] m_axi_arlen,
    input logic [ `BMX_AXI_SIZE_W-1:0] m_axi_arsize,
    input logic [`BMX_AXI_BURST_W-1:0] m_axi_arburst,
    input logic [`BMX_AXI_CACHE_W-1:0] m_axi_arcache,
    input logic [ `BMX_AXI_PROT_W-1:0] m_axi_arprot,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic [       `BMX_ID_W-1:0] m_axi_rid,
    input logic [     `BMX_DATA_W-1:0] m_axi_rdata,
    input logic [     `BMX_RESP_W-1:0] m_axi_rresp,
    input logic                        m_axi_rlast,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,
    input logic [       `BMX_ID_W-1:0] m_axi_awid,
    input logic [     `BMX_ADDR_W-1:0] m_axi_awaddr,
    input logic [      `BMX_LEN_W-1:0] m_axi_awlen,
    input logic [ `BMX_AXI_SIZE_W-1:0] m_axi_awsize,
    input logic [`BMX_AXI_BURST_W-1:0] m_axi_awburst,
    input logic [`BMX_AXI_CACHE_W-1:0] m_axi_awcache,
    input logic [ `BMX_AXI_PROT_W-1:0] m_axi_awprot,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic [     `BMX_DATA_W-1:0] m_axi_wdata,
    input logic [     `BMX_STRB_W-1:0] m_axi_wstrb,
    input logic                        m_axi_wlast,
    input logic                        m_axi_wvalid,
    input logic                        m_axi_wready,
    input logic [       `BMX_ID_W-1:0] m_axi_bid,
    input logic [     `BMX_RESP_W-1:0] m_axi_bresp,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_bready,

    input logic                        rq_valid,
    input logic                        rq_ready,
    input logic [     `BMX_ADDR_W-1:0] rq_addr,
    input logic [    `BMX_BYTES_W-1:0] rq_bytes,
    input logic [      `BMX_JOB_W-1:0] rq_job,
    input logic [       `BMX_JOBS-1:0] poison,
    input logic [     `BMX_DEST_W-1:0] rq_dest,
    input logic [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    input logic [    `BMX_PITCH_W-1:0] rq_pitch,
    input logic [`BMX_HALF_BANK_W-1:0] rq_wrap_bank,
    input logic                        dq_valid,
    input logic                        dq_ready,
    input logic [     `BMX_ADDR_W-1:0] dq_addr,
    input logic [    `BMX_BYTES_W-1:0] dq_bytes,
    input logic [`BMX_DEST_ADDR_W-1:0] dq_dest_addr,

    input logic rw_valid,
    input logic rdone_valid,
    input logic [`BMX_JOB_W-1:0] rdone_job,
    input logic [`BMX_DEST_W-1:0] rdone_dest,
    input logic rerr_valid,
    input logic [`BMX_DEST_W-1:0] rerr_dest,
    input logic [`BMX_JOB_W-1:0] rerr_job,
    input logic [`BMX_RESP_W-1:0] rerr_resp,

    input logic                        wq_valid,
    input logic                        wq_ready,
    input logic [     `BMX_ADDR_W-1:0] wq_addr,
    input logic [`BMX_BURST_LEN_W-1:0] wq_len,
    input logic [      `BMX_JOB_W-1:0] wq_job,
    input logic                        wq_drop,
    input logic                        wd_valid,
    input logic                        wd_ready,
    input logic [       `BMX_JOBS-1:0] wr_pending,
    input logic                        wdone_valid,
    input logic [      `BMX_JOB_W-1:0] wdone_job,
    input logic                        rec_valid,
    input logic                        rec_ready,
    input logic [     `BMX_ADDR_W-1:0] rec_addr,
    input logic                        rec_done_valid,

    input logic axi_idle
);

  localparam IDS = `BMX_RD_IDS;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // quiet during reset
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
      else $error("axi: channel active in reset");
      assert (!rq_ready && !dq_ready && !wq_ready && !wd_ready && !rec_ready)
      else $error("axi: request port ready in reset");
      assert (!rw_valid && !rdone_valid && !wdone_valid && !rec_done_valid)
      else $error("axi: completion in reset");
    end
  end

  // handshake stability, master side
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // handshake stability, memory side
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(
      m_axi_rid
  ) && $stable(
      m_axi_rdata
  ) && $stable(
      m_axi_rresp
  ) && $stable(
      m_axi_rlast
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bresp
  ) && $stable(
      m_axi_bid
  ));

  // request and header ports hold their payload; a request of a poisoned job may be withdrawn
  a_rq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_valid && !rq_ready |=> (rq_valid && $stable(
      rq_addr
  ) && $stable(
      rq_bytes
  ) && $stable(
      rq_dest_addr
  )) || poison[$past(
      rq_job
  )]);

  a_rq_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_valid |-> rq_bytes != 13'd0 && rq_bytes <= 13'd4096);

  a_dq_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_valid |-> dq_bytes != 13'd0 && dq_bytes <= 13'd4096);

  // burst rules
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == `BMX_AXI_SIZE_32B && m_axi_arburst == `BMX_AXI_BURST_INCR &&
      m_axi_araddr[4:0] == 5'd0 && m_axi_arlen < 8'd16 && m_axi_arcache == 4'b0011 &&
      m_axi_arprot == 3'b000);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> {1'b0, m_axi_araddr[11:5]} + m_axi_arlen < 9'd128);

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awsize == `BMX_AXI_SIZE_32B && m_axi_awburst == `BMX_AXI_BURST_INCR &&
      m_axi_awaddr[4:0] == 5'd0 && m_axi_awlen < 8'd16 && m_axi_awid == '0 &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:5]} + m_axi_awlen < 9'd128);

  a_wq_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_valid |-> wq_addr[4:0] == 5'd0 && {1'b0, wq_addr[11:5]} + {4'd0, wq_len} < 8'd128);

  a_rec_align :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_addr[4:0] == 5'd0);

  // outstanding reads per id and in all
  int read_out[IDS];
  int read_total;
  int write_out;
  int write_beats;
  int write_lens[$];
  int data_lens[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_out[i]) read_out[i] <= 0;
      read_total <= 0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        read_out[i] <= read_out[i] + ((ar_fire && m_axi_arid == i) ? 1 : 0) -
            ((r_fire && m_axi_rlast && m_axi_rid == i) ? 1 : 0);
      end
      read_total <= read_total + (ar_fire ? 1 : 0) - ((r_fire && m_axi_rlast) ? 1 : 0);
      if (r_fire) begin
        assert (read_out[m_axi_rid] > 0)
        else $error("axi: read beat on id %0d with nothing outstanding", m_axi_rid);
      end
    end
  end

  a_read_id_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> read_out[m_axi_arid] < RD_BURSTS_PER_ID);

  a_read_total_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_total <= `BMX_RD_IDS * RD_BURSTS_PER_ID);

  // write bursts outstanding, and beats per burst against the address in order
  always @(posedge clk) begin
    if (!rst_n) begin
      write_out   <= 0;
      write_beats <= 0;
      write_lens.delete();
      data_lens.delete();
    end else begin
      write_out <= write_out + (aw_fire ? 1 : 0) - (b_fire ? 1 : 0);
      if (b_fire) begin
        assert (write_out > 0)
        else $error("axi: write response with nothing outstanding");
      end
      if (aw_fire) write_lens.push_back(int'(m_axi_awlen) + 1);
      if (w_fire) begin
        assert (write_beats < 16)
        else $error("axi: write burst longer than 16 beats");
        if (m_axi_wlast) begin
          data_lens.push_back(write_beats + 1);
          write_beats <= 0;
        end else begin
          write_beats <= write_beats + 1;
        end
      end
      if (write_lens.size() > 0 && data_lens.size() > 0) begin
        assert (write_lens[0] == data_lens[0])
        else $error("axi: %0d data beats for a %0d beat burst", data_lens[0], write_lens[0]);
        void'(write_lens.pop_front());
        void'(data_lens.pop_front());
      end
    end
  end

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) write_out <= `BMX_WR_BURSTS);

  // pending flag follows the header of a burst that is written
  a_wr_pending_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_valid && wq_ready && !wq_drop |=> wr_pending[$past(
      wq_job
  )]);

  // a data address is issued, or a dropped burst is discarded, only once every
  // beat of it has entered the buffer, the last one at the latest in the same
  // cycle (the address leaves a cycle later); beats and headers are counted
  // here from the ports, apart from the two issue events
  int beats_in;
  int beats_out;
  int beats_claimed;
  int beats_headed;
  int header_beats  [$];
  bit header_drops  [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_in      <= 0;
      beats_out     <= 0;
      beats_claimed <= 0;
      beats_headed  <= 0;
      header_beats.delete();
      header_drops.delete();
    end else begin
      if (wd_valid && wd_ready) beats_in <= beats_in + 1;
      if (u_wr.buf_read) beats_out <= beats_out + 1;
      if (wq_valid && wq_ready) begin
        beats_headed <= beats_headed + int'(wq_len) + 1;
        header_beats.push_back(int'(wq_len) + 1);
        header_drops.push_back(wq_drop);
      end
      if (u_wr.issue_data || u_wr.discard) begin
        if (header_beats.size() == 0) begin
          $error("axi: burst issued with no header");
        end else begin
          assert (beats_claimed + header_beats[0] <= beats_in + ((wd_valid && wd_ready) ? 1 : 0))
          else
            $error(
                "axi: burst of %0d beats leaves with %0d of them buffered",
                header_beats[0],
                beats_in - beats_claimed
            );
          assert (header_drops[0] == u_wr.drop_data)
          else $error("axi: drop flag lost between header and issue");
          beats_claimed <= beats_claimed + header_beats[0];
          void'(header_beats.pop_front());
          void'(header_drops.pop_front());
        end
      end
    end
  end

  // the buffer never holds more beats than it has
  a_buffer_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) beats_in - beats_out <= 32);

  // internal queues
  for (genvar g = 0; g < IDS; g++) begin : g_ctx
    a_ctx_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_rd_data.g_id[g].u_ctx.s_valid |-> u_rd_data.g_id[g].u_ctx.s_ready);
    a_ctx_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_rd_data.g_id[g].u_ctx.m_ready |-> u_rd_data.g_id[g].u_ctx.m_valid);
    a_count_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_rd_issue.g_slot[g].count_reg <= RD_BURSTS_PER_ID);
    c_trunc_spent :
    cover property (@(posedge clk) disable iff (!rst_n) u_rd_data.g_id[g].trunc_spent);
  end

  a_beat_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> !(u_rd_data.s1_valid_reg && !u_rd_data.beat_go));

  // rready drops for exactly one cycle after a beat that completes two words
  a_rready_low :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_rready |-> $past(
      u_rd_data.beat_go && u_rd_data.double
  ));

  a_queue_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rd_issue.u_queue.m_ready |-> u_rd_issue.u_queue.m_valid);

  a_hdr_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) u_wr.u_hdr.m_ready |-> u_wr.u_hdr.m_valid);

  a_worder_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_wr.u_worder.s_valid |-> u_wr.u_worder.s_ready);

  a_worder_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_wr.u_worder.m_ready |-> u_wr.u_worder.m_valid);

  a_border_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_wr.u_border.s_valid |-> u_wr.u_border.s_ready);

  a_border_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> u_wr.u_border.m_valid);

  a_wout_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) u_wr.u_wout.s_valid |-> u_wr.u_wout.s_ready);

  a_buffer_limit :
  assert property (@(posedge clk) disable iff (!rst_n) u_wr.buf_count_reg <= 6'd32);

  a_buffer_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_wr.buf_read |-> u_wr.buf_count_reg != 6'd0);

  a_buffer_claim :
  assert property (@(posedge clk) disable iff (!rst_n) u_wr.unclaimed_reg <= u_wr.buf_count_reg);

  // one completion per request, one response per data burst, and the
  // pending flag of a tag exactly while one of its bursts waits for it
  int requests_open;
  int bursts_open[`BMX_JOBS];

  always @(posedge clk) begin
    if (!rst_n) begin
      requests_open <= 0;
      foreach (bursts_open[j]) bursts_open[j] <= 0;
    end else begin
      requests_open <= requests_open + ((rq_valid && rq_ready) ? 1 : 0) +
          ((dq_valid && dq_ready) ? 1 : 0) - (rdone_valid ? 1 : 0);
      for (int j = 0; j < `BMX_JOBS; j++) begin
        bursts_open[j] <= bursts_open[j] + ((wq_valid && wq_ready && !wq_drop && wq_job == j) ? 1 : 0) -
            ((wdone_valid && wdone_job == j) ? 1 : 0);
      end
    end
  end

  a_rdone_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rdone_valid |-> requests_open > 0);

  a_wdone_owed :
  assert property (@(posedge clk) disable iff (!rst_n) wdone_valid |-> bursts_open[wdone_job] > 0);

  for (genvar j = 0; j < `BMX_JOBS; j++) begin : g_pending
    a_pending_bursts :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_pending[j] == ((bursts_open[j] - ((wdone_valid && wdone_job == j) ? 1 : 0)) != 0));
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_idle |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && read_total == 0 &&
      write_out == 0);

  // error beats: a beat reaches the beat stage at most two cycles after its
  // handshake, and an error there is reported in the next cycle unless its
  // request was cut short by poison
  a_beat_stage :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> ##[1:2] u_rd_data.beat_go);
  logic [`BMX_RESP_W+`BMX_JOB_W+`BMX_DEST_W-1:0] beat_q;

  always @(posedge clk) begin
    beat_q <= {u_rd_data.s1_resp_reg, u_rd_data.beat_job, u_rd_data.beat_dest};
  end

  a_rerr_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_rd_data.beat_go && u_rd_data.s1_resp_reg[1] && !u_rd_data.truncated |=>
      rerr_valid && {rerr_resp, rerr_job, rerr_dest} == beat_q);
  a_rerr_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rerr_valid |-> $past(
      u_rd_data.beat_go && u_rd_data.s1_resp_reg[1]
  ));

  // poison: no request of a tag is newly presented once its poison has been
  // high two cycles back, and a cancelled write burst waits for every response
  logic [`BMX_JOBS-1:0] poison_q1;
  logic [`BMX_JOBS-1:0] poison_q2;
  logic [`BMX_JOB_W-1:0] ar_job_q;
  logic ar_host_q;
  logic [`BMX_JOB_W-1:0] aw_job_q;
  logic aw_data_q;
  logic ar_held_q;
  logic aw_held_q;

  always @(posedge clk) begin
    poison_q1 <= poison;
    poison_q2 <= poison_q1;
    ar_held_q <= m_axi_arvalid && !m_axi_arready;
    aw_held_q <= m_axi_awvalid && !m_axi_awready;
    if (u_rd_issue.pick) begin
      ar_job_q  <= u_rd_issue.pick_ctx[u_rd_issue.C_JOB+:`BMX_JOB_W];
      ar_host_q <= u_rd_issue.pick_ctx[u_rd_issue.C_DEST+:`BMX_DEST_W] == `BMX_DEST_DESC;
    end
    if (u_wr.issue) begin
      aw_job_q  <= u_wr.hdr_job;
      aw_data_q <= u_wr.issue_data;
    end
  end

  wire ar_new = m_axi_arvalid && !ar_held_q;
  wire aw_new = m_axi_awvalid && !aw_held_q;

  a_poisoned_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_new && !ar_host_q |-> !poison_q2[ar_job_q]);
  a_poisoned_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_new && aw_data_q |-> !poison_q2[aw_job_q]);
  a_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_wr.cancel_data |-> u_wr.poison[u_wr.hdr_job] && !u_wr.hdr_drop && write_out == 0 &&
      !b_fire);

  // coverage
  c_double :
  cover property (@(posedge clk) disable iff (!rst_n) u_rd_data.beat_go && u_rd_data.double);
  c_trunc :
  cover property (@(posedge clk) disable iff (!rst_n) |u_rd_issue.trunc);
  c_page_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_fire && {1'b0, m_axi_araddr[11:5]} + m_axi_arlen == 9'd127 && m_axi_arlen != 8'd15);
  c_id_full :
  cover property (@(posedge clk) disable iff (!rst_n) read_out[0] == RD_BURSTS_PER_ID);
  c_write_full :
  cover property (@(posedge clk) disable iff (!rst_n) write_out == `BMX_WR_BURSTS);
  c_record_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) u_wr.issue_rec && u_wr.hdr_whole);
  c_beats_ahead :
  cover property (@(posedge clk) disable iff (!rst_n)
      wq_valid && wq_ready && beats_in >= beats_headed + int'(wq_len) + 1);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) u_wr.drop_data);
  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) u_wr.cancel_data);
  c_rerr :
  cover property (@(posedge clk) disable iff (!rst_n) rerr_valid);

endmodule

bind bmx_axi bmx_axi_checker #(.RD_BURSTS_PER_ID(RD_BURSTS_PER_ID)) u_checker (.*);

`include "bmx_defs.vh"

module bmx_axi_formal (
    input wire clk,
    input wire rst_n,

    input wire                   m_axi_arready,
    input wire [`BMX_DATA_W-1:0] m_axi_rdata,
    input wire [            1:0] m_axi_rresp,
    input wire                   m_axi_rvalid,
    input wire [            1:0] r_pick,
    input wire                   m_axi_awready,
    input wire                   m_axi_wready,
    input wire [            1:0] m_axi_bresp,
    input wire                   m_axi_bvalid,

    input wire                        rq_valid,
    input wire [     `BMX_ADDR_W-1:0] rq_addr,
    input wire [                12:0] rq_bytes,
    input wire [      `BMX_JOB_W-1:0] rq_job,
    input wire [     `BMX_DEST_W-1:0] rq_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    input wire [                 4:0] rq_pitch,
    input wire [                 2:0] rq_wrap_bank,
    input wire                        dq_valid,
    input wire [     `BMX_ADDR_W-1:0] dq_addr,
    input wire [`BMX_DEST_ADDR_W-1:0] dq_dest_addr,

    input wire                   wq_valid,
    input wire [`BMX_ADDR_W-1:0] wq_addr,
    input wire [            3:0] wq_len,
    input wire [ `BMX_JOB_W-1:0] wq_job,
    input wire                   wq_drop,
    input wire                   wd_valid,
    input wire [`BMX_DATA_W-1:0] wd_data,
    input wire [`BMX_STRB_W-1:0] wd_strb,
    input wire                   rec_valid,
    input wire [`BMX_ADDR_W-1:0] rec_addr,
    input wire [`BMX_DATA_W-1:0] rec_data,

    input wire [`BMX_JOBS-1:0] poison
);

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam ID_W = `BMX_ID_W;
  localparam DEST_W = `BMX_DEST_W;
  localparam DEST_AW = `BMX_DEST_ADDR_W;
  localparam BURSTS = 4;
  localparam REQS = 2;

  wire [       ID_W-1:0] m_axi_arid;
  wire [`BMX_ADDR_W-1:0] m_axi_araddr;
  wire [ `BMX_LEN_W-1:0] m_axi_arlen;
  wire [            2:0] m_axi_arsize;
  wire [            1:0] m_axi_arburst;
  wire [            3:0] m_axi_arcache;
  wire [            2:0] m_axi_arprot;
  wire                   m_axi_arvalid;
  wire                   m_axi_rready;
  wire [       ID_W-1:0] m_axi_rid;
  wire                   m_axi_rlast;
  wire [       ID_W-1:0] m_axi_awid;
  wire [`BMX_ADDR_W-1:0] m_axi_awaddr;
  wire [ `BMX_LEN_W-1:0] m_axi_awlen;
  wire [            2:0] m_axi_awsize;
  wire [            1:0] m_axi_awburst;
  wire [            3:0] m_axi_awcache;
  wire [            2:0] m_axi_awprot;
  wire                   m_axi_awvalid;
  wire [`BMX_DATA_W-1:0] m_axi_wdata;
  wire [`BMX_STRB_W-1:0] m_axi_wstrb;
  wire                   m_axi_wlast;
  wire                   m_axi_wvalid;
  wire                   m_axi_bready;
  wire                   rq_ready;
  wire                   dq_ready;
  wire                   rw_valid;
  wire [     DEST_W-1:0] rw_dest;
  wire [    DEST_AW-1:0] rw_addr;
  wire [      JOB_W-1:0] rw_job;
  wire [`BMX_DATA_W-1:0] rw_data;
  wire                   rdone_valid;
  wire [     DEST_W-1:0] rdone_dest;
  wire [    DEST_AW-1:0] rdone_addr;
  wire [      JOB_W-1:0] rdone_job;
  wire [            1:0] rdone_resp;
  wire                   rerr_valid;
  wire [     DEST_W-1:0] rerr_dest;
  wire [      JOB_W-1:0] rerr_job;
  wire [            1:0] rerr_resp;
  wire                   wq_ready;
  wire                   wd_ready;
  wire [       JOBS-1:0] wr_pending;
  wire                   wdone_valid;
  wire [      JOB_W-1:0] wdone_job;
  wire [            1:0] wdone_resp;
  wire                   rec_ready;
  wire                   rec_done_valid;
  wire [            1:0] rec_done_resp;
  wire                   axi_idle;

  bmx_axi dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     ({ID_W{1'b0}}),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .rq_valid      (rq_valid),
      .rq_ready      (rq_ready),
      .rq_addr       (rq_addr),
      .rq_bytes      (rq_bytes),
      .rq_job        (rq_job),
      .rq_dest       (rq_dest),
      .rq_dest_addr  (rq_dest_addr),
      .rq_pitch      (rq_pitch),
      .rq_wrap_bank  (rq_wrap_bank),
      .dq_valid      (dq_valid),
      .dq_ready      (dq_ready),
      .dq_addr       (dq_addr),
      .dq_bytes      (13'd64),
      .dq_dest_addr  (dq_dest_addr),
      .rw_valid      (rw_valid),
      .rw_dest       (rw_dest),
      .rw_addr       (rw_addr),
      .rw_job        (rw_job),
      .rw_data       (rw_data),
      .rdone_valid   (rdone_valid),
      .rdone_dest    (rdone_dest),
      .rdone_addr    (rdone_addr),
      .rdone_job     (rdone_job),
      .rdone_resp    (rdone_resp),
      .rerr_valid    (rerr_valid),
      .rerr_dest     (rerr_dest),
      .rerr_job      (rerr_job),
      .rerr_resp     (rerr_resp),
      .wq_valid      (wq_valid),
      .wq_ready      (wq_ready),
      .wq_addr       (wq_addr),
      .wq_len        (wq_len),
      .wq_job        (wq_job),
      .wq_drop       (wq_drop),
      .wd_valid      (wd_valid),
      .wd_ready      (wd_ready),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .wr_pending    (wr_pending),
      .wdone_valid   (wdone_valid),
      .wdone_job     (wdone_job),
      .wdone_resp    (wdone_resp),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_addr      (rec_addr),
      .rec_data      (rec_data),
      .rec_done_valid(rec_done_valid),
      .rec_done_resp (rec_done_resp),
      .poison        (poison),
      .axi_idle      (axi_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  integer i;

  wire read_idle = dut.issue_idle && dut.data_idle;
  wire write_idle = dut.write_idle;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire rq_fire = rq_valid && rq_ready;
  wire dq_fire = dq_valid && dq_ready;
  wire wq_fire = wq_valid && wq_ready;
  wire wd_fire = wd_valid && wd_ready;
  wire rec_fire = rec_valid && rec_ready;

`ifdef FORMAL_READ
  // requests: two in flight, short runs, held until taken
  reg [REQS-1:0] req_valid_reg;
  reg [DEST_W-1:0] req_dest_reg[0:REQS-1];
  reg [DEST_AW-1:0] req_addr_reg[0:REQS-1];
  reg [JOB_W-1:0] req_job_reg[0:REQS-1];
  reg [REQS-1:0] req_match;
  reg rq_held_reg;
  reg dq_held_reg;
  reg [`BMX_ADDR_W-1:0] rq_addr_reg;
  reg [12:0] rq_bytes_reg;
  reg [DEST_W-1:0] rq_dest_reg;
  reg [DEST_AW-1:0] rq_dest_addr_reg;
  reg [JOB_W-1:0] rq_job_reg;
  reg [4:0] rq_pitch_reg;
  reg [`BMX_ADDR_W-1:0] dq_addr_reg;
  reg [DEST_AW-1:0] dq_dest_addr_reg;
  reg [JOBS-1:0] poison_reg;

  wire [1:0] req_count = {1'b0, req_valid_reg[0]} + {1'b0, req_valid_reg[1]};

  always @(*) begin
    for (i = 0; i < REQS; i = i + 1) begin
      req_match[i] = req_valid_reg[i] && req_dest_reg[i] == rdone_dest &&
                     req_addr_reg[i] == rdone_addr && req_job_reg[i] == rdone_job;
    end
  end

  wire [REQS-1:0] req_hit = req_match[0] ? 2'b01 : req_match[1] ? 2'b10 : 2'b00;
  // a request of a poisoned job may be dropped, so it is forgotten once the
  // port is idle
  reg  [REQS-1:0] req_dropped;

  always @(*) begin
    for (i = 0; i < REQS; i = i + 1) begin
      req_dropped[i] = read_idle && req_dest_reg[i] != `BMX_DEST_DESC &&
                       (poison[req_job_reg[i]] || poison_reg[req_job_reg[i]]);
    end
  end

  wire [REQS-1:0] req_left = req_valid_reg & ~(rdone_valid ? req_hit : 2'b00) & ~req_dropped;
  wire req_free = req_left[0] ? 1'b1 : 1'b0;
  wire [JOB_W-1:0] new_job = rq_fire ? rq_job : {JOB_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= {REQS{1'b0}};
    end else begin
      req_valid_reg <= req_left;
      if (rq_fire || dq_fire) begin
        req_valid_reg[req_free] <= 1'b1;
        req_dest_reg[req_free]  <= rq_fire ? rq_dest : `BMX_DEST_DESC;
        req_addr_reg[req_free]  <= rq_fire ? rq_dest_addr : dq_dest_addr;
        req_job_reg[req_free]   <= new_job;
      end
    end
  end

  always @(posedge clk) begin
    rq_held_reg      <= rst_n && rq_valid && !rq_ready;
    dq_held_reg      <= rst_n && dq_valid && !dq_ready;
    rq_addr_reg      <= rq_addr;
    rq_bytes_reg     <= rq_bytes;
    rq_dest_reg      <= rq_dest;
    rq_dest_addr_reg <= rq_dest_addr;
    rq_job_reg       <= rq_job;
    rq_pitch_reg     <= rq_pitch;
    dq_addr_reg      <= dq_addr;
    dq_dest_addr_reg <= dq_dest_addr;
    poison_reg       <= poison;
  end

  always @(*) begin
    if (rst_n) begin
      assume (!(rq_valid && dq_valid));
      assume (!(rq_valid || dq_valid) || req_count != 2'd2);
      assume (!rq_valid || (rq_bytes != 13'd0 && rq_bytes <= 13'd64));
      assume (!rq_valid || rq_pitch == 5'd0);
      assume (!rq_valid || (rq_dest != `BMX_DEST_DESC && rq_dest <= `BMX_DEST_VECTOR));
      assume (!dq_valid || dq_addr[5:0] == 6'd0);
      // poison only grows until every tag is clean again
      assume ((poison_reg & ~poison) == {JOBS{1'b0}} || read_idle);
    end
    if (rst_n && !init_reg) begin
      assume (!rq_held_reg || (rq_valid && rq_addr == rq_addr_reg && rq_bytes == rq_bytes_reg &&
                               rq_dest == rq_dest_reg && rq_dest_addr == rq_dest_addr_reg &&
                               rq_job == rq_job_reg && rq_pitch == rq_pitch_reg));
      assume (!dq_held_reg || (dq_valid && dq_addr == dq_addr_reg &&
                               dq_dest_addr == dq_dest_addr_reg));
    end
  end

  // memory: read bursts answered in order within an id, across ids in any order
  reg [BURSTS-1:0] ar_valid_reg;
  reg [ID_W-1:0] ar_id_reg[0:BURSTS-1];
  reg [3:0] ar_len_reg[0:BURSTS-1];
  reg [3:0] ar_sent_reg[0:BURSTS-1];
  reg r_held_reg;
  reg [ID_W-1:0] rid_reg;
  reg [1:0] rresp_reg;
  reg [1:0] pick_reg;
  reg [BURSTS-1:0] older_same;
  reg [1:0] ar_count;

  always @(*) begin
    for (i = 0; i < BURSTS; i = i + 1) begin
      older_same[i] = (i < r_pick) && ar_valid_reg[i] && ar_id_reg[i] == ar_id_reg[r_pick];
    end
    ar_count = ar_valid_reg[0] + ar_valid_reg[1] + ar_valid_reg[2] + ar_valid_reg[3];
  end

  assign m_axi_rid   = ar_id_reg[r_pick];
  assign m_axi_rlast = ar_sent_reg[r_pick] == ar_len_reg[r_pick];

  wire r_done = r_fire && m_axi_rlast;
  reg [BURSTS-1:0] ar_left;
  reg [ID_W-1:0] left_id[0:BURSTS-1];
  reg [3:0] left_len[0:BURSTS-1];
  reg [3:0] left_sent[0:BURSTS-1];
  integer k;

  // remove a finished burst and close the gap, keeping issue order
  always @(*) begin
    k = 0;
    ar_left = {BURSTS{1'b0}};
    for (i = 0; i < BURSTS; i = i + 1) begin
      left_id[i]   = {ID_W{1'b0}};
      left_len[i]  = 4'd0;
      left_sent[i] = 4'd0;
    end
    for (i = 0; i < BURSTS; i = i + 1) begin
      if (ar_valid_reg[i] && !(r_done && i == r_pick)) begin
        ar_left[k] = 1'b1;
        left_id[k] = ar_id_reg[i];
        left_len[k] = ar_len_reg[i];
        left_sent[k] = ar_sent_reg[i] + ((r_fire && i == r_pick) ? 4'd1 : 4'd0);
        k = k + 1;
      end
    end
  end

  wire [2:0] left_count = ar_left[0] + ar_left[1] + ar_left[2] + ar_left[3];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= {BURSTS{1'b0}};
    end else begin
      ar_valid_reg <= ar_left;
      for (i = 0; i < BURSTS; i = i + 1) begin
        ar_id_reg[i]   <= left_id[i];
        ar_len_reg[i]  <= left_len[i];
        ar_sent_reg[i] <= left_sent[i];
      end
      if (ar_fire) begin
        ar_valid_reg[left_count[1:0]] <= 1'b1;
        ar_id_reg[left_count[1:0]]    <= m_axi_arid;
        ar_len_reg[left_count[1:0]]   <= m_axi_arlen[3:0];
        ar_sent_reg[left_count[1:0]]  <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    r_held_reg <= rst_n && m_axi_rvalid && !m_axi_rready;
    rid_reg    <= m_axi_rid;
    rresp_reg  <= m_axi_rresp;
    pick_reg   <= r_pick;
  end

  always @(*) begin
    if (rst_n) begin
      assume (!m_axi_arready || ar_count != 2'd3 || !ar_valid_reg[3]);
      assume (!m_axi_rvalid || (ar_valid_reg[r_pick] && older_same == {BURSTS{1'b0}}));
    end
    if (rst_n && !init_reg) begin
      assume (!r_held_reg || (m_axi_rvalid && r_pick == pick_reg && m_axi_rresp == rresp_reg));
    end
  end

  // cycles that a request has waited with every issued burst answered
  reg [4:0] wait_reg;
  wire starved = req_valid_reg != {REQS{1'b0}} && ar_valid_reg == {BURSTS{1'b0}} &&
                 !m_axi_arvalid && !rdone_valid && poison == {JOBS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || !starved) begin
      wait_reg <= 5'd0;
    end else if (wait_reg != 5'd31) begin
      wait_reg <= wait_reg + 5'd1;
    end
  end

`else
  // memory: write responses only for issued bursts (the memory may answer
  // before the last beat, which only widens what is checked)
  reg [3:0] aw_out_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_out_reg <= 4'd0;
    end else begin
      aw_out_reg <= aw_out_reg + {3'd0, aw_fire} - {3'd0, b_fire};
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!m_axi_bvalid || aw_out_reg != 4'd0);
    end
  end

  // epilogue: one burst at a time, its beats after its header
  reg [4:0] beats_owed_reg;
  reg wq_held_reg;
  reg [`BMX_ADDR_W-1:0] wq_addr_reg;
  reg [3:0] wq_len_reg;
  reg [JOB_W-1:0] wq_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats_owed_reg <= 5'd0;
    end else begin
      beats_owed_reg <= beats_owed_reg + (wq_fire ? {1'b0, wq_len} + 5'd1 : 5'd0) - {4'd0, wd_fire};
    end
    wq_held_reg <= rst_n && wq_valid && !wq_ready;
    wq_addr_reg <= wq_addr;
    wq_len_reg  <= wq_len;
    wq_job_reg  <= wq_job;
  end

  // host: one record at a time, held until taken
  reg rec_out_reg;
  reg rec_held_reg;
  reg [`BMX_ADDR_W-1:0] rec_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_out_reg <= 1'b0;
    end else if (rec_fire) begin
      rec_out_reg <= 1'b1;
    end else if (rec_done_valid) begin
      rec_out_reg <= 1'b0;
    end
    rec_held_reg <= rst_n && rec_valid && !rec_ready;
    rec_addr_reg <= rec_addr;
  end

  always @(*) begin
    if (rst_n) begin
      assume (!wq_valid || beats_owed_reg == 5'd0);
      assume (!wq_valid || !wq_drop);
      assume (!wq_valid || wq_len <= 4'd3);
      assume (!wq_valid || (wq_addr[4:0] == 5'd0 && wq_addr[11:5] <= 7'd124));
      assume (!wd_valid || beats_owed_reg != 5'd0);
      assume (!rec_valid || (!rec_out_reg && rec_addr[4:0] == 5'd0));
    end
    if (rst_n && !init_reg) begin
      assume (!wq_held_reg || (wq_valid && wq_addr == wq_addr_reg && wq_len == wq_len_reg &&
                               wq_job == wq_job_reg));
      assume (!rec_held_reg || (rec_valid && rec_addr == rec_addr_reg));
    end
  end

  // write bursts of each tag between header and response
  reg [3:0] writes_reg[0:JOBS-1];
  wire write_cancel = dut.u_wr.cancel_data;
  wire [JOB_W-1:0] cancel_job = dut.u_wr.hdr_job;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < JOBS; i = i + 1) begin
        writes_reg[i] <= 4'd0;
      end
    end else begin
      for (i = 0; i < JOBS; i = i + 1) begin
        writes_reg[i] <= writes_reg[i] + {3'd0, wq_fire && wq_job == i} -
                         {3'd0, wdone_valid && wdone_job == i};
      end
    end
  end

`endif

`ifdef FORMAL_READ
  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // every read completion belongs to an open request, and each request
      // gets one within a bound once its bursts are answered
      a_rdone_owed : assert (!rdone_valid || req_hit != {REQS{1'b0}});
      // an error beat is reported for an open request and with an error code
      a_rerr_owed :
      assert (!rerr_valid || ((req_valid_reg[0] && req_dest_reg[0] == rerr_dest &&
                                req_job_reg[0] == rerr_job) ||
                               (req_valid_reg[1] && req_dest_reg[1] == rerr_dest &&
                                req_job_reg[1] == rerr_job)));
      a_rerr_resp : assert (!rerr_valid || rerr_resp[1]);
      a_rw_owed :
      assert (!rw_valid || (req_valid_reg[0] && req_dest_reg[0] == rw_dest) ||
                          (req_valid_reg[1] && req_dest_reg[1] == rw_dest));
      a_read_idle : assert (!read_idle || (req_valid_reg & ~req_dropped) == {REQS{1'b0}});
      a_read_progress : assert (wait_reg < 5'd4);
    end
  end
`else
  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // every write burst gets one response, and the record its own
      a_wdone_owed : assert (!wdone_valid || writes_reg[wdone_job] != 4'd0);
      a_write_idle :
      assert (!write_idle || (writes_reg[0] == 4'd0 && writes_reg[1] == 4'd0 &&
                                           writes_reg[2] == 4'd0 && writes_reg[3] == 4'd0 &&
                                           !rec_out_reg));
      a_rec_done_owed : assert (!rec_done_valid || rec_out_reg);
      // a cancelled burst is of a poisoned job, and is answered with nothing outstanding
      a_cancel_poisoned :
      assert (!write_cancel || (dut.poison_reg[cancel_job] && aw_out_reg == 4'd0 && !b_fire));
    end
  end

  // wr_pending follows the bursts of its tag
  genvar j;
  generate
    for (j = 0; j < JOBS; j = j + 1) begin : g_pending
      always @(posedge clk) begin
        if (rst_n && !init_reg) begin
          a_pending :
          assert (wr_pending[j] == ((writes_reg[j] -
                                                 {3'd0, wdone_valid && wdone_job == j}) != 4'd0));
        end
      end
    end
  endgenerate
`endif

endmodule

`include "bmx_defs.vh"

module bmx_axi_wr (
    input wire clk,
    input wire rst_n,

    // write address, data and response channels
    output wire [`BMX_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `BMX_LEN_W-1:0] m_axi_awlen,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [`BMX_DATA_W-1:0] m_axi_wdata,
    output wire [`BMX_STRB_W-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire [`BMX_RESP_W-1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output wire                   m_axi_bready,

    // data bursts from the epilogue
    input  wire                        wq_valid,
    output wire                        wq_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // bits 4:0 are zero, bursts are beat aligned
    input  wire [     `BMX_ADDR_W-1:0] wq_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BMX_BURST_LEN_W-1:0] wq_len,
    input  wire [      `BMX_JOB_W-1:0] wq_job,
    input  wire                        wq_drop,
    input  wire                        wd_valid,
    output wire                        wd_ready,
    input  wire [     `BMX_DATA_W-1:0] wd_data,
    input  wire [     `BMX_STRB_W-1:0] wd_strb,
    output wire [       `BMX_JOBS-1:0] wr_pending,
    output wire                        wdone_valid,
    output wire [      `BMX_JOB_W-1:0] wdone_job,
    output wire [     `BMX_RESP_W-1:0] wdone_resp,

    // completion records from the host
    input  wire                   rec_valid,
    output wire                   rec_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // records are beat aligned
    input  wire [`BMX_ADDR_W-1:0] rec_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BMX_DATA_W-1:0] rec_data,
    output wire                   rec_done_valid,
    output wire [`BMX_RESP_W-1:0] rec_done_resp,

    input wire [`BMX_JOBS-1:0] poison,

    output wire write_idle
);

  localparam DATA_W = `BMX_DATA_W;
  localparam STRB_W = `BMX_STRB_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam JOBS = `BMX_JOBS;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam BEAT_ADDR_W = `BMX_ADDR_W - OFFSET_W;
  localparam LEN_W = `BMX_BURST_LEN_W;
  localparam BUF_AW = 5;
  localparam BUF_BEATS = 1 << BUF_AW;
  localparam BUF_W = STRB_W + DATA_W;
  localparam HDR_W = BEAT_ADDR_W + LEN_W + JOB_W + 1;
  localparam ORDER_W = LEN_W + 2;
  localparam HDR_PTR_W = 3;
  localparam HDR_DEPTH = 1 << HDR_PTR_W;
  localparam OUT_MAX = `BMX_WR_BURSTS;
  localparam OUT_PTR_W = $clog2(OUT_MAX);
  localparam OUT_W = $clog2(OUT_MAX + 1);
  localparam PEND_W = 5;
  localparam WOUT_W = DATA_W + STRB_W + 1;
  localparam WOUT_PTR_W = 2;
  localparam WOUT_DEPTH = 4;

  localparam REC_STATE_W = 2;
  localparam [REC_STATE_W-1:0] REC_EMPTY = 0;
  localparam [REC_STATE_W-1:0] REC_WAIT_AW = 1;
  localparam [REC_STATE_W-1:0] REC_WAIT_W = 2;

  // burst headers
  wire hdr_ready;
  wire hdr_valid;
  wire hdr_pop;
  wire [HDR_W-1:0] hdr_data;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  wire [HDR_PTR_W:0] hdr_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wq_ready = rst_n && hdr_ready;
  wire hdr_push = wq_valid && wq_ready;

  bmx_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(HDR_DEPTH),
      .PTR_W(HDR_PTR_W)
  ) u_hdr (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(wq_valid && rst_n),
      .s_ready(hdr_ready),
      .s_data ({wq_addr[`BMX_ADDR_W-1:OFFSET_W], wq_len, wq_job, wq_drop}),
      .m_valid(hdr_valid),
      .m_ready(hdr_pop),
      .m_data (hdr_data),
      .level  (hdr_level)
  );

  wire [BEAT_ADDR_W-1:0] hdr_addr = hdr_data[HDR_W-1-:BEAT_ADDR_W];
  wire [LEN_W-1:0] hdr_len = hdr_data[JOB_W+1+:LEN_W];
  wire [JOB_W-1:0] hdr_job = hdr_data[1+:JOB_W];
  wire hdr_drop = hdr_data[0];
  wire hdr_poisoned = !hdr_drop && poison[hdr_job];

  // beat buffer, and the beats in it that no header has claimed yet
  reg [BUF_AW-1:0] buf_wr_ptr_reg;
  reg [BUF_AW-1:0] buf_wr_ptr_next;
  reg [BUF_AW-1:0] buf_rd_ptr_reg;
  reg [BUF_AW-1:0] buf_rd_ptr_next;
  reg [BUF_AW:0] buf_count_reg;
  reg [BUF_AW:0] buf_count_next;
  reg [BUF_AW:0] unclaimed_reg;
  reg [BUF_AW:0] unclaimed_next;

  assign wd_ready = rst_n && (buf_count_reg != BUF_BEATS[BUF_AW:0]);
  wire beat_in = wd_valid && wd_ready;

  wire buf_read;
  wire [BUF_W-1:0] buf_rd_data;

  bmx_ram_1r1w #(
      .WORDS (BUF_BEATS),
      .WIDTH (BUF_W),
      .ADDR_W(BUF_AW)
  ) u_buf (
      .clk    (clk),
      .wr_en  (beat_in),
      .wr_addr(buf_wr_ptr_reg),
      .wr_data({wd_strb, wd_data}),
      .rd_en  (buf_read),
      .rd_addr(buf_rd_ptr_reg),
      .rd_data(buf_rd_data)
  );

  // completion record
  reg [REC_STATE_W-1:0] rec_state_reg;
  reg [REC_STATE_W-1:0] rec_state_next;
  reg [BEAT_ADDR_W-1:0] rec_addr_reg;
  reg [DATA_W-1:0] rec_data_reg;

  assign rec_ready = rst_n && (rec_state_reg == REC_EMPTY);
  wire rec_in = rec_valid && rec_ready;

  // address issue, records ahead of held data bursts; a burst is held until
  // every beat of it is in the buffer
  reg awvalid_reg;
  reg awvalid_next;
  reg [BEAT_ADDR_W-1:0] awaddr_reg;
  reg [BEAT_ADDR_W-1:0] awaddr_next;
  reg [LEN_W-1:0] awlen_reg;
  reg [LEN_W-1:0] awlen_next;
  reg [OUT_W-1:0] out_reg;
  reg [OUT_W-1:0] out_next;

  // a record can issue in the cycle it arrives
  wire rec_ask = (rec_state_reg == REC_WAIT_AW) || rec_in;
  wire rec_direct;
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire aw_room = (out_reg != OUT_MAX[OUT_W-1:0]);
  wire worder_ready;
  wire issue_rec = aw_free && aw_room && worder_ready && rec_ask;
  wire [LEN_W:0] hdr_beats = {1'b0, hdr_len} + 1'b1;
  // a beat arriving now counts, since the fetch reads it a cycle later at the earliest
  wire [BUF_AW:0] unclaimed_now = unclaimed_reg + {{BUF_AW{1'b0}}, beat_in};
  wire hdr_whole = hdr_valid && (unclaimed_now >= {1'b0, hdr_beats});
  wire issue_data = aw_free && aw_room && worder_ready && !rec_ask && hdr_whole && !hdr_drop &&
      !hdr_poisoned;
  wire drop_data = worder_ready && !rec_ask && hdr_whole && hdr_drop;

  // a burst of a poisoned job that has no address yet is cancelled instead, so
  // that the job raises no new request. It waits until every issued burst has
  // its response and then answers OKAY in place of one, which keeps the
  // pending counts and the response order seen by the engine whole.
  wire cancel_data = worder_ready && !rec_ask && hdr_whole && hdr_poisoned &&
      (out_reg == {OUT_W{1'b0}});
  wire discard = drop_data || cancel_data;
  wire issue = issue_rec || issue_data;
  assign hdr_pop = issue_data || discard;

  // write data order and response order
  wire worder_valid;
  wire worder_pop;
  wire [ORDER_W-1:0] worder_data;
  wire [JOB_W:0] border_data;

  // both queues hold at most the outstanding bursts and dropped ones, the
  // checker watches them
  /* verilator lint_off UNUSEDSIGNAL */
  wire [OUT_PTR_W:0] worder_level;
  wire border_valid;
  wire border_ready;
  wire [OUT_PTR_W:0] border_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire b_fire = m_axi_bvalid && m_axi_bready;

  bmx_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(OUT_MAX),
      .PTR_W(OUT_PTR_W)
  ) u_worder (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid((issue && !rec_direct) || discard),
      .s_ready(worder_ready),
      .s_data ({issue_rec, discard, issue_rec ? {LEN_W{1'b0}} : hdr_len}),
      .m_valid(worder_valid),
      .m_ready(worder_pop),
      .m_data (worder_data),
      .level  (worder_level)
  );

  bmx_fifo #(
      .WIDTH(JOB_W + 1),
      .DEPTH(OUT_MAX),
      .PTR_W(OUT_PTR_W)
  ) u_border (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(issue),
      .s_ready(border_ready),
      .s_data ({issue_rec, issue_rec ? {JOB_W{1'b0}} : hdr_job}),
      .m_valid(border_valid),
      .m_ready(b_fire),
      .m_data (border_data),
      .level  (border_level)
  );

  // beat fetch into the write data queue
  reg [LEN_W-1:0] fetch_beat_reg;
  reg [LEN_W-1:0] fetch_beat_next;
  reg fetch_valid_reg;
  reg fetch_rec_reg;
  reg fetch_last_reg;

  wire [WOUT_PTR_W:0] wout_level;
  wire wout_ready;
  wire worder_rec = worder_data[LEN_W+1];
  wire worder_drop = worder_data[LEN_W];

  // an issued record with no data beat ahead of it goes straight to the write data queue
  assign rec_direct = issue_rec && !worder_valid && !fetch_valid_reg && wout_ready;
  wire [DATA_W-1:0] rec_beat = rec_in ? rec_data : rec_data_reg;
  wire [LEN_W-1:0] worder_len = worder_data[LEN_W-1:0];
  wire fetch = worder_valid && (worder_drop || (({1'b0, wout_level} + {{(WOUT_PTR_W + 1) {1'b0}}, fetch_valid_reg}) <
      {1'b0, WOUT_DEPTH[WOUT_PTR_W:0]}));
  wire fetch_last = worder_rec || (fetch_beat_reg == worder_len);

  assign buf_read   = fetch && !worder_rec;
  assign worder_pop = fetch && fetch_last;

  wire [WOUT_W-1:0] wout_in = rec_direct ? {rec_beat, {STRB_W{1'b1}}, 1'b1} :
      fetch_rec_reg ? {rec_data_reg, {STRB_W{1'b1}}, 1'b1} :
      {buf_rd_data[DATA_W-1:0], buf_rd_data[BUF_W-1:DATA_W], fetch_last_reg};
  wire wout_valid;
  wire [WOUT_W-1:0] wout_data;

  bmx_fifo #(
      .WIDTH(WOUT_W),
      .DEPTH(WOUT_DEPTH),
      .PTR_W(WOUT_PTR_W)
  ) u_wout (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(fetch_valid_reg || rec_direct),
      .s_ready(wout_ready),
      .s_data (wout_in),
      .m_valid(wout_valid),
      .m_ready(m_axi_wready),
      .m_data (wout_data),
      .level  (wout_level)
  );

  always @(*) begin
    buf_wr_ptr_next = buf_wr_ptr_reg + {{(BUF_AW - 1) {1'b0}}, beat_in};
    buf_rd_ptr_next = buf_rd_ptr_reg + {{(BUF_AW - 1) {1'b0}}, buf_read};
    buf_count_next = buf_count_reg + {{BUF_AW{1'b0}}, beat_in} - {{BUF_AW{1'b0}}, buf_read};
    unclaimed_next = unclaimed_now -
        ((issue_data || discard) ? {{(BUF_AW - LEN_W) {1'b0}}, hdr_beats} : {(BUF_AW + 1) {1'b0}});

    fetch_beat_next = fetch_beat_reg;
    if (buf_read) begin
      fetch_beat_next = fetch_last ? {LEN_W{1'b0}} : fetch_beat_reg + 1'b1;
    end

    rec_state_next = rec_state_reg;
    case (rec_state_reg)
      REC_EMPTY: begin
        if (rec_direct) begin
          rec_state_next = REC_EMPTY;
        end else if (issue_rec) begin
          rec_state_next = REC_WAIT_W;
        end else if (rec_in) begin
          rec_state_next = REC_WAIT_AW;
        end
      end
      REC_WAIT_AW: begin
        if (rec_direct) begin
          rec_state_next = REC_EMPTY;
        end else if (issue_rec) begin
          rec_state_next = REC_WAIT_W;
        end
      end
      default: begin
        if (fetch_valid_reg && fetch_rec_reg) begin
          rec_state_next = REC_EMPTY;
        end
      end
    endcase

    awvalid_next = awvalid_reg;
    awaddr_next  = awaddr_reg;
    awlen_next   = awlen_reg;
    if (issue) begin
      awvalid_next = 1'b1;
      awaddr_next  = issue_rec ? (rec_in ? rec_addr[`BMX_ADDR_W-1:OFFSET_W] : rec_addr_reg) : hdr_addr;
      awlen_next = issue_rec ? {LEN_W{1'b0}} : hdr_len;
    end else if (m_axi_awready) begin
      awvalid_next = 1'b0;
    end

    out_next = out_reg + {{(OUT_W - 1) {1'b0}}, issue} - {{(OUT_W - 1) {1'b0}}, b_fire};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_wr_ptr_reg <= {BUF_AW{1'b0}};
      buf_rd_ptr_reg <= {BUF_AW{1'b0}};
      buf_count_reg <= {(BUF_AW + 1) {1'b0}};
      unclaimed_reg <= {(BUF_AW + 1) {1'b0}};
      fetch_beat_reg <= {LEN_W{1'b0}};
      fetch_valid_reg <= 1'b0;
      rec_state_reg <= REC_EMPTY;
      awvalid_reg <= 1'b0;
      out_reg <= {OUT_W{1'b0}};
    end else begin
      buf_wr_ptr_reg <= buf_wr_ptr_next;
      buf_rd_ptr_reg <= buf_rd_ptr_next;
      buf_count_reg <= buf_count_next;
      unclaimed_reg <= unclaimed_next;
      fetch_beat_reg <= fetch_beat_next;
      fetch_valid_reg <= fetch && !worder_drop;
      rec_state_reg <= rec_state_next;
      awvalid_reg <= awvalid_next;
      out_reg <= out_next;
    end
  end

  always @(posedge clk) begin
    fetch_rec_reg <= worder_rec;
    fetch_last_reg <= fetch_last;
    awaddr_reg <= awaddr_next;
    awlen_reg <= awlen_next;
    if (rec_in) begin
      rec_addr_reg <= rec_addr[`BMX_ADDR_W-1:OFFSET_W];
      rec_data_reg <= rec_data;
    end
  end

  assign m_axi_awvalid = rst_n && awvalid_reg;
  assign m_axi_awaddr  = {awaddr_reg, {OFFSET_W{1'b0}}};
  assign m_axi_awlen   = {{(`BMX_LEN_W - LEN_W) {1'b0}}, awlen_reg};
  assign m_axi_wvalid  = rst_n && wout_valid;
  assign m_axi_wdata   = wout_data[WOUT_W-1-:DATA_W];
  assign m_axi_wstrb   = wout_data[STRB_W:1];
  assign m_axi_wlast   = wout_data[0];

  // responses, in issue order
  reg wdone_valid_reg;
  reg [JOB_W-1:0] wdone_job_reg;
  reg [`BMX_RESP_W-1:0] wdone_resp_reg;
  reg rec_done_valid_reg;
  reg [`BMX_RESP_W-1:0] rec_done_resp_reg;

  wire b_rec = border_data[JOB_W];
  wire [JOB_W-1:0] b_job = border_data[JOB_W-1:0];
  wire [`BMX_RESP_W-1:0] b_resp = (m_axi_bresp == `BMX_RESP_EXOKAY) ? `BMX_RESP_OKAY : m_axi_bresp;

  assign m_axi_bready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdone_valid_reg <= 1'b0;
    end else begin
      wdone_valid_reg <= (b_fire && !b_rec) || cancel_data;
    end
  end

  // no response can arrive with a cancel, because nothing is outstanding then
  always @(posedge clk) begin
    if (b_fire) begin
      wdone_job_reg  <= b_job;
      wdone_resp_reg <= b_resp;
    end else if (cancel_data) begin
      wdone_job_reg  <= hdr_job;
      wdone_resp_reg <= `BMX_RESP_OKAY;
    end
  end

  // the record response is registered like the data responses, because a
  // path from the B channel straight to the host has no budget at this port
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_done_valid_reg <= 1'b0;
    end else begin
      rec_done_valid_reg <= b_fire && b_rec;
    end
  end

  always @(posedge clk) begin
    if (b_fire && b_rec) begin
      rec_done_resp_reg <= b_resp;
    end
  end

  assign wdone_valid = rst_n && wdone_valid_reg;
  assign wdone_job = wdone_job_reg;
  assign wdone_resp = wdone_resp_reg;
  assign rec_done_valid = rst_n && rec_done_valid_reg;
  assign rec_done_resp = rec_done_resp_reg;

  // bursts of each tag between header and response
  wire [JOBS-1:0] pend_busy;

  genvar g;
  generate
    for (g = 0; g < JOBS; g = g + 1) begin : g_pend
      reg [PEND_W-1:0] count_reg;
      wire up = hdr_push && !wq_drop && (wq_job == g);
      wire down = (b_fire && !b_rec && (b_job == g)) || (cancel_data && (hdr_job == g));
      wire [PEND_W-1:0] count_next = count_reg + {{(PEND_W - 1) {1'b0}}, up} -
          {{(PEND_W - 1) {1'b0}}, down};

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {PEND_W{1'b0}};
        end else begin
          count_reg <= count_next;
        end
      end

      assign pend_busy[g] = (count_reg != {PEND_W{1'b0}});
    end
  endgenerate

  assign wr_pending = pend_busy;

  assign write_idle = !hdr_valid && (buf_count_reg == {(BUF_AW + 1) {1'b0}}) &&
      (unclaimed_reg == {(BUF_AW + 1) {1'b0}}) && (rec_state_reg == REC_EMPTY) && !awvalid_reg &&
      !worder_valid && !fetch_valid_reg && !wout_valid && (out_reg == {OUT_W{1'b0}}) &&
      !wdone_valid_reg && !rec_done_valid_reg;

endmodule

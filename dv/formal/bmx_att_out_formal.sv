`include "bmx_att_defs.vh"

module bmx_att_out_formal (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                       ctx_valid,
    input wire [ `BMX_ATT_CTX_W-1:0] ctx_ctx,
    input wire [     `BMX_JOB_W-1:0] ctx_job,
    input wire [`BMX_ATT_DESC_W-1:0] ctx_desc,
    input wire [      `BMX_JOBS-1:0] poison,
    input wire [      `BMX_JOBS-1:0] write_open,

    input wire                                accdone_valid,
    input wire [          `BMX_ATT_CTX_W-1:0] accdone_ctx,
    input wire                                st_valid,
    input wire [          `BMX_ATT_CTX_W-1:0] st_ctx,
    input wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_m,
    input wire [`BMX_ATT_ROWS*`BMX_ACC_W-1:0] st_l,
    input wire [           `BMX_ATT_ROWS-1:0] st_seen,
    input wire [           `BMX_ATT_ROWS-1:0] st_nan,
    input wire [           2*`BMX_DATA_W-1:0] acc_rd_data,

    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,
    input wire                        apd_valid,
    input wire [     `BMX_ADDR_W-1:0] apd_addr,

    input wire                   wq_ready,
    input wire                   wd_ready,
    input wire                   wdone_valid,
    input wire [ `BMX_JOB_W-1:0] wdone_job,
    input wire [`BMX_RESP_W-1:0] wdone_resp
);

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam CTX_W = `BMX_ATT_CTX_W;

  wire                        accdone_ready;
  wire                        st_ready;
  wire                        acc_rd_valid;
  wire [           CTX_W-1:0] acc_rd_ctx;
  wire [ `BMX_ATT_ACC_AW-1:0] acc_rd_addr;
  wire                        apd_ready;
  wire                        apbuf_free_valid;
  wire                        append_done_valid;
  wire [           JOB_W-1:0] append_done_job;
  wire                        wq_valid;
  wire [     `BMX_ADDR_W-1:0] wq_addr;
  wire [`BMX_BURST_LEN_W-1:0] wq_len;
  wire [           JOB_W-1:0] wq_job;
  wire                        wq_drop;
  wire                        wd_valid;
  wire [     `BMX_DATA_W-1:0] wd_data;
  wire [     `BMX_STRB_W-1:0] wd_strb;
  wire                        werr_valid;
  wire [           JOB_W-1:0] werr_job;
  wire [      `BMX_ERR_W-1:0] werr_code;
  wire [     `BMX_RESP_W-1:0] werr_resp;
  wire                        odone_valid;
  wire [           JOB_W-1:0] odone_job;
  wire                        ctx_free_valid;
  wire [           CTX_W-1:0] ctx_free_ctx;
  wire                        out_idle;

  bmx_att_out dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_valid        (ctx_valid),
      .ctx_ctx          (ctx_ctx),
      .ctx_job          (ctx_job),
      .ctx_desc         (ctx_desc),
      .poison           (poison),
      .flush            (flush),
      .write_open       (write_open),
      .accdone_valid    (accdone_valid),
      .accdone_ready    (accdone_ready),
      .accdone_ctx      (accdone_ctx),
      .st_valid         (st_valid),
      .st_ready         (st_ready),
      .st_ctx           (st_ctx),
      .st_m             (st_m),
      .st_l             (st_l),
      .st_seen          (st_seen),
      .st_nan           (st_nan),
      .acc_rd_valid     (acc_rd_valid),
      .acc_rd_ctx       (acc_rd_ctx),
      .acc_rd_addr      (acc_rd_addr),
      .acc_rd_pair      (),
      .acc_rd_data      (acc_rd_data),
      .rw_valid         (rw_valid),
      .rw_dest          (rw_dest),
      .rw_addr          (rw_addr),
      .rw_data          (rw_data),
      .apd_valid        (apd_valid),
      .apd_ready        (apd_ready),
      .apd_addr         (apd_addr),
      .apbuf_free_valid (apbuf_free_valid),
      .append_done_valid(append_done_valid),
      .append_done_job  (append_done_job),
      .wq_valid         (wq_valid),
      .wq_ready         (wq_ready),
      .wq_addr          (wq_addr),
      .wq_len           (wq_len),
      .wq_job           (wq_job),
      .wq_drop          (wq_drop),
      .wd_valid         (wd_valid),
      .wd_ready         (wd_ready),
      .wd_data          (wd_data),
      .wd_strb          (wd_strb),
      .wdone_valid      (wdone_valid),
      .wdone_job        (wdone_job),
      .wdone_resp       (wdone_resp),
      .werr_valid       (werr_valid),
      .werr_job         (werr_job),
      .werr_code        (werr_code),
      .werr_resp        (werr_resp),
      .odone_valid      (odone_valid),
      .odone_job        (odone_job),
      .ctx_free_valid   (ctx_free_valid),
      .ctx_free_ctx     (ctx_free_ctx),
      .out_idle         (out_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  wire accdone_take = accdone_valid && accdone_ready;
  wire st_take = st_valid && st_ready;

  // each context from its ctx_valid: given, then handed over by the value unit, then free
  // again at ctx_free_valid; the statistics of its job are offered once
  reg [CTXS-1:0] given_reg;
  reg [CTXS-1:0] handed_reg;
  reg [CTXS-1:0] stats_owed_reg;
  reg [JOB_W-1:0] tag_of_reg[0:CTXS-1];
  reg [JOBS-1:0] poison_past_reg;
  reg st_wait_reg;
  reg [CTX_W-1:0] st_ctx_reg;
  reg [JOBS-1:0] open_past_reg;
  reg [JOBS-1:0] odone_seen_reg;
  reg [4:0] bursts_reg;

  always @(posedge clk) begin
    poison_past_reg <= poison;
    st_wait_reg     <= rst_n && !flush && st_valid && !st_ready;
    st_ctx_reg      <= st_ctx;
    open_past_reg   <= write_open;
    if (ctx_valid) begin
      tag_of_reg[ctx_ctx] <= ctx_job;
    end
    if (!rst_n || flush) begin
      given_reg      <= {CTXS{1'b0}};
      handed_reg     <= {CTXS{1'b0}};
      stats_owed_reg <= {CTXS{1'b0}};
      odone_seen_reg <= {JOBS{1'b0}};
      bursts_reg     <= 5'd0;
    end else begin
      bursts_reg <= bursts_reg + {4'd0, wq_valid && wq_ready} - {4'd0, wdone_valid};
      if (odone_valid) begin
        odone_seen_reg[odone_job] <= 1'b1;
      end
      if (ctx_free_valid) begin
        given_reg[ctx_free_ctx]  <= 1'b0;
        handed_reg[ctx_free_ctx] <= 1'b0;
      end
      if (accdone_take) begin
        handed_reg[accdone_ctx] <= 1'b1;
      end
      if (st_take) begin
        stats_owed_reg[st_ctx] <= 1'b0;
      end
      if (ctx_valid) begin
        given_reg[ctx_ctx]      <= 1'b1;
        handed_reg[ctx_ctx]     <= 1'b0;
        stats_owed_reg[ctx_ctx] <= 1'b1;
        odone_seen_reg[ctx_job] <= 1'b0;
      end
    end
  end

  // accumulator reads of the last cycle
  reg rd_past_valid_reg;
  reg [CTX_W-1:0] rd_past_ctx_reg;

  always @(posedge clk) begin
    rd_past_valid_reg <= rst_n && acc_rd_valid;
    rd_past_ctx_reg   <= acc_rd_ctx;
  end

  // Jobs have D = 64 and one or two rows. The sequencer gives a context only once it is
  // free, the value and softmax units hand over a context once per job and hold the
  // statistics offer until it is taken unless the job is poisoned, poison holds until
  // the flush, a write gate stays open until the job's completion, appended rows come only
  // while a gate is open, a write response answers an accepted burst, and the flush waits
  // for the unit to be idle.
  integer t;

  always @(*) begin
    if (rst_n) begin
      assume (!ctx_valid || !given_reg[ctx_ctx]);
      assume (!ctx_valid || (ctx_desc[`BMX_ATT_DESC_D] == `BMX_ATT_D_64 &&
                             ctx_desc[`BMX_ATT_DESC_G] <= 5'd2 && ctx_desc[`BMX_ATT_DESC_T] == 5'd1));
      assume (!accdone_valid || (given_reg[accdone_ctx] && !handed_reg[accdone_ctx] &&
                                 !(ctx_valid && ctx_ctx == accdone_ctx)));
      assume (!st_valid || (stats_owed_reg[st_ctx] && !(ctx_valid && ctx_ctx == st_ctx)));
      assume (!wdone_valid || bursts_reg != 5'd0);
      assume (!apd_valid || write_open != {JOBS{1'b0}});
      assume (!flush || out_idle);
      assume ((write_open & (write_open - 1'b1)) == {JOBS{1'b0}});
    end
    if (rst_n && !init_reg && !flush) begin
      assume ((poison_past_reg & ~poison) == {JOBS{1'b0}});
      assume (!st_wait_reg || poison[tag_of_reg[st_ctx_reg]] || (st_valid && st_ctx == st_ctx_reg));
      assume ((open_past_reg & ~write_open & ~odone_seen_reg) == {JOBS{1'b0}});
    end
  end

  // The pair and job format registers are not reset, and a reset that leaves an odd word of
  // a BF16 job issues one accumulator read of no job. Task reset leaves this open and fails
  // on it, and the other tasks start from a reset state without it.
`ifndef FORMAL_RESET_STATE
  reg first_reg;

  always @(posedge clk) begin
    first_reg <= !rst_n;
  end

  always @(*) begin
    if (rst_n && first_reg) begin
      assume (!(dut.job_bf16_reg && dut.word_reg[0]));
    end
  end
`endif

  wire free_read = (acc_rd_valid && acc_rd_ctx == ctx_free_ctx) ||
      (rd_past_valid_reg && rd_past_ctx_reg == ctx_free_ctx);

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
`ifdef FORMAL_GATE
      // no write of a job leaves unless its write gate is open
      a_write_gate : assert (!(wq_valid && wq_ready && !wq_drop) || write_open[wq_job]);
`else
      // the accumulator is read only between its hand-over and its release
      a_acc_rd_owned : assert (!acc_rd_valid || handed_reg[acc_rd_ctx]);
      a_free_owned : assert (!ctx_free_valid || handed_reg[ctx_free_ctx]);
      // a context is released once the data of its last accumulator read has been taken
      a_free_landed : assert (!ctx_free_valid || !free_read);
`endif
    end
  end

endmodule

`include "bmx_defs.vh"

module bmx_seq_retire (
    input wire clk,
    input wire rst_n,

    // done to the host
    output wire                   done_valid,
    input  wire                   done_ready,
    output wire [ `BMX_ERR_W-1:0] done_code,
    output wire [`BMX_RESP_W-1:0] done_resp,
    output wire                   done_good,
    input  wire                   rec_ok,
    input  wire                   job_abort,
    output wire                   seq_idle,
    output wire                   seq_error,

    // sequencer state
    output wire                  running,
    output wire                  flushing,
    output wire [ `BMX_JOBS-1:0] poison,
    output wire                  gate_open,
    input  wire [`BMX_JOB_W-1:0] head,
    input  wire [ `BMX_JOBS-1:0] tag_valid,
    input  wire                  jobs_empty,
    input  wire                  shape_busy,

    // read error beats and write completions
    input wire                   rerr_valid,
    input wire [`BMX_DEST_W-1:0] rerr_dest,
    input wire [ `BMX_JOB_W-1:0] rerr_job,
    input wire [`BMX_RESP_W-1:0] rerr_resp,
    input wire [  `BMX_JOBS-1:0] wr_pending,
    input wire                   wdone_valid,
    input wire [ `BMX_JOB_W-1:0] wdone_job,
    input wire [`BMX_RESP_W-1:0] wdone_resp,

    // stores
    input wire                  st_fire,
    input wire [`BMX_JOB_W-1:0] st_fire_job,
    input wire                  st_fire_job_end,
    input wire                  st_done,
    input wire [`BMX_JOB_W-1:0] st_done_job,

    // commands offered
    input wire ld_valid,
    input wire cmp_valid,
    input wire dr_valid,
    input wire st_valid,

    // unit idle
    input wire agen_idle,
    input wire axi_idle,
    input wire spad_idle,
    input wire racc_idle,
    input wire epi_idle
);

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam STORES_W = 6;
  localparam ERR_W = `BMX_ERR_W;
  localparam RESP_W = `BMX_RESP_W;

  // store accounting
  reg [STORES_W-1:0] stores_reg[0:JOBS-1];
  reg [STORES_W-1:0] stores_next[0:JOBS-1];
  reg [JOBS-1:0] stores_end_reg;
  reg [JOBS-1:0] stores_end_next;
  reg [JOBS-1:0] finished_reg;
  reg [JOBS-1:0] finished_next;

  // errors by read destination
  wire rerr_error = rerr_valid && (rerr_dest != `BMX_DEST_DESC) && tag_valid[rerr_job];
  wire wdone_error = wdone_valid && wdone_resp[`BMX_RESP_ERROR_BIT] && tag_valid[wdone_job];

  // an error response in the cycle that clears wr_pending must not let the job
  // finish, because its poison only rises in the next cycle
  wire head_done = finished_reg[head] && !wr_pending[head] && !(wdone_error && (wdone_job == head));
  reg [ERR_W-1:0] rerr_code;

  always @(*) begin
    case (rerr_dest)
      `BMX_DEST_SCALE_A, `BMX_DEST_SCALE_B: rerr_code = `BMX_ERR_SCALE_READ;
      `BMX_DEST_VECTOR: rerr_code = `BMX_ERR_VECTOR_READ;
      `BMX_DEST_C_IN: rerr_code = `BMX_ERR_C_READ;
      default: rerr_code = `BMX_ERR_OPERAND_READ;
    endcase
  end

  // the older of a read and a write error, the read on one tag
  wire [JOB_W-1:0] rerr_age = rerr_job - head;
  wire [JOB_W-1:0] wdone_age = wdone_job - head;
  wire pick_write = wdone_error && (!rerr_error || (wdone_age < rerr_age));
  wire error_valid = rerr_error || wdone_error;
  wire [JOB_W-1:0] error_job = pick_write ? wdone_job : rerr_job;
  wire [ERR_W-1:0] error_code = pick_write ? `BMX_ERR_C_WRITE : rerr_code;
  wire [RESP_W-1:0] error_resp = pick_write ? wdone_resp : rerr_resp;

  // quiet: nothing offered and every unit idle
  wire units_idle = agen_idle && axi_idle && spad_idle && racc_idle && epi_idle;
  wire commands_quiet = !ld_valid && !cmp_valid && !dr_valid && !st_valid;

  // store accounting: a job is finished once every store is done, and its done
  // waits for its write responses one cycle later
  always @(*) begin : stores_end_logic
    integer t;
    stores_end_next = stores_end_reg;
    for (t = 0; t < JOBS; t = t + 1) begin
      stores_next[t] = stores_reg[t]
                     + {{(STORES_W - 1) {1'b0}}, st_fire && (st_fire_job == t[JOB_W-1:0])}
                     - {{(STORES_W - 1) {1'b0}}, st_done && (st_done_job == t[JOB_W-1:0])};
      if (st_fire && st_fire_job_end && (st_fire_job == t[JOB_W-1:0])) begin
        stores_end_next[t] = 1'b1;
      end
      finished_next[t] = tag_valid[t] && stores_end_next[t] && (stores_next[t] == {STORES_W{1'b0}});
      if ((done_good && (head == t[JOB_W-1:0])) || flushing) begin
        stores_next[t]     = {STORES_W{1'b0}};
        stores_end_next[t] = 1'b0;
        finished_next[t]   = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : stores_end_update
    integer t;
    if (!rst_n) begin
      stores_end_reg <= {JOBS{1'b0}};
      finished_reg   <= {JOBS{1'b0}};
      for (t = 0; t < JOBS; t = t + 1) begin
        stores_reg[t] <= {STORES_W{1'b0}};
      end
    end else begin
      stores_end_reg <= stores_end_next;
      finished_reg   <= finished_next;
      for (t = 0; t < JOBS; t = t + 1) begin
        stores_reg[t] <= stores_next[t];
      end
    end
  end

  bmx_seq_fail u_fail (
      .clk           (clk),
      .rst_n         (rst_n),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_code     (done_code),
      .done_resp     (done_resp),
      .done_good     (done_good),
      .rec_ok        (rec_ok),
      .job_abort     (job_abort),
      .seq_idle      (seq_idle),
      .seq_error     (seq_error),
      .running       (running),
      .flushing      (flushing),
      .poison        (poison),
      .gate_open     (gate_open),
      .head          (head),
      .tag_valid     (tag_valid),
      .head_done     (head_done),
      .jobs_empty    (jobs_empty),
      .drain_hold    (shape_busy),
      .error_valid   (error_valid),
      .error_job     (error_job),
      .error_code    (error_code),
      .error_resp    (error_resp),
      .commands_quiet(commands_quiet),
      .units_idle    (units_idle)
  );

endmodule

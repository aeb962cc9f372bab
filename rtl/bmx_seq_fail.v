`include "bmx_defs.vh"

module bmx_seq_fail (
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
    input  wire                  head_done,
    input  wire                  jobs_empty,
    input  wire                  drain_hold,

    // oldest error of the cycle
    input wire                   error_valid,
    input wire [ `BMX_JOB_W-1:0] error_job,
    input wire [ `BMX_ERR_W-1:0] error_code,
    input wire [`BMX_RESP_W-1:0] error_resp,

    // nothing offered and every unit idle
    input wire commands_quiet,
    input wire units_idle
);

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SEQ_RUN = 0;
  localparam [STATE_W-1:0] SEQ_DRAIN = 1;
  localparam [STATE_W-1:0] SEQ_FLUSH = 2;
  localparam [STATE_W-1:0] SEQ_REPORT = 3;

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam QUIET_W = 3;
  localparam [QUIET_W-1:0] QUIET_CYCLES = 5;
  localparam ERR_W = `BMX_ERR_W;
  localparam RESP_W = `BMX_RESP_W;
  localparam RECORDS_W = 2;

  // sequencer state
  reg [  STATE_W-1:0] state_reg;
  reg [  STATE_W-1:0] state_next;
  reg [  QUIET_W-1:0] quiet_reg;
  reg [  QUIET_W-1:0] quiet_next;
  reg                 units_idle_reg;

  // job order and errors
  reg [RECORDS_W-1:0] records_reg;
  reg [RECORDS_W-1:0] records_next;
  reg [     JOBS-1:0] poison_reg;
  reg [     JOBS-1:0] poison_next;
  reg                 fail_valid_reg;
  reg                 fail_valid_next;
  reg [    JOB_W-1:0] fail_job_reg;
  reg [    JOB_W-1:0] fail_job_next;
  reg [    ERR_W-1:0] fail_code_reg;
  reg [    ERR_W-1:0] fail_code_next;
  reg [   RESP_W-1:0] fail_resp_reg;
  reg [   RESP_W-1:0] fail_resp_next;
  reg                 abort_reg;
  reg                 abort_next;

  // done
  reg                 done_valid_reg;
  reg                 done_valid_next;
  reg [    ERR_W-1:0] done_code_reg;
  reg [    ERR_W-1:0] done_code_next;
  reg [   RESP_W-1:0] done_resp_reg;
  reg [   RESP_W-1:0] done_resp_next;

  assign running  = (state_reg == SEQ_RUN);
  assign flushing = (state_reg == SEQ_FLUSH);
  wire draining = (state_reg == SEQ_DRAIN);
  wire reporting = (state_reg == SEQ_REPORT);

  // done
  wire done_fire = done_valid_reg && done_ready;
  assign done_good = done_fire && !reporting;
  wire head_finished = tag_valid[head] && !poison_reg[head] && head_done;

  // write gate and fence: the head job once every good record is back
  assign gate_open = (records_reg == {RECORDS_W{1'b0}});

  // errors by age
  wire [JOB_W-1:0] error_age = error_job - head;
  wire [JOB_W-1:0] fail_age = fail_job_reg - head;
  wire error_older = error_valid && (running || draining) &&
                     (!fail_valid_reg || (error_age < fail_age));

  // registered so that no idle input reaches seq_idle in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      units_idle_reg <= 1'b1;
    end else begin
      units_idle_reg <= units_idle;
    end
  end

  wire outputs_quiet = commands_quiet && !done_valid_reg;
  wire all_poisoned = ((tag_valid & ~poison_reg) == {JOBS{1'b0}});

  // good records owed by the host; an extra rec_ok (error record) is ignored
  always @(*) begin
    records_next = records_reg;
    if (done_good && !(rec_ok && !gate_open)) begin
      records_next = records_reg + 1'b1;
    end else if (!done_good && rec_ok && !gate_open) begin
      records_next = records_reg - 1'b1;
    end
    if (flushing && abort_reg) begin
      records_next = {RECORDS_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      records_reg <= {RECORDS_W{1'b0}};
    end else begin
      records_reg <= records_next;
    end
  end

  // failed job, the oldest with an error, and poison from it onwards
  always @(*) begin : fail_logic
    integer t;
    fail_valid_next = fail_valid_reg;
    fail_job_next   = fail_job_reg;
    fail_code_next  = fail_code_reg;
    fail_resp_next  = fail_resp_reg;
    abort_next      = abort_reg || job_abort;

    if (error_older) begin
      fail_valid_next = 1'b1;
      fail_job_next   = error_job;
      fail_code_next  = error_code;
      fail_resp_next  = error_resp;
    end
    if ((flushing && abort_reg) || (done_fire && reporting)) begin
      fail_valid_next = 1'b0;
    end
    // an abort in the flush cycle itself is kept for one more flush
    if (flushing) begin
      abort_next = job_abort;
    end

    for (t = 0; t < JOBS; t = t + 1) begin
      poison_next[t] = tag_valid[t] && !flushing &&
                       (abort_next || (fail_valid_next &&
                                       ((t[JOB_W-1:0] - head) >= (fail_job_next - head))));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_valid_reg <= 1'b0;
      abort_reg      <= 1'b0;
      poison_reg     <= {JOBS{1'b0}};
    end else begin
      fail_valid_reg <= fail_valid_next;
      abort_reg      <= abort_next;
      poison_reg     <= poison_next;
    end
  end

  always @(posedge clk) begin
    fail_job_reg  <= fail_job_next;
    fail_code_reg <= fail_code_next;
    fail_resp_reg <= fail_resp_next;
  end

  // error and abort sequence
  always @(*) begin
    state_next = state_reg;
    quiet_next = {QUIET_W{1'b0}};
    case (state_reg)
      SEQ_RUN: begin
        if (fail_valid_reg || abort_reg) begin
          state_next = SEQ_DRAIN;
        end
      end
      SEQ_DRAIN: begin
        // earlier jobs finish first, then every unit must stay idle for a few
        // cycles so that a command taken in the last cycle shows as busy
        if (all_poisoned && !drain_hold && outputs_quiet && units_idle_reg) begin
          quiet_next = (quiet_reg == QUIET_CYCLES) ? quiet_reg : quiet_reg + 1'b1;
        end
        if (quiet_reg == QUIET_CYCLES) begin
          state_next = SEQ_FLUSH;
        end
      end
      SEQ_FLUSH: begin
        state_next = (abort_reg || job_abort) ? SEQ_RUN : SEQ_REPORT;
      end
      default: begin
        if (done_fire) begin
          state_next = SEQ_RUN;
        end
      end
    endcase
    if (job_abort && !flushing) begin
      state_next = SEQ_DRAIN;
      quiet_next = {QUIET_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= SEQ_RUN;
      quiet_reg <= {QUIET_W{1'b0}};
    end else begin
      state_reg <= state_next;
      quiet_reg <= quiet_next;
    end
  end

  // done to the host, in ring order
  always @(*) begin
    done_valid_next = done_valid_reg;
    done_code_next  = done_code_reg;
    done_resp_next  = done_resp_reg;
    if (done_fire) begin
      done_valid_next = 1'b0;
    end else if (!done_valid_reg && head_finished && (running || draining)) begin
      done_valid_next = 1'b1;
      done_code_next  = `BMX_ERR_NONE;
      done_resp_next  = `BMX_RESP_OKAY;
    end
    if (flushing && !abort_reg) begin
      done_valid_next = 1'b1;
      done_code_next  = fail_code_reg;
      done_resp_next  = fail_resp_reg;
    end
    // an abort withdraws a done that the host has not taken
    if (job_abort || abort_reg) begin
      done_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= done_valid_next;
    end
  end

  always @(posedge clk) begin
    done_code_reg <= done_code_next;
    done_resp_reg <= done_resp_next;
  end

  assign done_valid = done_valid_reg;
  assign done_code  = done_code_reg;
  assign done_resp  = done_resp_reg;
  assign seq_idle   = running && jobs_empty && !drain_hold && outputs_quiet && units_idle_reg;
  assign seq_error  = fail_valid_reg || abort_reg || !running;
  assign poison     = poison_reg;

endmodule

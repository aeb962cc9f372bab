`include "bmx_defs.vh"

module bmx_host_comp (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                    enable,
    input wire                    resume,
    input wire                    ring_reset,
    input wire [`BMX_INDEX_W-1:0] ring_mask,
    input wire [ `BMX_ADDR_W-1:5] comp_base,

    // status
    output wire                       busy,
    output wire                       halted,
    output wire [     `BMX_ERR_W-1:0] halt_code,
    output wire [   `BMX_INDEX_W-1:0] ring_head,
    output wire [   `BMX_INDEX_W-1:0] error_index,
    output wire [    `BMX_RESP_W-1:0] error_resp,
    output wire [`BMX_REG_DATA_W-1:0] job_count,
    output wire                       irq_done_set,
    output wire                       irq_error_set,

    // fetch control
    output wire                    fetch_enable,
    output wire                    hand_enable,
    output wire                    clear,
    output wire [`BMX_INDEX_W-1:0] clear_index,
    input  wire                    fetch_idle,
    input  wire                    reads_pending,
    input  wire                    hand_error,
    input  wire [  `BMX_ERR_W-1:0] hand_code,
    input  wire [ `BMX_RESP_W-1:0] hand_resp,
    input  wire [`BMX_INDEX_W-1:0] hand_index,
    input  wire                    job_valid,
    input  wire                    job_ready,

    // sequencer
    input  wire                   done_valid,
    output wire                   done_ready,
    input  wire [ `BMX_ERR_W-1:0] done_code,
    input  wire [`BMX_RESP_W-1:0] done_resp,
    output wire                   rec_ok,
    output wire                   job_abort,
    input  wire                   seq_idle,
    input  wire                   axi_idle,

    // completion records
    output wire                   rec_valid,
    input  wire                   rec_ready,
    output wire [`BMX_ADDR_W-1:0] rec_addr,
    output wire [`BMX_DATA_W-1:0] rec_data,
    input  wire                   rec_done_valid,
    input  wire [`BMX_RESP_W-1:0] rec_done_resp
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam INDEX_W = `BMX_INDEX_W;
  localparam COMP_LO = 5;
  localparam COMP_MID = COMP_LO + INDEX_W;
  localparam HIGH_W = ADDR_W - COMP_MID;
  localparam OPEN_W = 3;
  localparam [INDEX_W-1:0] INDEX_ONE = {{(INDEX_W - 1) {1'b0}}, 1'b1};

  // engine states
  localparam [2:0] ST_RUN = 3'd0;
  localparam [2:0] ST_FLUSH = 3'd1;
  localparam [2:0] ST_HALT = 3'd2;
  localparam [2:0] ST_ERROR_RECORD = 3'd3;
  localparam [2:0] ST_HALTED = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;
  localparam [2:0] ST_ABORT_WAIT = 3'd6;

  // record states
  localparam [1:0] REC_IDLE = 2'd0;
  localparam [1:0] REC_SEND = 2'd1;
  localparam [1:0] REC_WAIT = 2'd2;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [1:0] rec_state_reg;
  reg rec_good_reg;
  reg [INDEX_W-1:0] rec_index_reg;
  reg [7:0] rec_code_reg;
  reg [31:0] rec_count_reg;
  reg [ADDR_W-1:0] rec_addr_reg;
  reg rec_ok_reg;
  reg [INDEX_W-1:0] head_reg;
  reg [`BMX_REG_DATA_W-1:0] job_count_reg;
  reg halted_reg;
  reg [`BMX_ERR_W-1:0] halt_code_reg;
  reg [INDEX_W-1:0] error_index_reg;
  reg [`BMX_RESP_W-1:0] error_resp_reg;
  reg [7:0] fail_code_reg;
  reg [1:0] fail_resp_reg;
  reg [INDEX_W-1:0] fail_index_reg;
  reg resume_pending_reg;
  reg [OPEN_W-1:0] jobs_open_reg;
  reg [HIGH_W-1:0] comp_high_inc_reg;

  wire rec_idle = (rec_state_reg == REC_IDLE);
  wire rec_response = (rec_state_reg == REC_WAIT) && rec_done_valid;
  wire rec_okay = !rec_done_resp[1];
  wire system_idle = seq_idle && axi_idle && !reads_pending;
  wire done_error = done_valid && (done_code != `BMX_ERR_NONE);
  wire done_take = done_valid && done_ready;
  wire hand_fire = job_valid && job_ready;
  wire [INDEX_W-1:0] head_inc = (head_reg + INDEX_ONE) & ring_mask;

  // events
  wire good_start = (state_reg == ST_RUN) && done_take && !done_error;
  wire flush_start = (state_reg == ST_RUN) && done_take && done_error;
  wire error_start = (state_reg == ST_HALT);
  wire descriptor_halt = (state_reg == ST_RUN) && hand_error && (jobs_open_reg == {OPEN_W{1'b0}}) &&
                         rec_idle && system_idle;
  wire flush_halt = (state_reg == ST_FLUSH) && rec_idle && system_idle;
  wire good_okay = rec_response && rec_good_reg && rec_okay;
  wire good_fail = rec_response && rec_good_reg && !rec_okay;
  wire error_okay = rec_response && !rec_good_reg && rec_okay;
  wire error_fail = rec_response && !rec_good_reg && !rec_okay;
  wire fatal_halt = (state_reg == ST_ABORT_WAIT) && system_idle;
  wire restart = (state_reg == ST_HALTED) && (resume_pending_reg || resume);

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_RUN: begin
        if (flush_start) begin
          state_next = ST_FLUSH;
        end else if (descriptor_halt) begin
          state_next = ST_HALT;
        end else if (good_fail) begin
          state_next = ST_ABORT;
        end
      end
      ST_FLUSH: begin
        if (flush_halt) begin
          state_next = ST_HALT;
        end
      end
      ST_HALT: begin
        state_next = ST_ERROR_RECORD;
      end
      ST_ERROR_RECORD: begin
        if (rec_response) begin
          state_next = ST_HALTED;
        end
      end
      ST_HALTED: begin
        if (restart) begin
          state_next = ST_RUN;
        end
      end
      ST_ABORT: begin
        state_next = ST_ABORT_WAIT;
      end
      ST_ABORT_WAIT: begin
        if (fatal_halt) begin
          state_next = ST_HALTED;
        end
      end
      default: begin
        state_next = ST_RUN;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_RUN;
    end else begin
      state_reg <= state_next;
    end
  end

  // halt state and error information
  always @(posedge clk) begin
    if (!rst_n) begin
      halted_reg         <= 1'b0;
      halt_code_reg      <= `BMX_ERR_NONE;
      error_index_reg    <= {INDEX_W{1'b0}};
      error_resp_reg     <= `BMX_RESP_OKAY;
      resume_pending_reg <= 1'b0;
    end else begin
      if (descriptor_halt) begin
        halted_reg      <= 1'b1;
        halt_code_reg   <= hand_code;
        error_index_reg <= hand_index;
        error_resp_reg  <= hand_resp;
      end else if (flush_halt || fatal_halt) begin
        halted_reg      <= 1'b1;
        halt_code_reg   <= fail_code_reg;
        error_index_reg <= fail_index_reg;
        error_resp_reg  <= fail_resp_reg;
      end else if (error_fail) begin
        halt_code_reg   <= `BMX_ERR_RECORD_WRITE;
        error_index_reg <= rec_index_reg;
        error_resp_reg  <= rec_done_resp;
      end else if (restart) begin
        halted_reg    <= 1'b0;
        halt_code_reg <= `BMX_ERR_NONE;
      end

      // a resume written while halted waits for the error record, and a failed record drops it
      if (restart || error_fail) begin
        resume_pending_reg <= 1'b0;
      end else if (resume && halted_reg) begin
        resume_pending_reg <= 1'b1;
      end
    end
  end

  // failure being flushed
  always @(posedge clk) begin
    if (flush_start) begin
      fail_code_reg  <= done_code;
      fail_resp_reg  <= done_resp;
      fail_index_reg <= head_reg;
    end else if (good_fail) begin
      fail_code_reg  <= `BMX_ERR_RECORD_WRITE;
      fail_resp_reg  <= rec_done_resp;
      fail_index_reg <= rec_index_reg;
    end
  end

  // ring head, record count and jobs in the sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg      <= {INDEX_W{1'b0}};
      job_count_reg <= 32'd0;
      jobs_open_reg <= {OPEN_W{1'b0}};
    end else begin
      if (ring_reset) begin
        head_reg <= {INDEX_W{1'b0}};
      end else if (good_okay || error_okay || error_fail || fatal_halt) begin
        head_reg <= head_inc;
      end
      if (good_okay || error_okay) begin
        job_count_reg <= job_count_reg + 32'd1;
      end
      if (flush_start || fatal_halt) begin
        jobs_open_reg <= {OPEN_W{1'b0}};
      end else begin
        jobs_open_reg <= jobs_open_reg + {{(OPEN_W - 1) {1'b0}}, hand_fire} -
                         {{(OPEN_W - 1) {1'b0}}, done_take && (state_reg == ST_RUN)};
      end
    end
  end

  // record address, carry-select on the upper base bits
  wire [INDEX_W:0] rec_addr_low = {1'b0, comp_base[COMP_MID-1:COMP_LO]} + {1'b0, head_reg};
  wire [HIGH_W-1:0] rec_addr_high = rec_addr_low[INDEX_W] ? comp_high_inc_reg : comp_base[ADDR_W-1:COMP_MID];

  // record port
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_state_reg <= REC_IDLE;
      rec_ok_reg    <= 1'b0;
    end else begin
      case (rec_state_reg)
        REC_IDLE: begin
          if (good_start || error_start) begin
            rec_state_reg <= REC_SEND;
          end
        end
        REC_SEND: begin
          if (rec_ready) begin
            rec_state_reg <= REC_WAIT;
          end
        end
        REC_WAIT: begin
          if (rec_done_valid) begin
            rec_state_reg <= REC_IDLE;
          end
        end
        default: begin
          rec_state_reg <= REC_IDLE;
        end
      endcase
      rec_ok_reg <= good_okay;
    end
  end

  always @(posedge clk) begin
    comp_high_inc_reg <= comp_base[ADDR_W-1:COMP_MID] + {{(HIGH_W - 1) {1'b0}}, 1'b1};
    if (good_start || error_start) begin
      rec_good_reg  <= good_start;
      rec_index_reg <= head_reg;
      rec_code_reg  <= good_start ? `BMX_ERR_NONE : halt_code_reg;
      rec_count_reg <= job_count_reg + 32'd1;
      rec_addr_reg  <= {rec_addr_high, rec_addr_low[INDEX_W-1:0], {COMP_LO{1'b0}}};
    end
  end

  assign rec_valid = (rec_state_reg == REC_SEND);
  assign rec_addr = rec_addr_reg;
  assign rec_data = {
    {(DATA_W - 64) {1'b0}}, rec_count_reg, 1'b1, 7'd0, rec_code_reg, rec_index_reg
  };

  // sequencer side
  assign done_ready = ((state_reg == ST_RUN) && rec_idle) || (state_reg == ST_ABORT) ||
                      (state_reg == ST_ABORT_WAIT);
  assign rec_ok = rec_ok_reg;
  assign job_abort = (state_reg == ST_ABORT);

  // fetch side
  assign fetch_enable = (state_reg == ST_RUN) && enable;
  // a job offered while an error done waits is discarded by the sequencer, which accepts no
  // job until it has reported, so the offer need not wait for done_code
  assign hand_enable = (state_reg == ST_RUN);
  assign clear = descriptor_halt || flush_halt || fatal_halt || restart;
  assign clear_index = head_reg;

  // status
  assign busy = !fetch_idle || (jobs_open_reg != {OPEN_W{1'b0}}) || !rec_idle ||
                !((state_reg == ST_RUN) || (state_reg == ST_HALTED)) || !seq_idle || !axi_idle;
  assign halted = halted_reg;
  assign halt_code = halt_code_reg;
  assign ring_head = head_reg;
  assign error_index = error_index_reg;
  assign error_resp = error_resp_reg;
  assign job_count = job_count_reg;
  assign irq_done_set = good_okay;
  assign irq_error_set = error_okay || error_fail || fatal_halt;

endmodule

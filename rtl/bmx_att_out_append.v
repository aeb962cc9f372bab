`include "bmx_att_defs.vh"

module bmx_att_out_append (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // the job whose writes are open, with its new tokens and row beats
    input wire [          `BMX_JOB_W-1:0] open_tag,
    input wire [     `BMX_ATT_ROWS_W-1:0] open_tokens,
    input wire [`BMX_ATT_ROW_BEATS_W-1:0] open_beats,
    input wire                            new_job_valid,
    input wire [          `BMX_JOB_W-1:0] new_job,

    // staging rows, filled by the append source reads
    input  wire                        rw_valid,
    input  wire [     `BMX_DEST_W-1:0] rw_dest,
    /* verilator lint_off UNUSEDSIGNAL */  // staging addresses are 5 bits
    input  wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `BMX_DATA_W-1:0] rw_data,
    input  wire                        apd_valid,
    output wire                        apd_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // rows are beat aligned
    input  wire [     `BMX_ADDR_W-1:0] apd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        apbuf_free_valid,
    output wire                        append_done_valid,
    output wire [      `BMX_JOB_W-1:0] append_done_job,

    // beats towards the write queues, one cycle after each issue
    input  wire                                      send_open,
    output wire                                      send_issue,
    output wire                                      beat_valid,
    output wire [                   `BMX_DATA_W-1:0] beat_data,
    output wire                                      beat_first,
    output wire                                      beat_last,
    output wire [                    `BMX_JOB_W-1:0] beat_job,
    output wire [`BMX_ADDR_W-`BMX_BEAT_OFFSET_W-1:0] beat_base,

    // append bursts queued and answered
    input wire append_pushed,
    input wire append_answered,

    // per tag: every appended row has been handed to the write queues
    output wire [`BMX_JOBS-1:0] handed,

    output wire append_idle
);

  localparam DATA_W = `BMX_DATA_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam JOBS = `BMX_JOBS;
  localparam BEAT_W = `BMX_ADDR_W - `BMX_BEAT_OFFSET_W;
  localparam BEATS_W = `BMX_ATT_ROW_BEATS_W;
  localparam STAGE_AW = `BMX_ATT_APPEND_AW;
  localparam STAGE_WORDS = `BMX_ATT_APPEND_BEATS;
  localparam SLOT_AW = STAGE_AW - 1;
  localparam ENTRY_W = BEAT_W + JOB_W + BEATS_W;
  localparam ROWS_LEFT_W = `BMX_ATT_ROWS_W + 1;
  localparam BURSTS_W = 7;

  // staging rows, used in turn
  reg  [BEATS_W-1:0] fill_reg                                                    [0:1];
  reg                head_row_reg;
  wire               stage_write = rw_valid && (rw_dest == `BMX_ATT_DEST_APPEND);
  wire               stage_row = rw_addr[SLOT_AW];
  wire               send_issue_int;
  reg  [SLOT_AW-1:0] send_beat_reg;
  wire [ DATA_W-1:0] stage_rd_data;

  bmx_ram_1r1w #(
      .WORDS (STAGE_WORDS),
      .WIDTH (DATA_W),
      .ADDR_W(STAGE_AW)
  ) u_stage (
      .clk    (clk),
      .wr_en  (stage_write),
      .wr_addr(rw_addr[STAGE_AW-1:0]),
      .wr_data(rw_data),
      .rd_en  (send_issue_int),
      .rd_addr({head_row_reg, send_beat_reg}),
      .rd_data(stage_rd_data)
  );

  // cache address of each staged row, in staging order
  wire               row_valid;
  wire [ENTRY_W-1:0] row_entry;
  wire               row_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // the level is watched by the checker
  wire [        1:0] row_level;
  /* verilator lint_on UNUSEDSIGNAL */

  bmx_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_rows (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(apd_valid),
      .s_ready(apd_ready),
      .s_data ({apd_addr[`BMX_ADDR_W-1:`BMX_BEAT_OFFSET_W], open_tag, open_beats}),
      .m_valid(row_valid),
      .m_ready(row_pop),
      .m_data (row_entry),
      .level  (row_level)
  );

  wire [ BEAT_W-1:0] row_base = row_entry[ENTRY_W-1-:BEAT_W];
  wire [  JOB_W-1:0] row_job = row_entry[BEATS_W+:JOB_W];
  wire [BEATS_W-1:0] row_beats = row_entry[BEATS_W-1:0];
  wire               row_poisoned = row_valid && poison[row_job];
  wire               row_staged = row_valid && (fill_reg[head_row_reg] == row_beats);
  wire [SLOT_AW-1:0] last_beat = row_beats[SLOT_AW-1:0] - 1'b1;
  wire               send_last = (send_beat_reg == last_beat);

  // a row leaves once it is staged and the write stream is free, and is
  // skipped when its job is poisoned
  assign send_issue_int = row_staged && !row_poisoned && send_open;
  wire row_sent = send_issue_int && send_last;
  assign row_pop = row_sent || row_poisoned;

  always @(posedge clk) begin : fill_update
    integer r;
    for (r = 0; r < 2; r = r + 1) begin
      if (!rst_n || flush) begin
        fill_reg[r] <= {BEATS_W{1'b0}};
      end else if (row_sent && (head_row_reg == r[0])) begin
        fill_reg[r] <= {BEATS_W{1'b0}};
      end else if (stage_write && (stage_row == r[0])) begin
        fill_reg[r] <= fill_reg[r] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head_row_reg  <= 1'b0;
      send_beat_reg <= {SLOT_AW{1'b0}};
    end else if (row_pop) begin
      head_row_reg  <= head_row_reg ^ row_sent;
      send_beat_reg <= {SLOT_AW{1'b0}};
    end else if (send_issue_int) begin
      send_beat_reg <= send_beat_reg + 1'b1;
    end
  end

  // beat stage, aligned with the staging read
  reg              beat_valid_reg;
  reg              beat_first_reg;
  reg              beat_last_reg;
  reg [ JOB_W-1:0] beat_job_reg;
  reg [BEAT_W-1:0] beat_base_reg;
  reg              free_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_reg <= 1'b0;
      free_reg       <= 1'b0;
    end else begin
      beat_valid_reg <= send_issue_int;
      free_reg       <= row_sent;
    end
  end

  always @(posedge clk) begin
    if (send_issue_int) begin
      beat_first_reg <= (send_beat_reg == {SLOT_AW{1'b0}});
      beat_last_reg  <= send_last;
      beat_job_reg   <= row_job;
      beat_base_reg  <= row_base;
    end
  end

  // the job being appended: rows still to hand over, and bursts queued but
  // not yet answered
  reg active_reg;
  reg [JOB_W-1:0] active_job_reg;
  reg [ROWS_LEFT_W-1:0] rows_left_reg;
  reg [BURSTS_W-1:0] bursts_reg;
  reg [JOBS-1:0] handed_reg;
  reg done_reg;
  reg [JOB_W-1:0] done_job_reg;

  wire start = apd_valid && apd_ready && !active_reg;
  wire active_poisoned = active_reg && poison[active_job_reg];
  wire all_answered = active_reg && (rows_left_reg == {ROWS_LEFT_W{1'b0}}) && !beat_valid_reg &&
      (bursts_reg == {BURSTS_W{1'b0}}) && !append_pushed;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      done_reg   <= 1'b0;
    end else begin
      done_reg <= all_answered && !active_poisoned;
      if (start) begin
        active_reg <= 1'b1;
      end else if (all_answered || active_poisoned) begin
        active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      active_job_reg <= open_tag;
      rows_left_reg  <= {open_tokens, 1'b0};
      bursts_reg     <= {BURSTS_W{1'b0}};
    end else begin
      if (row_sent) begin
        rows_left_reg <= rows_left_reg - 1'b1;
      end
      bursts_reg <= bursts_reg + {{(BURSTS_W - 1) {1'b0}}, append_pushed} -
          {{(BURSTS_W - 1) {1'b0}}, append_answered};
    end
    if (all_answered) begin
      done_job_reg <= active_job_reg;
    end
  end

  always @(posedge clk) begin : handed_update
    integer t;
    for (t = 0; t < JOBS; t = t + 1) begin
      if (!rst_n || flush) begin
        handed_reg[t] <= 1'b0;
      end else if (new_job_valid && (new_job == t[JOB_W-1:0])) begin
        handed_reg[t] <= 1'b0;
      end else if (row_sent && (rows_left_reg == {{(ROWS_LEFT_W - 1) {1'b0}}, 1'b1}) &&
                   (active_job_reg == t[JOB_W-1:0])) begin
        handed_reg[t] <= 1'b1;
      end
    end
  end

  assign send_issue = send_issue_int;
  assign beat_valid = beat_valid_reg;
  assign beat_data = stage_rd_data;
  assign beat_first = beat_first_reg;
  assign beat_last = beat_last_reg;
  assign beat_job = beat_job_reg;
  assign beat_base = beat_base_reg;
  assign apbuf_free_valid = free_reg;
  assign append_done_valid = done_reg;
  assign append_done_job = done_job_reg;
  assign handed = handed_reg;
  assign append_idle = !row_valid && !active_reg && !beat_valid_reg && !free_reg && !done_reg;

endmodule

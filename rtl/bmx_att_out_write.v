`include "bmx_att_defs.vh"

module bmx_att_out_write #(
    parameter BEAT_DEPTH = 8,
    parameter BEAT_PTR_W = 3,
    parameter HEAD_DEPTH = 8,
    parameter HEAD_PTR_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_JOBS-1:0] poison,
    input wire                 flush,

    // finished beats of one segment after another (a row, the statistics, an
    // appended row), the segment's first beat with its address
    input wire                                      in_valid,
    input wire [                   `BMX_DATA_W-1:0] in_data,
    input wire [                   `BMX_STRB_W-1:0] in_strb,
    input wire                                      in_first,
    input wire                                      in_last,
    input wire [                    `BMX_JOB_W-1:0] in_job,
    input wire [              `BMX_ATT_WKIND_W-1:0] in_kind,
    input wire [`BMX_ADDR_W-`BMX_BEAT_OFFSET_W-1:0] in_base,

    // room, for the credit of the beats in flight towards this unit
    output wire [BEAT_PTR_W:0] beat_level,
    output wire [HEAD_PTR_W:0] head_level,
    output wire                burst_open,

    output wire                        wq_valid,
    input  wire                        wq_ready,
    output wire [     `BMX_ADDR_W-1:0] wq_addr,
    output wire [`BMX_BURST_LEN_W-1:0] wq_len,
    output wire [      `BMX_JOB_W-1:0] wq_job,
    output wire                        wq_drop,
    output wire                        wd_valid,
    input  wire                        wd_ready,
    output wire [     `BMX_DATA_W-1:0] wd_data,
    output wire [     `BMX_STRB_W-1:0] wd_strb,
    input  wire                        wdone_valid,
    input  wire [      `BMX_JOB_W-1:0] wdone_job,
    input  wire [     `BMX_RESP_W-1:0] wdone_resp,

    output wire                   werr_valid,
    output wire [ `BMX_JOB_W-1:0] werr_job,
    output wire [ `BMX_ERR_W-1:0] werr_code,
    output wire [`BMX_RESP_W-1:0] werr_resp,

    // append bursts queued and answered
    output wire append_pushed,
    output wire append_answered,

    output wire write_idle
);

  localparam DATA_W = `BMX_DATA_W;
  localparam STRB_W = `BMX_STRB_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam KIND_W = `BMX_ATT_WKIND_W;
  localparam BEAT_W = `BMX_ADDR_W - `BMX_BEAT_OFFSET_W;
  localparam LEN_W = `BMX_BURST_LEN_W;
  localparam PAGE_BEAT_W = `BMX_PAGE_W - `BMX_BEAT_OFFSET_W;
  localparam ENTRY_W = STRB_W + DATA_W;
  localparam HEAD_W = 1 + BEAT_W + LEN_W + JOB_W + KIND_W;
  localparam KINDS = 2 * `BMX_WR_BURSTS;
  localparam KIND_PTR_W = 4;
  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [PAGE_BEAT_W-1:0] PAGE_LAST = {PAGE_BEAT_W{1'b1}};

  // poison through a register for the drop flag, because wq_drop is an
  // output. A header accepted in the cycle a bit rises is therefore written.
  reg [`BMX_JOBS-1:0] poison_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      poison_reg <= {`BMX_JOBS{1'b0}};
    end else begin
      poison_reg <= poison;
    end
  end

  // open burst
  reg open_reg;
  reg [BEAT_W-1:0] open_addr_reg;
  reg [LEN_W-1:0] open_len_reg;
  reg [JOB_W-1:0] open_job_reg;
  reg [KIND_W-1:0] open_kind_reg;
  reg [BEAT_W-1:0] next_addr_reg;

  // a beat of a poisoned job is not committed, and the committed beats of an
  // open burst of that job leave under a drop header
  wire in_poisoned = poison[in_job];
  wire commit = in_valid && !in_poisoned;
  wire open_drop = open_reg && poison[open_job_reg];

  wire [BEAT_W-1:0] beat_addr = in_first ? in_base : next_addr_reg;
  wire [BEAT_W-1:0] burst_addr = open_reg ? open_addr_reg : beat_addr;
  wire [LEN_W-1:0] burst_len = open_reg ? (open_len_reg + 1'b1) : {LEN_W{1'b0}};
  wire close = in_last || (burst_len == LEN_MAX) || (beat_addr[PAGE_BEAT_W-1:0] == PAGE_LAST);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      open_reg <= 1'b0;
    end else if (open_drop) begin
      open_reg <= 1'b0;
    end else if (commit) begin
      open_reg <= !close;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      next_addr_reg <= beat_addr + 1'b1;
      open_addr_reg <= burst_addr;
      open_len_reg  <= burst_len;
      open_job_reg  <= in_job;
      open_kind_reg <= in_kind;
    end
  end

  // beats
  wire [ENTRY_W-1:0] beat_out;

  bmx_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(BEAT_DEPTH),
      .PTR_W(BEAT_PTR_W)
  ) u_beats (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(commit),
      /* verilator lint_off PINCONNECTEMPTY */
      // beats are issued against the level, so there is always room
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data ({in_strb, in_data}),
      .m_valid(wd_valid),
      .m_ready(wd_ready),
      .m_data (beat_out),
      .level  (beat_level)
  );

  assign {wd_strb, wd_data} = beat_out;

  // headers
  wire head_push = open_drop || (commit && close);
  wire [HEAD_W-1:0] head_in = open_drop ?
      {1'b1, open_addr_reg, open_len_reg, open_job_reg, open_kind_reg} :
      {1'b0, burst_addr, burst_len, in_job, in_kind};
  wire head_valid;
  wire head_pop;
  wire [HEAD_W-1:0] head_data;

  bmx_fifo #(
      .WIDTH(HEAD_W),
      .DEPTH(HEAD_DEPTH),
      .PTR_W(HEAD_PTR_W)
  ) u_heads (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(head_push),
      /* verilator lint_off PINCONNECTEMPTY */
      // headers are counted in the same credit as the beats
      .s_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .s_data (head_in),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head_data),
      .level  (head_level)
  );

  wire              head_drop;
  wire [BEAT_W-1:0] head_addr;
  wire [ LEN_W-1:0] head_len;
  wire [ JOB_W-1:0] head_job;
  wire [KIND_W-1:0] head_kind;

  assign {head_drop, head_addr, head_len, head_job, head_kind} = head_data;

  // the kind of every burst that will be answered, in issue order
  wire kind_room;
  wire kind_valid;
  wire [KIND_W-1:0] kind_head;
  wire head_discard = head_drop || poison_reg[head_job];
  wire head_fire = head_valid && kind_room && wq_ready;
  wire kind_push = head_fire && !head_discard;
  /* verilator lint_off UNUSEDSIGNAL */  // the level is watched by the checker
  wire [KIND_PTR_W:0] kind_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_pop = head_fire;

  bmx_fifo #(
      .WIDTH(KIND_W),
      .DEPTH(KINDS),
      .PTR_W(KIND_PTR_W)
  ) u_kinds (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(kind_push),
      .s_ready(kind_room),
      .s_data (head_kind),
      .m_valid(kind_valid),
      .m_ready(wdone_valid),
      .m_data (kind_head),
      .level  (kind_level)
  );

  assign wq_valid = head_valid && kind_room;
  assign wq_addr  = {head_addr, {`BMX_BEAT_OFFSET_W{1'b0}}};
  assign wq_len   = head_len;
  assign wq_job   = head_job;
  assign wq_drop  = head_discard;

  // error responses with the code of their kind
  reg                    werr_valid_reg;
  reg  [      JOB_W-1:0] werr_job_reg;
  reg  [ `BMX_ERR_W-1:0] werr_code_reg;
  reg  [`BMX_RESP_W-1:0] werr_resp_reg;
  reg                    append_answered_reg;
  wire                   resp_error = wdone_valid && wdone_resp[`BMX_RESP_ERROR_BIT];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      werr_valid_reg      <= 1'b0;
      append_answered_reg <= 1'b0;
    end else begin
      werr_valid_reg      <= resp_error;
      append_answered_reg <= wdone_valid && (kind_head == `BMX_ATT_WKIND_APPEND);
    end
  end

  always @(posedge clk) begin
    if (resp_error) begin
      werr_job_reg  <= wdone_job;
      werr_resp_reg <= wdone_resp;
      case (kind_head)
        `BMX_ATT_WKIND_APPEND: werr_code_reg <= `BMX_ATT_ERR_APPEND_WRITE;
        `BMX_ATT_WKIND_STATS:  werr_code_reg <= `BMX_ATT_ERR_STATS_WRITE;
        default:               werr_code_reg <= `BMX_ATT_ERR_O_WRITE;
      endcase
    end
  end

  assign werr_valid = werr_valid_reg;
  assign werr_job = werr_job_reg;
  assign werr_code = werr_code_reg;
  assign werr_resp = werr_resp_reg;
  assign append_pushed = commit && close && !open_drop && (in_kind == `BMX_ATT_WKIND_APPEND);
  assign append_answered = append_answered_reg;
  assign burst_open = open_reg;

  assign write_idle = !open_reg && !wd_valid && !head_valid && !kind_valid && !werr_valid_reg &&
      !append_answered_reg;

endmodule

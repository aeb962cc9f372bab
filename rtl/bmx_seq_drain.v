`include "bmx_defs.vh"

module bmx_seq_drain (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // job order
    input wire [ `BMX_JOBS-1:0] poison,
    input wire                  gate_open,
    input wire [`BMX_JOB_W-1:0] gate_job,

    // finished block rows
    input wire                       row_valid,
    input wire [     `BMX_JOB_W-1:0] row_job,
    input wire [    `BMX_SLOT_W-1:0] row_slot0,
    input wire [   `BMX_BLOCK_W-1:0] row_bn,
    input wire [   `BMX_VALID_W-1:0] row_mv,
    input wire [`BMX_TILE_IDX_W-1:0] row_tm,
    input wire [`BMX_TILE_IDX_W-1:0] row_tn0,
    input wire                       row_first,
    input wire                       row_job_end,

    // drain commands
    output wire                    dr_valid,
    input  wire                    dr_ready,
    output wire [  `BMX_JOB_W-1:0] dr_job,
    output wire [ `BMX_SLOT_W-1:0] dr_slot0,
    output wire [`BMX_BLOCK_W-1:0] dr_bn,
    output wire [`BMX_VALID_W-1:0] dr_mv,
    input  wire                    dr_done,

    // store commands
    output wire                       st_valid,
    input  wire                       st_ready,
    output wire [     `BMX_JOB_W-1:0] st_job,
    output wire [`BMX_TILE_IDX_W-1:0] st_tm,
    output wire [`BMX_TILE_IDX_W-1:0] st_tn0,
    output wire [   `BMX_BLOCK_W-1:0] st_bn,
    output wire                       st_first,

    // store accounting
    output wire                  st_fire,
    output wire [`BMX_JOB_W-1:0] st_fire_job,
    output wire                  st_fire_job_end,

    // slot release
    output wire                  slot_drain_valid,
    output wire [`BMX_SLOTS-1:0] slot_drain_mask,
    output wire                  slot_free_valid,
    output wire [`BMX_SLOTS-1:0] slot_free_mask
);

  localparam ROW_W = `BMX_JOB_W + `BMX_SLOT_W + `BMX_BLOCK_W + `BMX_VALID_W + 2 * `BMX_TILE_IDX_W + 2;
  localparam QUEUE_DEPTH = `BMX_SLOTS;
  localparam [`BMX_BLOCK_W-1:0] BLOCK_TILES = `BMX_SLOTS;
  localparam QUEUE_PTR_W = `BMX_SLOT_W;

  // queue status, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                       pend_push_ready;
  wire [      QUEUE_PTR_W:0] pend_level;
  wire                       busy_push_ready;
  wire [      QUEUE_PTR_W:0] busy_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // pending block rows
  wire                       pend_valid;
  wire                       pend_pop;
  wire [          ROW_W-1:0] pend_data;
  wire [     `BMX_JOB_W-1:0] head_job;
  wire [    `BMX_SLOT_W-1:0] head_slot0;
  wire [   `BMX_BLOCK_W-1:0] head_bn;
  wire [   `BMX_VALID_W-1:0] head_mv;
  wire [`BMX_TILE_IDX_W-1:0] head_tm;
  wire [`BMX_TILE_IDX_W-1:0] head_tn0;
  wire                       head_first;
  wire                       head_job_end;

  // drains handed to the row units
  wire                       busy_valid;
  wire [     `BMX_SLOTS-1:0] busy_mask;

  // head progress
  reg                        committed_reg;
  reg                        committed_next;
  reg                        dr_sent_reg;
  reg                        dr_sent_next;
  reg                        st_sent_reg;
  reg                        st_sent_next;

  bmx_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(QUEUE_DEPTH),
      .PTR_W(QUEUE_PTR_W)
  ) u_pending (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(row_valid),
      .s_ready(pend_push_ready),
      .s_data ({row_job, row_slot0, row_bn, row_mv, row_tm, row_tn0, row_first, row_job_end}),
      .m_valid(pend_valid),
      .m_ready(pend_pop),
      .m_data (pend_data),
      .level  (pend_level)
  );

  assign {head_job, head_slot0, head_bn, head_mv, head_tm, head_tn0, head_first, head_job_end} = pend_data;

  // the head goes out once its job holds the C gate, and a poisoned head that
  // has not been offered is dropped
  wire head_open = gate_open && (gate_job == head_job) && !poison[head_job];
  wire head_go = pend_valid && (committed_reg || head_open);
  wire head_drop = pend_valid && !committed_reg && poison[head_job];
  wire dr_fire = dr_valid && dr_ready;
  wire st_fire_int = st_valid && st_ready;
  wire head_done = head_go && (dr_sent_reg || dr_fire) && (st_sent_reg || st_fire_int);

  assign pend_pop = head_done || head_drop;

  always @(*) begin
    committed_next = committed_reg;
    dr_sent_next   = dr_sent_reg;
    st_sent_next   = st_sent_reg;
    if (pend_pop) begin
      committed_next = 1'b0;
      dr_sent_next   = 1'b0;
      st_sent_next   = 1'b0;
    end else begin
      committed_next = committed_reg || head_go;
      dr_sent_next   = dr_sent_reg || dr_fire;
      st_sent_next   = st_sent_reg || st_fire_int;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      committed_reg <= 1'b0;
      dr_sent_reg   <= 1'b0;
      st_sent_reg   <= 1'b0;
    end else begin
      committed_reg <= committed_next;
      dr_sent_reg   <= dr_sent_next;
      st_sent_reg   <= st_sent_next;
    end
  end

  // slots of the head row
  wire [`BMX_SLOTS-1:0] row_ones = {`BMX_SLOTS{1'b1}} >> (BLOCK_TILES - head_bn);
  wire [`BMX_SLOTS-1:0] head_mask = row_ones << head_slot0;

  bmx_fifo #(
      .WIDTH(`BMX_SLOTS),
      .DEPTH(QUEUE_DEPTH),
      .PTR_W(QUEUE_PTR_W)
  ) u_busy (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (flush),
      .s_valid(dr_fire),
      .s_ready(busy_push_ready),
      .s_data (head_mask),
      .m_valid(busy_valid),
      .m_ready(dr_done),
      .m_data (busy_mask),
      .level  (busy_level)
  );

  assign dr_valid         = head_go && !dr_sent_reg;
  assign dr_job           = head_job;
  assign dr_slot0         = head_slot0;
  assign dr_bn            = head_bn;
  assign dr_mv            = head_mv;

  assign st_valid         = head_go && !st_sent_reg;
  assign st_job           = head_job;
  assign st_tm            = head_tm;
  assign st_tn0           = head_tn0;
  assign st_bn            = head_bn;
  assign st_first         = head_first;

  assign st_fire          = st_fire_int;
  assign st_fire_job      = head_job;
  assign st_fire_job_end  = head_job_end;

  assign slot_drain_valid = dr_fire;
  assign slot_drain_mask  = head_mask;
  assign slot_free_valid  = dr_done && busy_valid;
  assign slot_free_mask   = busy_mask;

endmodule

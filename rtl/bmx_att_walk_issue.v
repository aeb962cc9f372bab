`include "bmx_att_defs.vh"

module bmx_att_walk_issue (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire kill,

    // job
    input wire [ `BMX_JOBS-1:0] poison,
    input wire [`BMX_JOB_W-1:0] job,

    // table reads
    input  wire                        table_valid,
    output wire                        table_take,
    input  wire [     `BMX_ADDR_W-1:0] table_addr,
    input  wire [    `BMX_BYTES_W-1:0] table_bytes,
    input  wire [`BMX_DEST_ADDR_W-1:0] table_dest_addr,

    // append sources
    input  wire                        append_valid,
    output wire                        append_take,
    input  wire [     `BMX_ADDR_W-1:0] append_addr,
    input  wire [    `BMX_BYTES_W-1:0] append_bytes,
    input  wire [`BMX_DEST_ADDR_W-1:0] append_dest_addr,

    // query rows
    input  wire                        q_valid,
    output wire                        q_take,
    input  wire [     `BMX_ADDR_W-1:0] q_addr,
    input  wire [    `BMX_BYTES_W-1:0] q_bytes,
    input  wire [`BMX_DEST_ADDR_W-1:0] q_dest_addr,

    // key and value rows
    input  wire                        kv_valid,
    output wire                        kv_take,
    input  wire [     `BMX_ADDR_W-1:0] kv_addr,
    input  wire [    `BMX_BYTES_W-1:0] kv_bytes,
    input  wire [     `BMX_DEST_W-1:0] kv_dest,
    input  wire [`BMX_DEST_ADDR_W-1:0] kv_dest_addr,

    // read requests
    output wire                        rq_valid,
    input  wire                        rq_ready,
    output wire [     `BMX_ADDR_W-1:0] rq_addr,
    output wire [    `BMX_BYTES_W-1:0] rq_bytes,
    output wire [      `BMX_JOB_W-1:0] rq_job,
    output wire [     `BMX_DEST_W-1:0] rq_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr
);

  localparam ADDR_W = `BMX_ADDR_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam DEST_W = `BMX_DEST_W;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam BYTES_W = `BMX_BYTES_W;

  // table reads first, then append sources, Q, and K and V
  reg out_valid_reg;
  reg [ADDR_W-1:0] out_addr_reg;
  reg [BYTES_W-1:0] out_bytes_reg;
  reg [JOB_W-1:0] out_job_reg;
  reg [DEST_W-1:0] out_dest_reg;
  reg [DEST_ADDR_W-1:0] out_dest_addr_reg;

  wire out_poisoned = poison[out_job_reg];
  wire out_free = !out_valid_reg || rq_ready || out_poisoned;
  wire offer_open = out_free && !kill;
  assign table_take = offer_open && table_valid;
  assign append_take = offer_open && !table_valid && append_valid;
  assign q_take = offer_open && !table_valid && !append_valid && q_valid;
  assign kv_take = offer_open && !table_valid && !append_valid && !q_valid && kv_valid;
  wire out_load = table_take || append_take || q_take || kv_take;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= out_load;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_job_reg <= job;
      if (table_take) begin
        out_addr_reg      <= table_addr;
        out_bytes_reg     <= table_bytes;
        out_dest_reg      <= `BMX_ATT_DEST_TABLE;
        out_dest_addr_reg <= table_dest_addr;
      end else if (append_take) begin
        out_addr_reg      <= append_addr;
        out_bytes_reg     <= append_bytes;
        out_dest_reg      <= `BMX_ATT_DEST_APPEND;
        out_dest_addr_reg <= append_dest_addr;
      end else if (q_take) begin
        out_addr_reg      <= q_addr;
        out_bytes_reg     <= q_bytes;
        out_dest_reg      <= `BMX_ATT_DEST_Q;
        out_dest_addr_reg <= q_dest_addr;
      end else begin
        out_addr_reg      <= kv_addr;
        out_bytes_reg     <= kv_bytes;
        out_dest_reg      <= kv_dest;
        out_dest_addr_reg <= kv_dest_addr;
      end
    end
  end

  assign rq_valid = out_valid_reg && !out_poisoned;
  assign rq_addr = out_addr_reg;
  assign rq_bytes = out_bytes_reg;
  assign rq_job = out_job_reg;
  assign rq_dest = out_dest_reg;
  assign rq_dest_addr = out_dest_addr_reg;

endmodule

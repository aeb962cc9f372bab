`include "bmx_defs.vh"

module bmx_agen_walk_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic poisoned,

    // run setup
    input logic                         run_load,
    input logic [      `BMX_KIND_W-1:0] run_kind,
    input logic                         run_half,
    input logic [     `BMX_PITCH_W-1:0] run_pitch,
    input logic [     `BMX_BANK_AW-1:0] run_base,
    input logic [`BMX_PANEL_ROWS_W-1:0] run_rows,
    input logic [`BMX_PANEL_ROWS_W-1:0] run_row_bytes,
    input logic [      `BMX_ADDR_W-1:0] run_addr,
    input logic [    `BMX_STRIDE_W-1:0] run_stride,
    input logic                         run_coalesce,
    input logic [      `BMX_ADDR_W-1:0] run_ptr,
    input logic                         active,

    // one request per step
    input logic                        step,
    input logic [     `BMX_ADDR_W-1:0] step_addr,
    input logic [    `BMX_BYTES_W-1:0] step_bytes,
    input logic [                 4:0] step_rows,
    input logic                        step_last,
    input logic [`BMX_DEST_ADDR_W-1:0] step_dest,

    // request register
    input logic                    out_valid,
    input logic [ `BMX_ADDR_W-1:0] out_addr,
    input logic [`BMX_BYTES_W-1:0] out_bytes,
    input logic [             4:0] out_rows,

    input logic                   end_valid,
    input logic [`BMX_ADDR_W-1:0] end_ptr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // run under the walker, kept in plain arithmetic
  logic [`BMX_KIND_W-1:0] kind_q;
  logic half_q;
  logic [`BMX_PITCH_W-1:0] pitch_q;
  logic [`BMX_BANK_AW-1:0] base_q;
  logic [`BMX_PANEL_ROWS_W-1:0] rows_q;
  logic [`BMX_PANEL_ROWS_W-1:0] row_bytes_q;
  logic [`BMX_ADDR_W-1:0] addr_q;
  logic [`BMX_STRIDE_W-1:0] stride_q;
  logic coalesce_q;
  logic [`BMX_ADDR_W-1:0] ptr_q;
  int unsigned next_row_q;

  always_ff @(posedge clk) begin
    if (run_load) begin
      kind_q      <= run_kind;
      half_q      <= run_half;
      pitch_q     <= run_pitch;
      base_q      <= run_base;
      rows_q      <= run_rows;
      row_bytes_q <= run_row_bytes;
      addr_q      <= run_addr;
      stride_q    <= run_stride;
      coalesce_q  <= run_coalesce;
      ptr_q       <= run_ptr;
      next_row_q  <= 0;
    end else if (step) begin
      next_row_q <= next_row_q + step_rows;
    end
  end

  function automatic logic [`BMX_ADDR_W-1:0] row_addr(input int unsigned row);
    return addr_q + `BMX_ADDR_W'(row) * `BMX_ADDR_W'(stride_q);
  endfunction

  function automatic logic [`BMX_DEST_ADDR_W-1:0] row_dest(input int unsigned row);
    logic [2:0] offset;
    if (kind_q[1]) return {4'd0, half_q, 7'd0} + `BMX_DEST_ADDR_W'(16 * row);
    offset = kind_q[0] ? `BMX_B_BANK_OFFSET : `BMX_A_BANK_OFFSET;
    return {half_q, 3'(row + offset), 8'(base_q + (row / 8) * pitch_q)};
  endfunction

  function automatic int unsigned beats(input logic [`BMX_ADDR_W-1:0] addr,
                                        input logic [`BMX_BYTES_W-1:0] bytes);
    return (int'(addr[4:0]) + int'(bytes) + 31) / 32;
  endfunction

  // every panel row is requested exactly once, in order, at its address and placement
  a_step_row_addr :
  assert property (step |-> step_addr == row_addr(next_row_q));
  a_step_row_dest :
  assert property (step |-> step_dest == row_dest(next_row_q));
  a_step_rows :
  assert property (step |-> (step_rows != 5'd0) && (step_rows <= 5'd16)
                   && (int'(step_bytes) == int'(step_rows) * int'(row_bytes_q)));
  a_step_inside :
  assert property (step |-> next_row_q + step_rows <= rows_q);
  a_step_last :
  assert property (step |-> step_last == (next_row_q + step_rows == rows_q));
  a_several_rows_coalesced :
  assert property (step && (step_rows > 5'd1) |-> coalesce_q);
  a_end_ptr :
  assert property (end_valid |-> end_ptr == ptr_q + `BMX_ADDR_W'(rows_q) * `BMX_ADDR_W'(stride_q));
  a_no_step_idle :
  assert property (step |-> active);

  // a request of several rows stays inside 4 KiB and one burst; a single row longer than that
  // is split by the AXI master on one read ID
  a_rq_page :
  assert property (out_valid && (out_rows > 5'd1) |->
                   int'(out_addr[11:0]) + int'(out_bytes) <= 4096);
  a_rq_burst :
  assert property (out_valid && (out_rows > 5'd1) |-> beats(out_addr, out_bytes) <= `BMX_MAX_BURST);

  c_several_rows :
  cover property (out_valid && (out_rows > 5'd1));
  c_page_cut :
  cover property (out_valid && (out_rows > 5'd1) && int'(out_addr[11:0]) + int'(out_bytes) == 4096);
  c_unaligned_run :
  cover property (out_valid && (out_rows > 5'd1) && (out_addr[4:0] != 5'd0));
  c_poisoned_run :
  cover property (active && poisoned);

endmodule

bind bmx_agen_walk bmx_agen_walk_checker u_walk_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .poisoned     (poisoned),
    .run_load     (run_load),
    .run_kind     (run_kind),
    .run_half     (run_half),
    .run_pitch    (run_pitch),
    .run_base     (run_base),
    .run_rows     (run_rows),
    .run_row_bytes(run_row_bytes),
    .run_addr     ({run_ptr[47:24] + {23'd0, run_addr_carry}, run_addr_low}),
    .run_stride   (run_stride),
    .run_coalesce (run_coalesce),
    .run_ptr      (run_ptr),
    .active       (active_reg),
    .step         (step),
    .step_addr    ({addr_hi_reg + {23'd0, addr_carry_reg}, addr_lo_reg}),
    .step_bytes   (req_bytes),
    .step_rows    (req_rows),
    .step_last    (req_last),
    .step_dest    (dest),
    .out_valid    (out_valid_reg),
    .out_addr     (out_addr_reg),
    .out_bytes    (out_bytes_reg),
    .out_rows     (out_rows_reg),
    .end_valid    (end_valid),
    .end_ptr      (end_ptr)
);

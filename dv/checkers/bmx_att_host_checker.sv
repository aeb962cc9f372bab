`include "bmx_att_defs.vh"

module bmx_att_host_checker (
    input logic clk,
    input logic rst_n,

    // validation
    input logic                  check_start,
    input logic                  check_idle,
    input logic                  check_read_error,
    input logic                  check_done,
    input logic [`BMX_ERR_W-1:0] check_code
);

  // validation, one descriptor at a time, with a known code
  logic read_error_reg;

  always_ff @(posedge clk) begin
    if (check_start) read_error_reg <= check_read_error;
  end

  a_check_one :
  assert property (@(posedge clk) disable iff (!rst_n) check_start |-> check_idle);
  a_check_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_done |-> (check_code <= `BMX_ATT_ERR_NO_POSITION) ||
                   (check_code == `BMX_ATT_ERR_DESC_READ));
  a_check_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_done |-> read_error_reg == (check_code == `BMX_ATT_ERR_DESC_READ));

  for (genvar c = 1; c <= 5; c++) begin : g_code
    c_check_code :
    cover property (@(posedge clk) disable iff (!rst_n) check_done && check_code == 8'(c));
  end

endmodule

bind bmx_att_host bmx_att_host_checker u_checker (.*);

`timescale 1ns / 1ps

module tb_att_top;
  import bmx_att_tb_pkg::*;

  // a build without the engine runs the model's own tests alone
`ifndef ATT_MODEL_ONLY
`define BMX_TB_DUT bmx_att_top
`endif
`include "tb_harness.svh"

`ifndef ATT_MODEL_ONLY
  // rready stays high out of reset, from the second cycle on
  logic [1:0] cycles_out_of_reset;
  always @(posedge clk) begin
    if (host_if.rst_n !== 1'b1) cycles_out_of_reset <= 0;
    else begin
      if (cycles_out_of_reset == 2 && mem_if.rready !== 1'b1)
        tb_error($sformatf("rready low at cycle %0d", host_if.cycle));
      if (cycles_out_of_reset != 2) cycles_out_of_reset <= cycles_out_of_reset + 1;
    end
  end
`endif

  initial begin
    string name;
    int seed;
    att_env environment;
    att_test_base test;
    host_if.rst_n = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "att_model_check";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("MAX_CYCLES=%d", watchdog_limit));
    void'($urandom(seed));
    environment = new(host_if, mem_if);
    test = att_test_select::create(name, environment);
    if (test == null) $fatal(1, "TEST FAILED: no test named %s", name);
`ifdef ATT_MODEL_ONLY
    if (name != "att_model_check") $fatal(1, "TEST FAILED: %s needs the engine", name);
`endif
    $display("test %s seed %0d", name, seed);
    test.run();
    if (error_count != 0) begin
      $display("TEST FAILED: %0d errors", error_count);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end
endmodule

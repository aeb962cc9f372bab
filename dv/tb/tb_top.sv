`timescale 1ns / 1ps

module tb_top;
  import bmx_tb_pkg::*;

`define BMX_TB_DUT bmx_top
`include "tb_harness.svh"

  // rready stays high apart from single cycles
  logic rready_low;
  always @(posedge clk) begin
    if (host_if.rst_n && reset_seen) begin
      if (!mem_if.rready && rready_low) tb_error("rready low for two cycles in a row");
      rready_low <= !mem_if.rready;
    end else rready_low <= 0;
  end

  initial begin
    string name;
    int seed;
    env environment;
    test_base test;
    host_if.rst_n = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "int8_32";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("MAX_CYCLES=%d", watchdog_limit));
    void'($urandom(seed));
    environment = new(host_if, mem_if);
    test = test_select::create(name, environment);
    if (test == null) $fatal(1, "TEST FAILED: no test named %s", name);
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

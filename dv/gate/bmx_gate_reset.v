`timescale 1ns / 1ps

module bmx_gate_reset #(
    parameter WIDTH        = 1,
    parameter NAMES        = "",
    parameter RESET_CYCLES = 8,
    parameter RUN_CYCLES   = 64,
    parameter RESET_LOW_W  = 0
) (
    output reg              clk,
    output reg              rst_n,
    input  wire [WIDTH-1:0] control
);

  // the top RESET_LOW_W bits of control are port handshakes that the reset
  // rule holds low
  localparam [WIDTH-1:0] RESET_LOW = ~({WIDTH{1'b1}} >> RESET_LOW_W);

  integer cycle;
  integer errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // handshakes held low in reset are checked from time zero, every control
  // output from the first clock edge in reset onwards
  task check;
    input integer since_edge;
    begin
      if (!rst_n && (control & RESET_LOW) !== {WIDTH{1'b0}}) begin
        $display("FAIL cycle %0d: not low in reset %b (%0s)", cycle, control & RESET_LOW, NAMES);
        errors = errors + 1;
      end
      if (since_edge && ^control === 1'bx) begin
        $display("FAIL cycle %0d: unknown %b (%0s)", cycle, control, NAMES);
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    #1;
    cycle = 0;
    check(0);

    for (cycle = 1; cycle <= RESET_CYCLES + RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check(1);
      if (cycle == RESET_CYCLES) begin
        rst_n = 1'b1;
      end
    end

    if (errors == 0) begin
      $display("PASS gate reset: %0d control outputs known from the first reset edge", WIDTH);
    end
    $finish;
  end

endmodule

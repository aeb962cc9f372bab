// register map, shared by the matrix and attention engines
localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_CTRL = 12'h004;
localparam bit [11:0] REG_STATUS = 12'h008;
localparam bit [11:0] REG_IRQ_STATUS = 12'h00C;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
localparam bit [11:0] REG_RING_BASE_LO = 12'h014;
localparam bit [11:0] REG_RING_BASE_HI = 12'h018;
localparam bit [11:0] REG_RING_SIZE = 12'h01C;
localparam bit [11:0] REG_RING_TAIL = 12'h020;
localparam bit [11:0] REG_RING_HEAD = 12'h024;
localparam bit [11:0] REG_COMP_BASE_LO = 12'h028;
localparam bit [11:0] REG_COMP_BASE_HI = 12'h02C;
localparam bit [11:0] REG_ERROR_INFO = 12'h030;
localparam bit [11:0] REG_JOB_COUNT = 12'h034;

int unsigned error_count;
longint watchdog_limit = 2_000_000;

function automatic void tb_error(string message);
  error_count++;
  $display("ERROR: %s", message);
  if (error_count >= 50) $fatal(1, "TEST FAILED: too many errors");
endfunction

function automatic void tb_info(string message);
  $display("%s", message);
endfunction

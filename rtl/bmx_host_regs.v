`include "bmx_defs.vh"

module bmx_host_regs #(
    parameter RING_LO = 6,
    parameter [`BMX_REG_DATA_W-1:0] ID_VALUE = `BMX_ID_VALUE
) (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire [`BMX_REG_ADDR_W-1:0] s_axil_awaddr,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [`BMX_REG_DATA_W-1:0] s_axil_wdata,
    input  wire [`BMX_REG_STRB_W-1:0] s_axil_wstrb,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    output wire [    `BMX_RESP_W-1:0] s_axil_bresp,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    input  wire [`BMX_REG_ADDR_W-1:0] s_axil_araddr,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    output wire [`BMX_REG_DATA_W-1:0] s_axil_rdata,
    output wire [    `BMX_RESP_W-1:0] s_axil_rresp,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,

    output wire irq,

    // configuration
    output wire                         enable,
    output wire                         resume,
    output wire                         ring_reset,
    output wire [`BMX_ADDR_W-1:RING_LO] ring_base,
    output wire [     `BMX_INDEX_W-1:0] ring_mask,
    output wire [     `BMX_INDEX_W-1:0] ring_tail,
    output wire [      `BMX_ADDR_W-1:5] comp_base,

    // status
    input wire                       busy,
    input wire                       halted,
    input wire [     `BMX_ERR_W-1:0] halt_code,
    input wire [   `BMX_INDEX_W-1:0] ring_head,
    input wire [   `BMX_INDEX_W-1:0] error_index,
    input wire [    `BMX_RESP_W-1:0] error_resp,
    input wire [`BMX_REG_DATA_W-1:0] job_count,
    input wire                       irq_done_set,
    input wire                       irq_error_set
);

  localparam ADDR_W = `BMX_REG_ADDR_W;
  localparam DATA_W = `BMX_REG_DATA_W;
  localparam INDEX_W = `BMX_INDEX_W;
  localparam COMP_LO = 5;
  localparam BASE_HI_W = `BMX_ADDR_W - 32;
  localparam SIZE_W = 5;
  localparam [SIZE_W-1:0] SIZE_MIN = 5'd1;
  localparam [SIZE_W-1:0] SIZE_MAX = 5'd16;

  // write channel
  reg                          aw_full_reg;
  reg  [           ADDR_W-1:0] aw_addr_reg;
  reg                          w_full_reg;
  reg  [           DATA_W-1:0] w_data_reg;
  reg  [                  3:0] w_strb_reg;
  reg                          b_valid_reg;
  reg  [                  1:0] b_resp_reg;

  // read channel
  reg                          r_valid_reg;
  reg  [           DATA_W-1:0] r_data_reg;

  // registers
  reg                          enable_reg;
  reg  [                  1:0] irq_status_reg;
  reg  [                  1:0] irq_enable_reg;
  reg  [`BMX_ADDR_W-1:RING_LO] ring_base_reg;
  reg  [           SIZE_W-1:0] ring_size_reg;
  reg  [          INDEX_W-1:0] ring_tail_reg;
  reg  [`BMX_ADDR_W-1:COMP_LO] comp_base_reg;

  wire                         aw_take = s_axil_awvalid && s_axil_awready;
  wire                         w_take = s_axil_wvalid && s_axil_wready;
  wire                         ar_take = s_axil_arvalid && s_axil_arready;

  assign s_axil_awready = rst_n && !aw_full_reg && !b_valid_reg;
  assign s_axil_wready  = rst_n && !w_full_reg && !b_valid_reg;
  assign s_axil_bvalid  = rst_n && b_valid_reg;
  assign s_axil_bresp   = b_resp_reg;
  assign s_axil_arready = rst_n && !r_valid_reg;
  assign s_axil_rvalid  = rst_n && r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = `BMX_RESP_OKAY;

  // the write is performed in the cycle that completes address and data, so a register
  // written from the bus is visible one cycle after the handshake
  wire wr_fire = (aw_full_reg || aw_take) && (w_full_reg || w_take);
  /* verilator lint_off UNUSEDSIGNAL */
  // byte lane bits of the address are not decoded, accesses are whole words
  wire [ADDR_W-1:0] wr_addr = aw_full_reg ? aw_addr_reg : s_axil_awaddr;
  wire [ADDR_W-1:0] rd_addr = s_axil_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0] wr_data = w_full_reg ? w_data_reg : s_axil_wdata;
  wire [3:0] wr_strb = w_full_reg ? w_strb_reg : s_axil_wstrb;
  wire [ADDR_W-1:0] wr_offset = {wr_addr[ADDR_W-1:2], 2'b00};
  wire [ADDR_W-1:0] rd_offset = {rd_addr[ADDR_W-1:2], 2'b00};
  wire [DATA_W-1:0] strb_mask = {
    {8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}
  };

  wire sel_ctrl = (wr_offset == `BMX_REG_CTRL);
  wire sel_irq_status = (wr_offset == `BMX_REG_IRQ_STATUS);
  wire sel_irq_enable = (wr_offset == `BMX_REG_IRQ_ENABLE);
  wire sel_ring_base_lo = (wr_offset == `BMX_REG_RING_BASE_LO);
  wire sel_ring_base_hi = (wr_offset == `BMX_REG_RING_BASE_HI);
  wire sel_ring_size = (wr_offset == `BMX_REG_RING_SIZE);
  wire sel_ring_tail = (wr_offset == `BMX_REG_RING_TAIL);
  wire sel_comp_base_lo = (wr_offset == `BMX_REG_COMP_BASE_LO);
  wire sel_comp_base_hi = (wr_offset == `BMX_REG_COMP_BASE_HI);

  wire sel_ring_setup = sel_ring_base_lo || sel_ring_base_hi || sel_ring_size;
  wire sel_idle_only = sel_ring_setup || sel_comp_base_lo || sel_comp_base_hi;
  wire wr_reject = sel_idle_only && busy;
  wire wr_apply = wr_fire && !wr_reject;

  // current values as the bus sees them
  wire [DATA_W-1:0] ctrl_value = {{(DATA_W - 1) {1'b0}}, enable_reg};
  wire [DATA_W-1:0] status_value = {16'd0, halt_code, 6'd0, halted, busy};
  wire [DATA_W-1:0] irq_status_value = {{(DATA_W - 2) {1'b0}}, irq_status_reg};
  wire [DATA_W-1:0] irq_enable_value = {{(DATA_W - 2) {1'b0}}, irq_enable_reg};
  wire [DATA_W-1:0] ring_base_lo_value = {ring_base_reg[31:RING_LO], {RING_LO{1'b0}}};
  wire [DATA_W-1:0] ring_base_hi_value = {
    {(DATA_W - BASE_HI_W) {1'b0}}, ring_base_reg[`BMX_ADDR_W-1:32]
  };
  wire [DATA_W-1:0] ring_size_value = {{(DATA_W - SIZE_W) {1'b0}}, ring_size_reg};
  wire [DATA_W-1:0] ring_tail_value = {{(DATA_W - INDEX_W) {1'b0}}, ring_tail_reg};
  wire [DATA_W-1:0] ring_head_value = {{(DATA_W - INDEX_W) {1'b0}}, ring_head};
  wire [DATA_W-1:0] comp_base_lo_value = {comp_base_reg[31:COMP_LO], {COMP_LO{1'b0}}};
  wire [DATA_W-1:0] comp_base_hi_value = {
    {(DATA_W - BASE_HI_W) {1'b0}}, comp_base_reg[`BMX_ADDR_W-1:32]
  };
  wire [DATA_W-1:0] error_info_value = {{(DATA_W - INDEX_W - 2) {1'b0}}, error_resp, error_index};

  function [DATA_W-1:0] register_value;
    input [ADDR_W-1:0] offset;
    begin
      case (offset)
        `BMX_REG_ID:           register_value = ID_VALUE;
        `BMX_REG_CTRL:         register_value = ctrl_value;
        `BMX_REG_STATUS:       register_value = status_value;
        `BMX_REG_IRQ_STATUS:   register_value = irq_status_value;
        `BMX_REG_IRQ_ENABLE:   register_value = irq_enable_value;
        `BMX_REG_RING_BASE_LO: register_value = ring_base_lo_value;
        `BMX_REG_RING_BASE_HI: register_value = ring_base_hi_value;
        `BMX_REG_RING_SIZE:    register_value = ring_size_value;
        `BMX_REG_RING_TAIL:    register_value = ring_tail_value;
        `BMX_REG_RING_HEAD:    register_value = ring_head_value;
        `BMX_REG_COMP_BASE_LO: register_value = comp_base_lo_value;
        `BMX_REG_COMP_BASE_HI: register_value = comp_base_hi_value;
        `BMX_REG_ERROR_INFO:   register_value = error_info_value;
        `BMX_REG_JOB_COUNT:    register_value = job_count;
        default:               register_value = {DATA_W{1'b0}};
      endcase
    end
  endfunction

  // byte-merged write value
  wire [DATA_W-1:0] wr_merged = (register_value(wr_offset) & ~strb_mask) | (wr_data & strb_mask);
  wire [1:0] irq_clear = (wr_apply && sel_irq_status) ? (wr_data[1:0] & strb_mask[1:0]) : 2'b00;

  // ring size, clamped to 1 to 16 entries log2
  wire [SIZE_W-1:0] ring_log2 = (ring_size_reg < SIZE_MIN) ? SIZE_MIN :
                                (ring_size_reg > SIZE_MAX) ? SIZE_MAX : ring_size_reg;
  assign ring_mask = ~({INDEX_W{1'b1}} << ring_log2);

  assign enable = enable_reg;
  assign resume = wr_apply && sel_ctrl && wr_strb[0] && wr_data[`BMX_CTRL_RESUME];
  assign ring_reset = wr_apply && sel_ring_setup;
  assign ring_base = ring_base_reg;
  assign ring_tail = ring_tail_reg;
  assign comp_base = comp_base_reg;
  assign irq = rst_n && ((irq_status_reg & irq_enable_reg) != 2'b00);

  // write channel
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
      b_resp_reg  <= `BMX_RESP_OKAY;
    end else begin
      if (wr_fire) begin
        aw_full_reg <= 1'b0;
        w_full_reg  <= 1'b0;
        b_valid_reg <= 1'b1;
        b_resp_reg  <= wr_reject ? `BMX_RESP_SLVERR : `BMX_RESP_OKAY;
      end else begin
        if (aw_take) begin
          aw_full_reg <= 1'b1;
        end
        if (w_take) begin
          w_full_reg <= 1'b1;
        end
        if (b_valid_reg && s_axil_bready) begin
          b_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (aw_take) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // read channel
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else if (ar_take) begin
      r_valid_reg <= 1'b1;
    end else if (s_axil_rready) begin
      r_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      r_data_reg <= register_value(rd_offset);
    end
  end

  // control and configuration registers
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b0;
      irq_status_reg <= 2'b00;
      irq_enable_reg <= 2'b00;
      ring_base_reg  <= {(`BMX_ADDR_W - RING_LO) {1'b0}};
      ring_size_reg  <= {SIZE_W{1'b0}};
      ring_tail_reg  <= {INDEX_W{1'b0}};
      comp_base_reg  <= {(`BMX_ADDR_W - COMP_LO) {1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_clear) | {irq_error_set, irq_done_set};
      if (wr_apply && sel_ctrl) begin
        enable_reg <= wr_merged[`BMX_CTRL_ENABLE];
      end
      if (wr_apply && sel_irq_enable) begin
        irq_enable_reg <= wr_merged[1:0];
      end
      if (wr_apply && sel_ring_base_lo) begin
        ring_base_reg[31:RING_LO] <= wr_merged[31:RING_LO];
      end
      if (wr_apply && sel_ring_base_hi) begin
        ring_base_reg[`BMX_ADDR_W-1:32] <= wr_merged[BASE_HI_W-1:0];
      end
      if (wr_apply && sel_ring_size) begin
        ring_size_reg <= wr_merged[SIZE_W-1:0];
      end
      if (ring_reset) begin
        ring_tail_reg <= {INDEX_W{1'b0}};
      end else if (wr_apply && sel_ring_tail) begin
        ring_tail_reg <= wr_merged[INDEX_W-1:0] & ring_mask;
      end
      if (wr_apply && sel_comp_base_lo) begin
        comp_base_reg[31:COMP_LO] <= wr_merged[31:COMP_LO];
      end
      if (wr_apply && sel_comp_base_hi) begin
        comp_base_reg[`BMX_ADDR_W-1:32] <= wr_merged[BASE_HI_W-1:0];
      end
    end
  end

endmodule

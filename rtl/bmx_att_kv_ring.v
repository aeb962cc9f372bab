`include "bmx_att_defs.vh"

module bmx_att_kv_ring #(
    parameter SKEW = 0
) (
    input wire clk,
    input wire rst_n,

    // log2 of the beats per row
    input wire [2:0] row_shift,

    // beats from the read stream
    input wire                        wr_valid,
    input wire [`BMX_ATT_RING_AW-1:0] wr_addr,
    input wire [     `BMX_DATA_W-1:0] wr_data,

    // reads, the beat one cycle after the request
    input  wire                        rd_valid,
    input  wire [`BMX_ATT_RING_AW-1:0] rd_addr,
    output reg  [     `BMX_DATA_W-1:0] rd_beat,

    output wire idle
);

  localparam AW = `BMX_ATT_RING_AW;
  localparam DATA_W = `BMX_DATA_W;
  localparam BANKS = 4;
  localparam BANK_W = 2;
  localparam WORD_W = AW - BANK_W;
  localparam WORDS = 1 << WORD_W;
  localparam ENTRIES = 8;
  localparam ENTRY_W = 3;

  // Bank of a ring beat. The low address bits spread the beats of a row over
  // the four banks. In the value ring they are also turned by the low bits of
  // the position, so that reads of one dimension slice over consecutive
  // positions walk the banks as well.
  function [BANK_W-1:0] bank_of;
    input [5:0] addr;
    input [2:0] shift;
    reg [BANK_W-1:0] turn;
    begin
      case (shift)
        3'd1: turn = addr[2:1];
        3'd2: turn = addr[3:2];
        3'd3: turn = addr[4:3];
        default: turn = addr[5:4];
      endcase
      bank_of = (SKEW != 0) ? (addr[BANK_W-1:0] ^ turn) : addr[BANK_W-1:0];
    end
  endfunction

  wire [BANK_W-1:0] wr_bank = bank_of(wr_addr[5:0], row_shift);
  wire [BANK_W-1:0] rd_bank = bank_of(rd_addr[5:0], row_shift);

  // a read of the beat read in the previous cycle takes it from the hold
  // register and leaves the banks free
  reg rd_valid_past_reg;
  reg [AW-1:0] rd_addr_past_reg;
  wire reuse = rd_valid && rd_valid_past_reg && (rd_addr == rd_addr_past_reg);
  wire rd_access = rd_valid && !reuse;

  // write pool, in each bank's order
  reg [ENTRIES-1:0] entry_valid_reg;
  reg [ENTRIES-1:0] entry_valid_next;
  reg [AW-1:0] entry_addr_reg[0:ENTRIES-1];
  reg [DATA_W-1:0] entry_data_reg[0:ENTRIES-1];

  wire [BANKS-1:0] queue_valid;
  wire [BANKS*ENTRY_W-1:0] queue_head;
  wire [BANKS-1:0] busy;
  wire [BANKS-1:0] commit;

  // lowest free entry
  reg [ENTRY_W-1:0] free_index;

  always @(*) begin : free_logic
    integer k;
    free_index = {ENTRY_W{1'b0}};
    for (k = ENTRIES - 1; k >= 0; k = k - 1) begin
      if (!entry_valid_reg[k]) begin
        free_index = k[ENTRY_W-1:0];
      end
    end
  end

  // a beat goes straight to its bank when the bank is not read and has
  // nothing queued, otherwise it waits in the pool
  wire direct = wr_valid && !busy[wr_bank] && !queue_valid[wr_bank];
  wire enqueue = wr_valid && !direct;

  always @(*) begin : pool_logic
    integer b;
    entry_valid_next = entry_valid_reg;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (commit[b]) begin
        entry_valid_next[queue_head[ENTRY_W*b+:ENTRY_W]] = 1'b0;
      end
    end
    if (enqueue) begin
      entry_valid_next[free_index] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      entry_valid_reg <= entry_valid_next;
    end
  end

  always @(posedge clk) begin
    if (enqueue) begin
      entry_addr_reg[free_index] <= wr_addr;
      entry_data_reg[free_index] <= wr_data;
    end
  end

  // forwarding of a beat still in the pool
  reg [ENTRIES-1:0] hit;
  reg [ DATA_W-1:0] hit_data;

  always @(*) begin : hit_logic
    integer k;
    hit_data = {DATA_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      hit[k] = entry_valid_reg[k] && (entry_addr_reg[k] == rd_addr);
      if (hit[k]) begin
        hit_data = hit_data | entry_data_reg[k];
      end
    end
  end

  // banks
  wire [BANKS*DATA_W-1:0] bank_rdata;

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      wire [ENTRY_W-1:0] head = queue_head[ENTRY_W*g+:ENTRY_W];
      wire direct_here = direct && (wr_bank == g);
      wire enqueue_here = enqueue && (wr_bank == g);

      assign busy[g]   = rd_access && (rd_bank == g);
      assign commit[g] = !busy[g] && queue_valid[g];

      bmx_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(ENTRIES),
          .PTR_W(ENTRY_W)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .flush  (1'b0),
          .s_valid(enqueue_here),
          /* verilator lint_off PINCONNECTEMPTY */
          // a queue holds as many entries as the pool
          .s_ready(),
          .s_data (free_index),
          .m_valid(queue_valid[g]),
          .m_ready(commit[g]),
          .m_data (queue_head[ENTRY_W*g+:ENTRY_W]),
          .level  ()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      wire [WORD_W-1:0] bank_addr = busy[g] ? rd_addr[AW-1:BANK_W] :
          (commit[g] ? entry_addr_reg[head][AW-1:BANK_W] : wr_addr[AW-1:BANK_W]);
      wire [DATA_W-1:0] bank_wdata = commit[g] ? entry_data_reg[head] : wr_data;

      bmx_ram_sp #(
          .WORDS (WORDS),
          .WIDTH (DATA_W),
          .ADDR_W(WORD_W)
      ) u_bank (
          .clk  (clk),
          .en   (busy[g] || commit[g] || direct_here),
          .we   (!busy[g] && (commit[g] || direct_here)),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[DATA_W*g+:DATA_W])
      );
    end
  endgenerate

  // read stage 1
  reg s1_valid_reg;
  reg s1_reuse_reg;
  reg s1_hit_reg;
  reg [BANK_W-1:0] s1_bank_reg;
  reg [DATA_W-1:0] s1_hit_data_reg;
  reg [DATA_W-1:0] hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_past_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
    end else begin
      rd_valid_past_reg <= rd_valid;
      s1_valid_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_addr_past_reg <= rd_addr;
      s1_reuse_reg <= reuse;
      s1_hit_reg <= |hit;
      s1_bank_reg <= rd_bank;
      s1_hit_data_reg <= hit_data;
    end
  end

  always @(*) begin
    if (s1_hit_reg) begin
      rd_beat = s1_hit_data_reg;
    end else if (s1_reuse_reg) begin
      rd_beat = hold_reg;
    end else begin
      rd_beat = bank_rdata[DATA_W*s1_bank_reg+:DATA_W];
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      hold_reg <= rd_beat;
    end
  end

  assign idle = (entry_valid_reg == {ENTRIES{1'b0}});

endmodule

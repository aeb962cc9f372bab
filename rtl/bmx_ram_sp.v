module bmx_ram_sp #(
    parameter WORDS  = 256,
    parameter WIDTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

`ifdef BMX_ASAP7_MACROS
  // asap7 fakeram macros, selected by shape for the synthesis run only
  localparam SLICE_W = 64;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  wire [SLICES*SLICE_W-1:0] macro_wdata = {{(SLICES * SLICE_W - WIDTH) {1'b0}}, wdata};
  wire [SLICES*SLICE_W-1:0] macro_rdata;

  genvar slice;
  generate
    if (WORDS == 256 && WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (macro_rdata)
      );
    end else if (WORDS == 64 && WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (macro_rdata)
      );
    end else if (WORDS == 128) begin : g_128x64
      // narrow macros placed side by side
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (macro_wdata[slice*SLICE_W+:SLICE_W]),
            .rd_out (macro_rdata[slice*SLICE_W+:SLICE_W])
        );
      end
    end else begin : g_flops
      reg [WIDTH-1:0] mem[0:WORDS-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign macro_rdata = {{(SLICES * SLICE_W - WIDTH) {1'b0}}, rdata_reg};
    end
  endgenerate

  always @* begin
    rdata = macro_rdata[WIDTH-1:0];
  end
`else
  // behavioural model, mapped to the fakeram7 macros in synthesis
  reg [WIDTH-1:0] mem[0:WORDS-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end
`endif

endmodule

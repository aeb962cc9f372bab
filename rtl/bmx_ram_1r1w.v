module bmx_ram_1r1w #(
    parameter WORDS  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

`ifdef BMX_ASAP7_MACROS
  // asap7 fakeregfile macros side by side, selected by depth for the
  // synthesis run only
  localparam SLICE_W = (WORDS == 32) ? 46 : 64;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  wire [SLICES*SLICE_W-1:0] macro_wr_data = {{(SLICES * SLICE_W - WIDTH) {1'b0}}, wr_data};
  wire [SLICES*SLICE_W-1:0] macro_rd_data;

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      if (WORDS == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (macro_wr_data[slice*SLICE_W+:SLICE_W]),
            .wmask_in ({SLICE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(macro_rd_data[slice*SLICE_W+:SLICE_W])
        );
      end else if (WORDS == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (macro_wr_data[slice*SLICE_W+:SLICE_W]),
            .wmask_in ({SLICE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(macro_rd_data[slice*SLICE_W+:SLICE_W])
        );
      end else if (WORDS == 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (macro_wr_data[slice*SLICE_W+:SLICE_W]),
            .wmask_in ({SLICE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(macro_rd_data[slice*SLICE_W+:SLICE_W])
        );
      end else if (WORDS == 256) begin : g_256x64
        // two macros deep, the upper address bit selects the writer and,
        // registered with the read, the output
        wire [SLICE_W-1:0] low_rd_data;
        wire [SLICE_W-1:0] high_rd_data;
        reg                rd_high_reg;

        fakeregfile_128x64 u_low (
            .wclk     (clk),
            .wen_in   (wr_en && !wr_addr[ADDR_W-1]),
            .waddr_in (wr_addr[ADDR_W-2:0]),
            .wdata_in (macro_wr_data[slice*SLICE_W+:SLICE_W]),
            .wmask_in ({SLICE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr[ADDR_W-2:0]),
            .rdata_out(low_rd_data)
        );

        fakeregfile_128x64 u_high (
            .wclk     (clk),
            .wen_in   (wr_en && wr_addr[ADDR_W-1]),
            .waddr_in (wr_addr[ADDR_W-2:0]),
            .wdata_in (macro_wr_data[slice*SLICE_W+:SLICE_W]),
            .wmask_in ({SLICE_W{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr[ADDR_W-2:0]),
            .rdata_out(high_rd_data)
        );

        always @(posedge clk) begin
          if (rd_en) begin
            rd_high_reg <= rd_addr[ADDR_W-1];
          end
        end

        assign macro_rd_data[slice*SLICE_W+:SLICE_W] = rd_high_reg ? high_rd_data : low_rd_data;
      end else begin : g_flops
        reg [SLICE_W-1:0] mem[0:WORDS-1];
        reg [SLICE_W-1:0] rd_data_reg;

        always @(posedge clk) begin
          if (wr_en) begin
            mem[wr_addr] <= macro_wr_data[slice*SLICE_W+:SLICE_W];
          end
        end

        always @(posedge clk) begin
          if (rd_en) begin
            rd_data_reg <= mem[rd_addr];
          end
        end

        assign macro_rd_data[slice*SLICE_W+:SLICE_W] = rd_data_reg;
      end
    end
  endgenerate

  always @* begin
    rd_data = macro_rd_data[WIDTH-1:0];
  end
`else
  // behavioural model, mapped to a register file macro in synthesis
  reg [WIDTH-1:0] mem[0:WORDS-1];

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // a read of the word written in the same cycle returns the old contents
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem[rd_addr];
    end
  end
`endif

endmodule

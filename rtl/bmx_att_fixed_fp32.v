`include "bmx_defs.vh"

module bmx_att_fixed_fp32 #(
    parameter WIDTH = 17,
    parameter FRAC  = 16
) (
    input  wire [     WIDTH-1:0] value,
    output wire [`BMX_ACC_W-1:0] fp
);

  localparam ACC_W = `BMX_ACC_W;
  localparam FRAC_W = 23;
  localparam FIELD_W = 8;
  localparam LEAD_W = 5;
  localparam [FIELD_W-1:0] TOP_FIELD = 127 + WIDTH - 1 - FRAC;

  // leading zeros, at most WIDTH - 1 for a nonzero value
  reg [LEAD_W-1:0] lead;

  always @(*) begin : lead_logic
    integer bit_index;
    lead = {LEAD_W{1'b0}};
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
      if (value[bit_index]) begin
        lead = WIDTH[LEAD_W-1:0] - 1'b1 - bit_index[LEAD_W-1:0];
      end
    end
  end

  // every value fits the significand, so the conversion is exact
  /* verilator lint_off UNUSEDSIGNAL */  // the leading one is the hidden bit
  wire [  WIDTH-1:0] normal = value << lead;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ FRAC_W-1:0] fraction = {normal[WIDTH-2:0], {(FRAC_W - WIDTH + 1) {1'b0}}};
  wire [FIELD_W-1:0] field = TOP_FIELD - {{(FIELD_W - LEAD_W) {1'b0}}, lead};

  assign fp = (value == {WIDTH{1'b0}}) ? {ACC_W{1'b0}} : {1'b0, field, fraction};

endmodule

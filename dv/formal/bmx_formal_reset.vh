// the including wrapper provides clk and rst_n; every trace starts in reset,
// and init_reg is set in its first cycle only
reg init_reg = 1'b1;

always @(posedge clk) begin
  init_reg <= 1'b0;
end

always @(*) begin
  if (init_reg) begin
    assume (!rst_n);
  end
end

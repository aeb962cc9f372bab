module bmx_fifo_checker #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             s_valid,
    input logic             s_ready,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [  PTR_W:0] level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // occupancy
  a_level_bound :
  assert property (level <= DEPTH);
  a_valid_level :
  assert property (m_valid == (level != 0));
  a_ready_level :
  assert property (s_ready == (level != DEPTH));

  // no overflow or underflow
  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  a_level_step :
  assert property (!flush |=> level == $past(level) + $past(push) - $past(pop));

  // the head entry is held until it is taken
  a_head_held :
  assert property (m_valid && !m_ready && !flush |=> m_valid && $stable(m_data));

  a_flush_empty :
  assert property (flush |=> level == 0);

  c_full :
  cover property (level == DEPTH);

endmodule

bind bmx_fifo bmx_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_fifo_checker (.*);

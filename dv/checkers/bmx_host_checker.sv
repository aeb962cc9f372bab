`include "bmx_defs.vh"

module bmx_host_checker #(
    parameter int DESC_W = `BMX_DESC_W,
    parameter int DESC_BYTES = `BMX_DESC_BYTES,
    parameter int RING_LO = 6
) (
    input logic clk,
    input logic rst_n,

    // register port
    input logic                       s_axil_awvalid,
    input logic                       s_axil_awready,
    input logic                       s_axil_wvalid,
    input logic                       s_axil_wready,
    input logic [    `BMX_RESP_W-1:0] s_axil_bresp,
    input logic                       s_axil_bvalid,
    input logic                       s_axil_bready,
    input logic                       s_axil_arvalid,
    input logic                       s_axil_arready,
    input logic [`BMX_REG_DATA_W-1:0] s_axil_rdata,
    input logic [    `BMX_RESP_W-1:0] s_axil_rresp,
    input logic                       s_axil_rvalid,
    input logic                       s_axil_rready,
    input logic                       irq,

    // descriptor reads
    input logic                        dq_valid,
    input logic                        dq_ready,
    input logic [     `BMX_ADDR_W-1:0] dq_addr,
    input logic [    `BMX_BYTES_W-1:0] dq_bytes,
    input logic [`BMX_DEST_ADDR_W-1:0] dq_dest_addr,
    input logic                        rdone_valid,
    input logic [     `BMX_DEST_W-1:0] rdone_dest,

    // records
    input logic                   rec_valid,
    input logic                   rec_ready,
    input logic [`BMX_ADDR_W-1:0] rec_addr,
    input logic [`BMX_DATA_W-1:0] rec_data,
    input logic                   rec_done_valid,

    // sequencer
    input logic                    job_valid,
    input logic                    job_ready,
    input logic [      DESC_W-1:0] job_desc,
    input logic [`BMX_INDEX_W-1:0] job_index,
    input logic                    done_valid,
    input logic                    done_ready,
    input logic [  `BMX_ERR_W-1:0] done_code,
    input logic                    job_abort,

    // unit state
    input logic                         busy,
    input logic                         halted,
    input logic [       `BMX_ERR_W-1:0] halt_code,
    input logic [     `BMX_INDEX_W-1:0] ring_head,
    input logic [     `BMX_INDEX_W-1:0] ring_mask,
    input logic [`BMX_ADDR_W-1:RING_LO] ring_base,
    input logic [     `BMX_INDEX_W-1:0] error_index,
    input logic [  `BMX_REG_DATA_W-1:0] job_count,
    input logic                         ring_reset,
    input logic                         hand_enable,
    input logic                         clear,
    input logic [     `BMX_INDEX_W-1:0] clear_index,
    input logic                         reads_pending
);

  localparam INDEX_W = `BMX_INDEX_W;
  localparam [INDEX_W-1:0] INDEX_ONE = 1;

  // a descriptor fills DESC_WORDS data words at prefetch slot s * DESC_WORDS
  localparam int DESC_WORDS = DESC_BYTES / (`BMX_DATA_W / 8);
  localparam int SLOTS = 4;

  wire [INDEX_W-1:0] rec_index = rec_data[`BMX_REC_INDEX];
  wire [7:0] rec_code = rec_data[`BMX_REC_CODE];
  wire [31:0] rec_count = rec_data[63:32];
  wire rdone_desc = rdone_valid && (rdone_dest == `BMX_DEST_DESC);

  // tracking
  logic [2:0] desc_reads_reg;
  logic record_out_reg;
  logic [INDEX_W-1:0] next_hand_reg;
  logic [INDEX_W-1:0] next_record_reg;
  logic good_owed_reg;
  logic dq_wait_reg;

  // ring entries between RING_HEAD and a new descriptor request
  localparam [INDEX_W-1:0] MAX_AHEAD = 8;
  wire dq_new = dq_valid && !dq_wait_reg;
  wire [INDEX_W-1:0] dq_ahead = (dq_addr[RING_LO+:INDEX_W] - ring_base[RING_LO+:INDEX_W] - ring_head) &
      ring_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_reads_reg  <= '0;
      record_out_reg  <= 1'b0;
      next_hand_reg   <= '0;
      next_record_reg <= '0;
      good_owed_reg   <= 1'b0;
      dq_wait_reg     <= 1'b0;
    end else begin
      dq_wait_reg <= dq_valid && !dq_ready;
      desc_reads_reg <= desc_reads_reg + 3'(dq_valid && dq_ready) - 3'(rdone_desc);
      if (rec_valid && rec_ready) begin
        record_out_reg <= 1'b1;
      end else if (rec_done_valid) begin
        record_out_reg <= 1'b0;
      end
      if (ring_reset) begin
        next_record_reg <= '0;
      end else if (rec_valid && rec_ready) begin
        next_record_reg <= (rec_index + INDEX_ONE) & ring_mask;
      end
      if (done_valid && done_ready && done_code == `BMX_ERR_NONE && !job_abort &&
          !(rec_valid && rec_ready)) begin
        good_owed_reg <= 1'b1;
      end else if (rec_valid && rec_ready && rec_code == `BMX_ERR_NONE) begin
        good_owed_reg <= 1'b0;
      end
      if (ring_reset) begin
        next_hand_reg <= '0;
      end else if (clear) begin
        next_hand_reg <= clear_index;
      end else if (job_valid && job_ready) begin
        next_hand_reg <= (job_index + INDEX_ONE) & ring_mask;
      end
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_bvalid &&
                   !s_axil_arready && !s_axil_rvalid && !irq);

  // register port handshakes
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_r_okay :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> s_axil_rresp == `BMX_RESP_OKAY);
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // descriptor requests
  a_dq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dq_valid && !dq_ready |=> dq_valid && $stable(
      dq_addr
  ) && $stable(
      dq_dest_addr
  ) && $stable(
      dq_bytes
  ));
  a_dq_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dq_valid |-> dq_bytes == DESC_BYTES && dq_addr[RING_LO-1:0] == '0 &&
                   dq_dest_addr % DESC_WORDS == 0 && dq_dest_addr < SLOTS * DESC_WORDS);
  a_dq_four :
  assert property (@(posedge clk) disable iff (!rst_n) desc_reads_reg <= 3'd4);
  a_dq_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) dq_new |-> dq_ahead <= MAX_AHEAD);
  a_rdone_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rdone_desc |-> desc_reads_reg != 3'd0);
  a_no_fetch_halted :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(dq_valid) |-> !halted);
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !reads_pending);

  // hand-over
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid && !job_ready |=> !hand_enable ||
                   (job_valid && $stable(
      job_desc
  ) && $stable(
      job_index
  )));
  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_valid && job_ready |-> job_index == next_hand_reg);
  a_job_not_halted :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !halted);

  // completion records
  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_addr
  ) && $stable(
      rec_data
  ));
  a_rec_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_valid && record_out_reg));
  a_rec_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rec_done_valid |-> record_out_reg);
  a_rec_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid |-> rec_addr[4:0] == 5'd0 && rec_data[`BMX_REC_VALID] &&
                   rec_data[30:24] == 7'd0 && rec_data[`BMX_DATA_W-1:64] == '0);
  a_rec_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid |-> rec_index == ring_head && rec_count == job_count + 32'd1);
  // one record per ring entry, none skipped or repeated, and a good record
  // only for a good done, one at a time
  a_rec_next :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_index == next_record_reg);
  a_rec_good_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid && rec_code == `BMX_ERR_NONE |-> good_owed_reg);
  a_one_good_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   good_owed_reg |-> !(done_valid && done_ready && done_code == `BMX_ERR_NONE && !job_abort));
  a_rec_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> busy);
  a_error_record_halted :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rec_valid
  ) && rec_code != `BMX_ERR_NONE |-> $past(
      halted
  ) && rec_code == halt_code && rec_index == error_index);
  a_halt_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      halted
  ) && halt_code != `BMX_ERR_RECORD_WRITE |-> error_index == ring_head);

  // sequencer side
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort |=> !job_abort);
  a_done_quiet_halted :
  assert property (@(posedge clk) disable iff (!rst_n) halted |-> !(done_valid && done_ready));

  c_write_together :
  cover property (@(posedge clk) disable iff (!rst_n)
                  s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready);
  c_address_first :
  cover property (@(posedge clk) disable iff (!rst_n)
                  s_axil_awvalid && s_axil_awready && !s_axil_wvalid);
  c_data_first :
  cover property (@(posedge clk) disable iff (!rst_n)
                  s_axil_wvalid && s_axil_wready && !s_axil_awvalid);
  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && s_axil_arready);
  c_halt :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(halted));
  c_resume :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(halted));
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) job_abort);
  c_four_reads :
  cover property (@(posedge clk) disable iff (!rst_n) desc_reads_reg == 3'd4);

endmodule

bind bmx_host_core bmx_host_checker #(
    .DESC_W    (DESC_W),
    .DESC_BYTES(DESC_BYTES),
    .RING_LO   (RING_LO)
) u_checker (.*);

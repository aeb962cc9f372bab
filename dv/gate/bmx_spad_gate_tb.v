`timescale 1ns / 1ps
`include "bmx_defs.vh"

module bmx_spad_gate_tb;

  localparam CONTROL_W = 4 + `BMX_ROWS;

  wire clk;
  wire rst_n;

  wire cmp_ready;
  wire half_free;
  wire [`BMX_ROWS-1:0] arr_a_last;
  wire grp_valid;
  wire spad_idle;

  // data inputs stay unknown, handshakes and flags are idle
  bmx_spad dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_valid(1'b0),
      .ctx_job({`BMX_JOB_W{1'bx}}),
      .ctx_desc({`BMX_DESC_W{1'bx}}),
      .poison({`BMX_JOBS{1'b0}}),
      .flush(1'b0),
      .rw_valid(1'b0),
      .rw_dest({`BMX_DEST_W{1'bx}}),
      .rw_addr({`BMX_DEST_ADDR_W{1'bx}}),
      .rw_data({`BMX_DATA_W{1'bx}}),
      .cmp_valid(1'b0),
      .cmp_ready(cmp_ready),
      .cmp_job({`BMX_JOB_W{1'bx}}),
      .cmp_half(1'bx),
      .cmp_ti({`BMX_TILE_W{1'bx}}),
      .cmp_tj({`BMX_TILE_W{1'bx}}),
      .cmp_groups({`BMX_GROUPS_W{1'bx}}),
      .cmp_kv_last({`BMX_VALID_W{1'bx}}),
      .cmp_mv({`BMX_VALID_W{1'bx}}),
      .cmp_nv({`BMX_VALID_W{1'bx}}),
      .cmp_slot({`BMX_SLOT_W{1'bx}}),
      .cmp_first(1'bx),
      .cmp_last(1'bx),
      .cmp_release(1'bx),
      .cmp_a_pitch({`BMX_PITCH_W{1'bx}}),
      .cmp_b_pitch({`BMX_PITCH_W{1'bx}}),
      .cmp_b_base({`BMX_BANK_AW{1'bx}}),
      .half_free(half_free),
      .half_free_id(),
      .arr_a_code(),
      .arr_b_code(),
      .arr_a_fmt(),
      .arr_a_last(arr_a_last),
      .grp_valid(grp_valid),
      .grp_job(),
      .grp_slot(),
      .grp_first(),
      .grp_last(),
      .grp_fmt(),
      .grp_ascale(),
      .grp_bscale(),
      .spad_idle(spad_idle)
  );

  bmx_gate_reset #(
      .WIDTH(CONTROL_W),
      .NAMES("cmp_ready half_free arr_a_last grp_valid spad_idle")
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .control({cmp_ready, half_free, arr_a_last, grp_valid, spad_idle})
  );

endmodule

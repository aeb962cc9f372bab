`include "bmx_defs.vh"

module bmx_agen_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire [       `BMX_JOBS-1:0] poison,
    input wire                        flush,
    input wire                        ld_valid,
    input wire                        ld_ready,
    input wire                        ld_issued,
    input wire [    `BMX_ISSUE_W-1:0] ld_issued_count,
    input wire                        st_valid,
    input wire                        st_ready,
    input wire                        rq_valid,
    input wire                        rq_ready,
    input wire [     `BMX_ADDR_W-1:0] rq_addr,
    input wire [    `BMX_BYTES_W-1:0] rq_bytes,
    input wire [      `BMX_JOB_W-1:0] rq_job,
    input wire [     `BMX_DEST_W-1:0] rq_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    input wire [    `BMX_PITCH_W-1:0] rq_pitch,
    input wire                        seg_valid,
    input wire                        seg_ready,
    input wire [      `BMX_JOB_W-1:0] seg_job,
    input wire [     `BMX_ADDR_W-1:0] seg_addr,
    input wire [    `BMX_BYTES_W-1:0] seg_bytes,
    input wire [      `BMX_ROW_W-1:0] seg_row,
    input wire                        seg_last,
    input wire                        agen_idle,
    input wire                        load_start,
    input wire                        load_ptr_known,
    input wire [     `BMX_ADDR_W-1:0] load_ptr,
    input wire [      `BMX_DIM_W-1:0] load_col_off,
    input wire [     `BMX_ADDR_W/2:0] load_addr_low,
    input wire                        store_start,
    input wire                        store_at_end,
    input wire                        store_at_first,
    input wire                        store_at_base,
    input wire [                 8:0] ring_free,
    input wire                        vector_pending,
    input wire                        walk_active,
    input wire                        walk_start
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // request handshake
  a_rq_hold :
  assert property (rq_valid && !rq_ready |=> rq_valid || poison[$past(rq_job)]);
  a_rq_stable :
  assert property (rq_valid && !rq_ready && !poison[rq_job] ##1 rq_valid |-> $stable(
      rq_addr
  ) && $stable(
      rq_bytes
  ) && $stable(
      rq_dest
  ) && $stable(
      rq_dest_addr
  ) && $stable(
      rq_pitch
  ));
  a_rq_bytes :
  assert property (rq_valid |-> (rq_bytes != 13'd0) && (rq_bytes <= 13'd4096));
  a_rq_dest :
  assert property (rq_valid |-> (rq_dest >= `BMX_DEST_SPAD_A) && (rq_dest <= `BMX_DEST_VECTOR));
  a_scale_pitch :
  assert property (rq_valid && (rq_dest >= `BMX_DEST_SCALE_A) |-> (rq_pitch == 5'd0) &&
      (rq_dest_addr < 12'd256));
  a_spad_pitch :
  assert property (rq_valid && (rq_dest <= `BMX_DEST_SPAD_B) |-> (rq_pitch != 5'd0));

  // c input and column vector reads
  a_c_in_bytes :
  assert property (rq_valid && (rq_dest == `BMX_DEST_C_IN) |-> rq_bytes <= 13'd2048);
  a_vector_shape :
  assert property (rq_valid && (rq_dest == `BMX_DEST_VECTOR) |-> (rq_bytes <= 13'd2048) &&
      ((rq_dest_addr == 12'd0) || (rq_dest_addr == 12'd64)));
  a_ring_free :
  assert property (ring_free <= 9'd256);
  a_vector_before_rows :
  // the walk of the previous block may still run, but no row of a block starts
  // before its vectors are read
  assert property (vector_pending |-> !walk_start);

  // segment handshake
  a_seg_hold :
  assert property (seg_valid && !seg_ready |=> seg_valid || poison[$past(seg_job)]);
  a_seg_stable :
  assert property (seg_valid && !seg_ready && !poison[seg_job] ##1 seg_valid |-> $stable(
      seg_addr
  ) && $stable(
      seg_bytes
  ) && $stable(
      seg_row
  ) && $stable(
      seg_last
  ));
  a_seg_bytes :
  assert property (seg_valid |-> (seg_bytes != 13'd0) && (seg_bytes <= 13'd2048));

  // segments of one command run from row 0 upwards
  reg [4:0] next_row_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      next_row_reg <= 5'd0;
    end else if (seg_valid && seg_ready) begin
      next_row_reg <= seg_last ? 5'd0 : seg_row + 5'd1;
    end
  end
  a_seg_order :
  assert property (seg_valid && (poison == 4'd0) |-> seg_row == next_row_reg);

  // every command starts from a known row pointer
  a_load_ptr :
  assert property (load_start |-> load_ptr_known);
  a_load_first_byte :
  assert property (load_start |-> load_addr_low ==
                   {1'b0, load_ptr[`BMX_ADDR_W/2-1:0]} + `BMX_ADDR_W'(load_col_off));
  a_store_ptr :
  assert property (store_start |-> store_at_end || store_at_first || store_at_base);

  // completion report and idle
  a_issued_count :
  assert property (ld_issued |-> ld_issued_count != 11'd0);
  a_idle :
  assert property (agen_idle |-> !rq_valid && !seg_valid);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> agen_idle);
  a_no_input_x :
  assert property (ld_valid && ld_ready |-> !$isunknown(ld_issued));

  c_coalesced :
  cover property (rq_valid && rq_ready && (rq_bytes > 13'd512));
  c_store_backpressure :
  cover property (seg_valid && !seg_ready);
  c_st_accept :
  cover property (st_valid && st_ready);
  c_ring_full :
  cover property (walk_active && (ring_free < 9'd128));
  c_vector_read :
  cover property (rq_valid && rq_ready && (rq_dest == `BMX_DEST_VECTOR));

endmodule

bind bmx_agen bmx_agen_checker u_agen_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .poison         (poison),
    .flush          (flush),
    .ld_valid       (ld_valid),
    .ld_ready       (ld_ready),
    .ld_issued      (ld_issued),
    .ld_issued_count(ld_issued_count),
    .st_valid       (st_valid),
    .st_ready       (st_ready),
    .rq_valid       (rq_valid),
    .rq_ready       (rq_ready),
    .rq_addr        (rq_addr),
    .rq_bytes       (rq_bytes),
    .rq_job         (rq_job),
    .rq_dest        (rq_dest),
    .rq_dest_addr   (rq_dest_addr),
    .rq_pitch       (rq_pitch),
    .seg_valid      (seg_valid),
    .seg_ready      (seg_ready),
    .seg_job        (seg_job),
    .seg_addr       (seg_addr),
    .seg_bytes      (seg_bytes),
    .seg_row        (seg_row),
    .seg_last       (seg_last),
    .agen_idle      (agen_idle),
    .load_start     (u_load.s2_load),
    .load_ptr_known (u_load.s2_ptr_known),
    .load_ptr       (u_load.s2_ptr),
    .load_col_off   (u_load.s2_col_off_reg),
    .load_addr_low  (u_load.s2_addr_low),
    .store_start    (u_store.s1_load),
    .store_at_end   (u_store.s1_at_end),
    .store_at_first (u_store.s1_at_first),
    .store_at_base  (u_store.s1_at_base),
    .ring_free      (u_store.ring_free_reg),
    .vector_pending (u_store.scale_todo_reg || u_store.bias_todo_reg),
    .walk_active    (u_store.walk_active_reg),
    .walk_start     (u_store.s1_load)
);

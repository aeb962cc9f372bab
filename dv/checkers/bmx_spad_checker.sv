`include "bmx_defs.vh"

module bmx_spad_checker (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                     cmp_valid,
    input wire                     cmp_ready,
    input wire [   `BMX_JOB_W-1:0] cmp_job,
    input wire                     cmp_half,
    input wire [  `BMX_TILE_W-1:0] cmp_ti,
    input wire [  `BMX_TILE_W-1:0] cmp_tj,
    input wire [`BMX_GROUPS_W-1:0] cmp_groups,
    input wire [ `BMX_VALID_W-1:0] cmp_kv_last,
    input wire [ `BMX_VALID_W-1:0] cmp_mv,
    input wire [ `BMX_VALID_W-1:0] cmp_nv,
    input wire [  `BMX_SLOT_W-1:0] cmp_slot,
    input wire                     cmp_first,
    input wire                     cmp_last,
    input wire                     cmp_release,
    input wire [ `BMX_PITCH_W-1:0] cmp_a_pitch,
    input wire [ `BMX_PITCH_W-1:0] cmp_b_pitch,
    input wire [ `BMX_BANK_AW-1:0] cmp_b_base,
    input wire                     half_free,
    input wire                     half_free_id,

    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,

    input wire [`BMX_SPAD_BANKS-1:0] bank_write,
    input wire [`BMX_SPAD_BANKS-1:0] bank_read_a,
    input wire [`BMX_SPAD_BANKS-1:0] bank_read_b,
    input wire                       write_valid,
    input wire                       write_half,
    input wire                       rd_valid,
    input wire                       rd_half,
    input wire [   `BMX_BANK_AW-1:0] rd_a_addr,
    input wire [   `BMX_BANK_AW-1:0] rd_b_addr,
    input wire                       queue_pop,
    input wire [   `BMX_BANK_AW-1:0] queue_b_base,
    input wire                       promote,

    input wire                 grp_valid,
    input wire [`BMX_ROWS-1:0] arr_a_last,
    input wire                 spad_idle
);

  localparam AW = `BMX_BANK_AW;

  // command port
  wire [57:0] cmp_payload = {
    cmp_job,
    cmp_half,
    cmp_ti,
    cmp_tj,
    cmp_groups,
    cmp_kv_last,
    cmp_mv,
    cmp_nv,
    cmp_slot,
    cmp_first,
    cmp_last,
    cmp_release,
    cmp_a_pitch,
    cmp_b_pitch,
    cmp_b_base
  };

  a_cmp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      cmp_valid && !cmp_ready |=> cmp_valid && $stable(
      cmp_payload
  ));

  a_cmp_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid |-> cmp_groups inside {[1 : 8]} && cmp_kv_last inside {[1 : 32]} &&
          cmp_mv inside {[1 : 32]} && cmp_nv inside {[1 : 32]} && cmp_a_pitch != 0 &&
          cmp_b_pitch != 0 && cmp_b_base != 0);

  a_scale_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rw_valid && (rw_dest == `BMX_DEST_SCALE_A || rw_dest == `BMX_DEST_SCALE_B) |->
          rw_addr[11:8] == 4'd0);

  // one access per bank and cycle
  a_bank_write_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write & bank_read_a) == '0);
  a_bank_write_read_b :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write & bank_read_b) == '0);
  a_bank_read_a_read_b :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read_a & bank_read_b) == '0);
  a_write_other_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && rd_valid |-> write_half != rd_half);

  // reads stay inside the A region (below b_base) or the B region
  logic [AW-1:0] pre_b_base;
  logic [AW-1:0] act_b_base;

  always_ff @(posedge clk) begin
    if (queue_pop) pre_b_base <= queue_b_base;
    if (promote) act_b_base <= pre_b_base;
  end

  a_read_a_region :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_a_addr < act_b_base);
  a_read_b_region :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_b_addr >= act_b_base);

  // writes of each half since its last release stay inside the regions that
  // the commands on that half name
  logic [1:0] a_written;
  logic [1:0] b_written;
  logic [AW-1:0] a_word_max[2];
  logic [AW-1:0] b_word_min[2];
  wire rw_spad_a = rw_valid && rw_dest == `BMX_DEST_SPAD_A;
  wire rw_spad_b = rw_valid && rw_dest == `BMX_DEST_SPAD_B;
  wire rw_half = rw_addr[11];
  wire [AW-1:0] rw_word = rw_addr[AW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_written <= '0;
      b_written <= '0;
    end else begin
      if (half_free) begin
        a_written[half_free_id] <= 1'b0;
        b_written[half_free_id] <= 1'b0;
      end
      if (rw_spad_a) begin
        a_written[rw_half] <= 1'b1;
        if (!a_written[rw_half] || rw_word > a_word_max[rw_half]) a_word_max[rw_half] <= rw_word;
      end
      if (rw_spad_b) begin
        b_written[rw_half] <= 1'b1;
        if (!b_written[rw_half] || rw_word < b_word_min[rw_half]) b_word_min[rw_half] <= rw_word;
      end
    end
  end

  a_write_a_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_ready && a_written[cmp_half] |-> a_word_max[cmp_half] < cmp_b_base);
  a_write_b_region :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_valid && cmp_ready && b_written[cmp_half] |-> b_word_min[cmp_half] >= cmp_b_base);

  // every release is answered once
  logic [3:0] releases[2];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      releases[0] <= '0;
      releases[1] <= '0;
    end else begin
      for (int half = 0; half < 2; half++) begin
        releases[half] <= releases[half] +
            4'(cmp_valid && cmp_ready && cmp_release && cmp_half == 1'(half)) -
            4'(half_free && half_free_id == 1'(half));
      end
    end
  end

  a_half_free_owed :
  assert property (@(posedge clk) disable iff (!rst_n) half_free |-> releases[half_free_id] != 0);

  // groups are 32 cycles apart and lane i sees K step 31 at t0 + 31 + i
  a_group_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid |=> !grp_valid [* 31]);
  a_group_last :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid |-> ##31 arr_a_last[0]);

  for (genvar lane = 0; lane < `BMX_ROWS - 1; lane++) begin : g_lane
    a_last_skew :
    assert property (@(posedge clk) disable iff (!rst_n || flush)
        arr_a_last[lane] |=> arr_a_last[lane+1]);
  end

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) spad_idle |-> !grp_valid && !rd_valid);
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> spad_idle);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmp_ready, half_free, grp_valid, arr_a_last, spad_idle}
  ));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) grp_valid ##32 grp_valid);
  c_half_free :
  cover property (@(posedge clk) disable iff (!rst_n) half_free);

endmodule

bind bmx_spad bmx_spad_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .cmp_valid   (cmp_valid),
    .cmp_ready   (cmp_ready),
    .cmp_job     (cmp_job),
    .cmp_half    (cmp_half),
    .cmp_ti      (cmp_ti),
    .cmp_tj      (cmp_tj),
    .cmp_groups  (cmp_groups),
    .cmp_kv_last (cmp_kv_last),
    .cmp_mv      (cmp_mv),
    .cmp_nv      (cmp_nv),
    .cmp_slot    (cmp_slot),
    .cmp_first   (cmp_first),
    .cmp_last    (cmp_last),
    .cmp_release (cmp_release),
    .cmp_a_pitch (cmp_a_pitch),
    .cmp_b_pitch (cmp_b_pitch),
    .cmp_b_base  (cmp_b_base),
    .half_free   (half_free),
    .half_free_id(half_free_id),
    .rw_valid    (rw_valid),
    .rw_dest     (rw_dest),
    .rw_addr     (rw_addr),
    .bank_write  (bank_write),
    .bank_read_a (bank_read_a),
    .bank_read_b (bank_read_b),
    .write_valid (wr_bank_reg),
    .write_half  (wr_addr_reg[11]),
    .rd_valid    (rd_valid),
    .rd_half     (rd_half),
    .rd_a_addr   (rd_a_addr),
    .rd_b_addr   (rd_b_addr),
    .queue_pop   (u_feeder.queue_pop),
    .queue_b_base(u_feeder.q_b_base),
    .promote     (u_feeder.promote),
    .grp_valid   (grp_valid),
    .arr_a_last  (arr_a_last),
    .spad_idle   (spad_idle)
);

`include "bmx_defs.vh"

module bmx_row_acc_checker (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    flush,
    input wire [`BMX_PHASE_W-1:0] frame_phase,
    input wire                    conv_valid,
    input wire [             2:0] conv_delay,
    input wire                    al_valid,
    input wire [             2:0] al_lane,
    input wire                    mid_valid,
    input wire [             2:0] mid_lane,
    input wire                    rmw_read,
    input wire                    rmw_write,
    input wire                    write_pending,
    input wire [ `BMX_ACC_AW-1:0] rmw_read_addr,
    input wire [ `BMX_ACC_AW-1:0] write_addr,
    input wire                    drain_read,
    input wire [ `BMX_ACC_AW-1:0] drain_addr,
    input wire [  `BMX_SLOTS-1:0] slot_final
);

  localparam [2:0] READ_PHASE = 3'd6;
  localparam [2:0] WRITE_PHASE = 3'd0;

  // expected aligned stream, from the delay each column carries
  reg [7:0] due_reg[0:7];
  integer k;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (k = 0; k < 8; k = k + 1) begin
        due_reg[k] <= 8'd0;
      end
    end else begin
      for (k = 0; k < 7; k = k + 1) begin
        due_reg[k] <= due_reg[k+1];
      end
      due_reg[7] <= 8'd0;
      if (conv_valid) begin
        due_reg[conv_delay] <= ((conv_delay == 3'd7) ? 8'd0 : due_reg[conv_delay+3'd1]) + 8'd1;
      end
    end
  end

  // aligned stream
  a_align_unique :
  assert property (@(posedge clk) disable iff (!rst_n) (due_reg[0] <= 8'd1))
  else $error("two columns due in one cycle");

  a_align_stream :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (al_valid == (due_reg[0] == 8'd1)))
  else $error("aligned stream does not match the column delays");

  a_align_phase :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid |-> (al_lane + READ_PHASE == frame_phase))
  else $error("lane %0d aligned in frame phase %0d", al_lane, frame_phase);

  a_operand_phase :
  assert property (@(posedge clk) disable iff (!rst_n) mid_valid |-> (mid_lane == frame_phase))
  else $error("lane %0d meets the read data in frame phase %0d", mid_lane, frame_phase);

  // macro port
  a_read_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_read |-> (frame_phase == READ_PHASE))
  else $error("accumulator read in frame phase %0d", frame_phase);

  a_write_phase :
  assert property (@(posedge clk) disable iff (!rst_n) write_pending |-> (frame_phase == WRITE_PHASE))
  else $error("accumulator write in frame phase %0d", frame_phase);

  a_drain_phase :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> frame_phase[0])
  else $error("drain read in frame phase %0d", frame_phase);

  a_port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(drain_read && (rmw_read || rmw_write)) && !(rmw_read && rmw_write))
  else $error("read-modify-write and drain meet on the macro port");

  // ownership of final slots
  a_drain_final :
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> slot_final[drain_addr[`BMX_ACC_AW-1:2]])
  else $error("drain read of slot %0d before its last write", drain_addr[`BMX_ACC_AW-1:2]);

  a_read_not_final :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_read |-> !slot_final[rmw_read_addr[`BMX_ACC_AW-1:2]])
  else $error("accumulation into final slot %0d", rmw_read_addr[`BMX_ACC_AW-1:2]);

  a_write_not_final :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_write |-> !slot_final[write_addr[`BMX_ACC_AW-1:2]])
  else $error("write into final slot %0d", write_addr[`BMX_ACC_AW-1:2]);

endmodule

module bmx_racc_checker #(
    parameter ROWS = 32
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    flush,
    input wire [        ROWS-1:0] row_valid,
    input wire                    grp_valid,
    input wire                    dr_valid,
    input wire                    dr_ready,
    input wire [  `BMX_JOB_W-1:0] dr_job,
    input wire [ `BMX_SLOT_W-1:0] dr_slot0,
    input wire [`BMX_BLOCK_W-1:0] dr_bn,
    input wire [`BMX_VALID_W-1:0] dr_mv,
    input wire                    dr_done,
    input wire                    ep_valid,
    input wire                    ep_ready,
    input wire [  `BMX_JOB_W-1:0] ep_job,
    input wire [  `BMX_ROW_W-1:0] ep_row,
    input wire [ `BMX_ACC_AW-1:0] ep_word,
    input wire                    ep_fp,
    input wire [ `BMX_DATA_W-1:0] ep_data,
    input wire                    ep_last,
    input wire                    out_push,
    input wire                    out_room,
    input wire                    racc_idle
);

  localparam LAT = `BMX_ARRAY_LAT;
  localparam GROUP = `BMX_GROUP;
  localparam HIST = LAT + ROWS + GROUP;

  // group starts and the row timing they imply
  reg [HIST-1:0] start_hist_reg;
  reg [    31:0] since_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_hist_reg  <= {HIST{1'b0}};
      since_start_reg <= GROUP;
    end else begin
      start_hist_reg  <= {start_hist_reg[HIST-2:0], grp_valid};
      since_start_reg <= grp_valid ? 32'd1 : (since_start_reg + 32'd1);
    end
  end

  a_group_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid |-> (since_start_reg >= GROUP))
  else $error("groups start %0d cycles apart", since_start_reg);

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      // start_hist_reg[n] holds grp_valid of n + 1 cycles ago
      wire expected = |start_hist_reg[LAT+row-1+:GROUP];

      a_row_timing :
      assert property (@(posedge clk) disable iff (!rst_n) (row_valid[row] == expected))
      else $error("row %0d group sum off its slot in the timing", row);
    end
  endgenerate

  // handshakes
  a_dr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dr_valid && !dr_ready) |=> (dr_valid && $stable(
      {dr_job, dr_slot0, dr_bn, dr_mv}
  )))
  else $error("drain command changed while waiting");

  a_ep_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    (ep_valid && !ep_ready) |=> (ep_valid && $stable(
      {ep_job, ep_row, ep_word, ep_fp, ep_data, ep_last}
  )))
  else $error("epilogue word changed while waiting");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_room)
  else $error("drain output queue overflow");

  // commands and their done pulses
  reg [3:0] open_cmds_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      open_cmds_reg <= 4'd0;
    end else begin
      open_cmds_reg <= open_cmds_reg + {3'd0, dr_valid && dr_ready} - {3'd0, dr_done};
    end
  end

  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dr_done |-> (open_cmds_reg != 4'd0))
  else $error("drain done without a command");

  // each row in increasing word order, at most two rows open
  reg [ 5:0] next_word_reg[0:31];
  reg [ 3:0] pair_reg;
  integer    r;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_reg <= 4'd0;
      for (r = 0; r < 32; r = r + 1) begin
        next_word_reg[r] <= 6'd0;
      end
    end else if (ep_valid && ep_ready) begin
      if (ep_last) begin
        pair_reg <= 4'd0;
        for (r = 0; r < 32; r = r + 1) begin
          next_word_reg[r] <= 6'd0;
        end
      end else begin
        pair_reg <= ep_row[4:1];
        next_word_reg[ep_row] <= ep_word + 6'd1;
      end
    end
  end

  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n) (ep_valid && ep_ready) |-> (ep_word == next_word_reg[ep_row]))
  else $error("row %0d word %0d out of order", ep_row, ep_word);

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n) (ep_valid && ep_ready) |-> (ep_row[4:1] >= pair_reg))
  else $error("row %0d after a later pair", ep_row);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) racc_idle |-> !ep_valid)
  else $error("idle with a word on the epilogue port");

endmodule

bind bmx_row_acc bmx_row_acc_checker u_row_acc_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .frame_phase  (frame_phase),
    .conv_valid   (conv_valid),
    .conv_delay   (conv_tag[TAG_DELAY+:DELAY_W]),
    .al_valid     (al_valid_reg),
    .al_lane      (al_lane),
    .mid_valid    (mid_valid_reg),
    .mid_lane     (mid_lane),
    .rmw_read     (rmw_read),
    .rmw_write    (rmw_write),
    .write_pending(write_pending_reg),
    .rmw_read_addr(rmw_read_addr),
    .write_addr   (write_addr_reg),
    .drain_read   (drain_read),
    .drain_addr   (drain_addr),
    .slot_final   (slot_final_reg)
);

bind bmx_racc bmx_racc_checker #(
    .ROWS(ROWS)
) u_racc_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .row_valid(row_valid),
    .grp_valid(grp_valid),
    .dr_valid (dr_valid),
    .dr_ready (dr_ready),
    .dr_job   (dr_job),
    .dr_slot0 (dr_slot0),
    .dr_bn    (dr_bn),
    .dr_mv    (dr_mv),
    .dr_done  (dr_done),
    .ep_valid (ep_valid),
    .ep_ready (ep_ready),
    .ep_job   (ep_job),
    .ep_row   (ep_row),
    .ep_word  (ep_word),
    .ep_fp    (ep_fp),
    .ep_data  (ep_data),
    .ep_last  (ep_last),
    .out_push (u_drain.read_valid_reg),
    .out_room (u_drain.u_out_fifo.s_ready),
    .racc_idle(racc_idle)
);

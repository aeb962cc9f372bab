`include "bmx_defs.vh"

module bmx_racc_drain_formal #(
    parameter ROWS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire                        frame_odd,
    input wire                        dr_valid,
    input wire [      `BMX_JOB_W-1:0] dr_job,
    input wire [     `BMX_SLOT_W-1:0] dr_slot0,
    input wire [                 4:0] dr_bn,
    input wire [                 5:0] dr_mv,
    input wire [      `BMX_SLOTS-1:0] slot_fp,
    input wire [ ROWS*`BMX_SLOTS-1:0] final_rise,
    input wire [ROWS*`BMX_DATA_W-1:0] unit_rd_data,
    input wire                        ep_ready
);

  localparam SLOTS = `BMX_SLOTS;
  localparam USED = 4;

  wire                   dr_ready;
  wire                   dr_done;
  wire [       ROWS-1:0] drain_read;
  wire [`BMX_ACC_AW-1:0] drain_addr;
  wire                   final_clear;
  wire [      SLOTS-1:0] final_clear_mask;
  wire                   ep_valid;
  wire [ `BMX_JOB_W-1:0] ep_job;
  wire [            4:0] ep_row;
  wire [            5:0] ep_word;
  wire                   ep_fp;
  wire [`BMX_DATA_W-1:0] ep_data;
  wire                   ep_last;
  wire                   idle;
  reg  [ ROWS*SLOTS-1:0] unit_final_reg;

  bmx_racc_drain #(
      .ROWS(ROWS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (1'b0),
      .poison          ({`BMX_JOBS{1'b0}}),
      .frame_odd       (frame_odd),
      .dr_valid        (dr_valid),
      .dr_ready        (dr_ready),
      .dr_job          (dr_job),
      .dr_slot0        (dr_slot0),
      .dr_bn           (dr_bn),
      .dr_mv           (dr_mv),
      .dr_done         (dr_done),
      .slot_fp         (slot_fp),
      .unit_final      (unit_final_reg),
      .drain_read      (drain_read),
      .drain_addr      (drain_addr),
      .final_clear     (final_clear),
      .final_clear_mask(final_clear_mask),
      .unit_rd_data    (unit_rd_data),
      .ep_valid        (ep_valid),
      .ep_ready        (ep_ready),
      .ep_job          (ep_job),
      .ep_row          (ep_row),
      .ep_word         (ep_word),
      .ep_fp           (ep_fp),
      .ep_data         (ep_data),
      .ep_last         (ep_last),
      .idle            (idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  integer i;
  wire dr_fire = dr_valid && dr_ready;
  wire ep_fire = ep_valid && ep_ready;

  // frame phase alternates every cycle
  reg frame_odd_reg;

  always @(posedge clk) begin
    frame_odd_reg <= frame_odd;
  end

  // slots sent for drain, oldest command first
  reg [USED-1:0] queue_reg[0:2];
  reg [5:0] queue_mv_reg[0:2];
  reg [1:0] queue_count_reg;
  reg [USED-1:0] draining_reg;
  wire [USED+1:0] dr_span = ({{USED{1'b0}}, 2'b11} >> (2'd2 - dr_bn[1:0])) << dr_slot0[1:0];
  wire [USED-1:0] dr_mask = dr_span[USED-1:0];
  wire [USED-1:0] done_mask = queue_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= 2'd0;
      draining_reg    <= {USED{1'b0}};
    end else begin
      queue_count_reg <= queue_count_reg + {1'b0, dr_fire} - {1'b0, dr_done};
      draining_reg    <= (draining_reg & ~(dr_done ? done_mask : {USED{1'b0}})) |
                         (dr_fire ? dr_mask : {USED{1'b0}});
      if (dr_done) begin
        queue_reg[0]    <= queue_reg[1];
        queue_reg[1]    <= queue_reg[2];
        queue_mv_reg[0] <= queue_mv_reg[1];
        queue_mv_reg[1] <= queue_mv_reg[2];
      end
      if (dr_fire) begin
        queue_reg[queue_count_reg - {1'b0, dr_done}]    <= dr_mask;
        queue_mv_reg[queue_count_reg - {1'b0, dr_done}] <= dr_mv;
      end
    end
  end

  // row units: a slot turns final once, and only the drain's done clears it
  always @(posedge clk) begin
    if (!rst_n) begin
      unit_final_reg <= {(ROWS * SLOTS) {1'b0}};
    end else begin
      for (i = 0; i < ROWS * SLOTS; i = i + 1) begin
        if (final_clear && final_clear_mask[i%SLOTS]) begin
          unit_final_reg[i] <= 1'b0;
        end else if (final_rise[i]) begin
          unit_final_reg[i] <= 1'b1;
        end
      end
    end
  end

  reg dr_held_reg;
  reg [16:0] dr_payload_reg;
  wire [16:0] dr_payload = {dr_job, dr_slot0, dr_bn, dr_mv};

  always @(posedge clk) begin
    dr_held_reg    <= rst_n && dr_valid && !dr_ready;
    dr_payload_reg <= dr_payload;
  end

  always @(*) begin
    if (rst_n) begin
      assume (!dr_valid || (dr_bn != 5'd0 && dr_bn <= 5'd2 && {1'b0, dr_slot0} + dr_bn <= USED &&
                            dr_mv != 6'd0 && dr_mv <= 6'd32));
      // a slot is sent once until its done, and turns final only while sent
      assume (!dr_valid || dr_held_reg || (dr_mask & draining_reg) == {USED{1'b0}});
      for (i = 0; i < ROWS * SLOTS; i = i + 1) begin
        assume (!final_rise[i] || ((i % SLOTS) < USED && draining_reg[(i%SLOTS)%USED]));
      end
    end
    if (rst_n && !init_reg) begin
      assume (!dr_held_reg || (dr_valid && dr_payload == dr_payload_reg));
      assume (frame_odd != frame_odd_reg);
    end
  end

  // words read for the oldest command, per row unit
  reg [USED*4-1:0] read_reg[0:ROWS-1];
  reg [USED*4-1:0] expect_words;
  reg [7:0] words_read_reg;
  reg [7:0] words_out_reg;

  always @(*) begin
    for (i = 0; i < USED * 4; i = i + 1) begin
      expect_words[i] = done_mask[i/4];
    end
  end

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [USED*4-1:0] read_bit = drain_read[row] ?
          ({{(USED * 4 - 1) {1'b0}}, 1'b1} << drain_addr[3:0]) : {(USED * 4) {1'b0}};
      wire [USED*4-1:0] read_now = read_reg[row] | read_bit;
      wire row_present = row < queue_mv_reg[0];

      always @(posedge clk) begin
        if (!rst_n || dr_done) begin
          read_reg[row] <= {(USED * 4) {1'b0}};
        end else begin
          read_reg[row] <= read_now;
        end
      end

      always @(posedge clk) begin
        if (rst_n && !init_reg) begin
          // each word of the oldest command once, from a final slot, with
          // even rows in even frame phases
          a_read_owned :
          assert (!drain_read[row] || (queue_count_reg != 2'd0 && row_present &&
                                                      drain_addr[5:4] == 2'd0 &&
                                                      done_mask[drain_addr[3:2]] &&
                                                      unit_final_reg[row*SLOTS+drain_addr[5:2]]));
          a_read_once : assert ((read_reg[row] & read_bit) == {(USED * 4) {1'b0}});
          a_done_all :
          assert (!dr_done || read_now == (row_present ? expect_words : {(USED * 4) {1'b0}}));
          a_read_phase : assert (!drain_read[row] || frame_odd != row[0]);
        end
      end
    end
  endgenerate

  // every word read reaches the epilogue once
  always @(posedge clk) begin
    if (!rst_n) begin
      words_read_reg <= 8'd0;
      words_out_reg  <= 8'd0;
    end else begin
      words_read_reg <= words_read_reg + {7'd0, |drain_read};
      words_out_reg  <= words_out_reg + {7'd0, ep_fire};
    end
  end

  wire [7:0] words_held = words_read_reg - words_out_reg;

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      a_done_owed : assert (!dr_done || queue_count_reg != 2'd0);
      a_ep_owed : assert (!ep_valid || words_held != 8'd0);
      a_words_held : assert (words_held <= 8'd4);
      a_idle_drained : assert (!idle || (words_held == 8'd0 && queue_count_reg == {1'b0, dr_done}));
    end
  end

endmodule

`include "bmx_defs.vh"

module bmx_racc_formal #(
    parameter ROWS = 2
) (
    input wire clk,
    input wire rst_n,

    input wire [     ROWS*`BMX_GSUM_W-1:0] row_sum,
    input wire [                 ROWS-1:0] row_nan,
    input wire [                 ROWS-1:0] row_pinf,
    input wire [                 ROWS-1:0] row_ninf,
    input wire                             grp_valid,
    input wire [          `BMX_JOB_W-1:0] grp_job,
    input wire [         `BMX_SLOT_W-1:0] grp_slot,
    input wire                             grp_first,
    input wire                             grp_last,
    input wire [                      1:0] grp_fmt,
    input wire [               ROWS*8-1:0] grp_ascale,
    input wire [                      7:0] grp_bscale,
    input wire                             dr_valid,
    input wire [          `BMX_JOB_W-1:0] dr_job,
    input wire [         `BMX_SLOT_W-1:0] dr_slot0,
    input wire [                      4:0] dr_bn,
    input wire [                      5:0] dr_mv,
    input wire                             ep_ready
);

  localparam SLOTS = `BMX_SLOTS;
  localparam USED = 4;
  localparam GROUP = `BMX_GROUP;

  wire                   dr_ready;
  wire                   dr_done;
  wire                   ep_valid;
  wire [ `BMX_JOB_W-1:0] ep_job;
  wire [            4:0] ep_row;
  wire [            5:0] ep_word;
  wire                   ep_fp;
  wire [`BMX_DATA_W-1:0] ep_data;
  wire                   ep_last;
  wire                   racc_idle;

  bmx_racc #(
      .ROWS(ROWS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .poison    ({`BMX_JOBS{1'b0}}),
      .flush     (1'b0),
      .row_valid ({ROWS{1'b0}}),
      .row_sum   (row_sum),
      .row_nan   (row_nan),
      .row_pinf  (row_pinf),
      .row_ninf  (row_ninf),
      .grp_valid (grp_valid),
      .grp_job   (grp_job),
      .grp_slot  (grp_slot),
      .grp_first (grp_first),
      .grp_last  (grp_last),
      .grp_fmt   (grp_fmt),
      .grp_ascale(grp_ascale),
      .grp_bscale(grp_bscale),
      .dr_valid  (dr_valid),
      .dr_ready  (dr_ready),
      .dr_job    (dr_job),
      .dr_slot0  (dr_slot0),
      .dr_bn     (dr_bn),
      .dr_mv     (dr_mv),
      .dr_done   (dr_done),
      .ep_valid  (ep_valid),
      .ep_ready  (ep_ready),
      .ep_job    (ep_job),
      .ep_row    (ep_row),
      .ep_word   (ep_word),
      .ep_fp     (ep_fp),
      .ep_data   (ep_data),
      .ep_last   (ep_last),
      .racc_idle (racc_idle)
  );

  // reset in the first cycle
  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  integer i;
  wire dr_fire = dr_valid && dr_ready;
  wire ep_fire = ep_valid && ep_ready;

  // groups at least a group length apart
  reg [5:0] since_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reg <= GROUP[5:0];
    end else if (grp_valid) begin
      since_reg <= 6'd1;
    end else if (since_reg != GROUP[5:0]) begin
      since_reg <= since_reg + 6'd1;
    end
  end

  // slot ownership kept by the sequencer: first group on a free slot, more
  // groups until the last, drained once, free again at its done
  localparam [1:0] FREE = 2'd0;
  localparam [1:0] ACCUMULATING = 2'd1;
  localparam [1:0] FINISHED = 2'd2;
  localparam [1:0] DRAINING = 2'd3;

  reg [1:0] slot_reg[0:USED-1];
  reg [USED-1:0] queue_reg[0:2];
  reg [5:0] queue_mv_reg[0:2];
  reg [1:0] queue_count_reg;
  wire [USED+1:0] dr_span = ({{USED{1'b0}}, 2'b11} >> (2'd2 - dr_bn[1:0])) << dr_slot0[1:0];
  wire [USED-1:0] dr_mask = dr_span[USED-1:0];
  wire [USED-1:0] done_mask = queue_reg[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < USED; i = i + 1) begin
        slot_reg[i] <= FREE;
      end
      queue_count_reg <= 2'd0;
    end else begin
      for (i = 0; i < USED; i = i + 1) begin
        if (grp_valid && grp_slot == i) begin
          slot_reg[i] <= grp_last ? FINISHED : ACCUMULATING;
        end
        if (dr_fire && dr_mask[i]) begin
          slot_reg[i] <= DRAINING;
        end
        if (dr_done && done_mask[i]) begin
          slot_reg[i] <= FREE;
        end
      end
      queue_count_reg <= queue_count_reg + {1'b0, dr_fire} - {1'b0, dr_done};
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

  reg dr_held_reg;
  reg [16:0] dr_payload_reg;
  wire [16:0] dr_payload = {dr_job, dr_slot0, dr_bn, dr_mv};

  always @(posedge clk) begin
    dr_held_reg    <= rst_n && dr_valid && !dr_ready;
    dr_payload_reg <= dr_payload;
  end

  reg [USED-1:0] dr_finished;

  always @(*) begin
    for (i = 0; i < USED; i = i + 1) begin
      dr_finished[i] = !dr_mask[i] || slot_reg[i] == FINISHED;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!grp_valid || since_reg == GROUP[5:0]);
      assume (!grp_valid || grp_slot < USED);
      assume (!grp_valid || (grp_first ? slot_reg[grp_slot] == FREE :
                             slot_reg[grp_slot] == ACCUMULATING));
      assume (!dr_valid || (dr_bn != 5'd0 && dr_bn <= 5'd2 && {1'b0, dr_slot0} + dr_bn <= USED &&
                            dr_mv != 6'd0 && dr_mv <= 6'd32));
      assume (!dr_valid || dr_finished == {USED{1'b1}} || dr_held_reg);
    end
    if (rst_n && !init_reg) begin
      assume (!dr_held_reg || (dr_valid && dr_payload == dr_payload_reg));
    end
  end

  // words read by the drain for the oldest command, per row unit
  reg [USED*4-1:0] read_reg[0:ROWS-1];
  reg [USED*4-1:0] read_now[0:ROWS-1];
  reg [USED*4-1:0] expect_words;
  reg [7:0] words_read_reg;
  reg [7:0] words_out_reg;
  wire [5:0] drain_addr = dut.drain_addr;

  always @(*) begin
    for (i = 0; i < USED * 4; i = i + 1) begin
      expect_words[i] = done_mask[i/4];
    end
  end

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire drain_read = dut.drain_read[row];
      wire rmw_read = dut.g_row[row].u_unit.rmw_read;
      wire rmw_write = dut.g_row[row].u_unit.rmw_write;
      wire [SLOTS-1:0] slot_final = dut.g_row[row].u_unit.slot_final;
      wire [USED*4-1:0] read_bit = drain_read ? ({{(USED * 4 - 1) {1'b0}}, 1'b1} << drain_addr[3:0]) :
                                   {(USED * 4) {1'b0}};
      wire row_present = row < queue_mv_reg[0];

      always @(*) begin
        read_now[row] = read_reg[row] | read_bit;
      end

      always @(posedge clk) begin
        if (!rst_n || dr_done) begin
          read_reg[row] <= {(USED * 4) {1'b0}};
        end else begin
          read_reg[row] <= read_now[row];
        end
      end

      always @(posedge clk) begin
        if (rst_n && !init_reg) begin
          // read-modify-write and drain never meet on the single port
          a_port_exclusive : assert (!(drain_read && (rmw_read || rmw_write)) &&
                                     !(rmw_read && rmw_write));
          // each word of the oldest command once, from a finished slot
          a_read_owned : assert (!drain_read || (queue_count_reg != 2'd0 && row_present &&
                                                 drain_addr[5:4] == 2'd0 &&
                                                 done_mask[drain_addr[3:2]] &&
                                                 slot_final[drain_addr[5:2]]));
          a_read_once : assert ((read_reg[row] & read_bit) == {(USED * 4) {1'b0}});
          a_done_all : assert (!dr_done || read_now[row] == (row_present ? expect_words :
                                                              {(USED * 4) {1'b0}}));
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
      words_read_reg <= words_read_reg + {7'd0, |dut.drain_read};
      words_out_reg  <= words_out_reg + {7'd0, ep_fire};
    end
  end

  wire [7:0] words_held = words_read_reg - words_out_reg;

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      a_done_owed : assert (!dr_done || queue_count_reg != 2'd0);
      a_ep_owed : assert (!ep_valid || words_held != 8'd0);
      a_words_held : assert (words_held <= 8'd4);
      a_idle_drained : assert (!racc_idle || (words_held == 8'd0 && queue_count_reg == {1'b0, dr_done}));
    end
  end

endmodule

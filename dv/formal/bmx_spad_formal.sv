`include "bmx_defs.vh"

module bmx_spad_formal (
    input wire clk,
    input wire rst_n,

    input wire                   ctx_valid,
    input wire [ `BMX_JOB_W-1:0] ctx_job,
    input wire [`BMX_DESC_W-1:0] ctx_desc,
    input wire [  `BMX_JOBS-1:0] poison,
    input wire                   flush,

    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,

    input wire                    cmp_valid,
    input wire [  `BMX_JOB_W-1:0] cmp_job,
    input wire                    cmp_half,
    input wire [             3:0] cmp_ti,
    input wire [             3:0] cmp_tj,
    input wire [             3:0] cmp_groups,
    input wire [             5:0] cmp_kv_last,
    input wire [             5:0] cmp_mv,
    input wire [             5:0] cmp_nv,
    input wire [ `BMX_SLOT_W-1:0] cmp_slot,
    input wire                    cmp_first,
    input wire                    cmp_last,
    input wire                    cmp_release,
    input wire [             4:0] cmp_a_pitch,
    input wire [             4:0] cmp_b_pitch,
    input wire [`BMX_BANK_AW-1:0] cmp_b_base
);

  wire                   cmp_ready;
  wire                   half_free;
  wire                   half_free_id;
  wire [`BMX_ROWS*8-1:0] arr_a_code;
  wire [`BMX_COLS*8-1:0] arr_b_code;
  wire [`BMX_ROWS*2-1:0] arr_a_fmt;
  wire [  `BMX_ROWS-1:0] arr_a_last;
  wire                   grp_valid;
  wire [ `BMX_JOB_W-1:0] grp_job;
  wire [`BMX_SLOT_W-1:0] grp_slot;
  wire                   grp_first;
  wire                   grp_last;
  wire [            1:0] grp_fmt;
  wire [`BMX_ROWS*8-1:0] grp_ascale;
  wire [            7:0] grp_bscale;
  wire                   spad_idle;

  bmx_spad dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_valid   (ctx_valid),
      .ctx_job     (ctx_job),
      .ctx_desc    (ctx_desc),
      .poison      (poison),
      .flush       (flush),
      .rw_valid    (rw_valid),
      .rw_dest     (rw_dest),
      .rw_addr     (rw_addr),
      .rw_data     (rw_data),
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
      .arr_a_code  (arr_a_code),
      .arr_b_code  (arr_b_code),
      .arr_a_fmt   (arr_a_fmt),
      .arr_a_last  (arr_a_last),
      .grp_valid   (grp_valid),
      .grp_job     (grp_job),
      .grp_slot    (grp_slot),
      .grp_first   (grp_first),
      .grp_last    (grp_last),
      .grp_fmt     (grp_fmt),
      .grp_ascale  (grp_ascale),
      .grp_bscale  (grp_bscale),
      .spad_idle   (spad_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  wire cmp_fire = cmp_valid && cmp_ready;

  // commands held until taken, in range
  reg cmp_held_reg;
  reg [57:0] cmp_payload_reg;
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

  always @(posedge clk) begin
    cmp_held_reg    <= rst_n && !flush && cmp_valid && !cmp_ready;
    cmp_payload_reg <= cmp_payload;
  end

  // a half is read from its first command until its release is answered,
  // or until the feeders are idle
  reg [1:0] reading_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      reading_reg <= 2'b00;
    end else begin
      if (spad_idle) begin
        reading_reg <= 2'b00;
      end
      if (half_free) begin
        reading_reg[half_free_id] <= 1'b0;
      end
      if (cmp_fire) begin
        reading_reg[cmp_half] <= 1'b1;
      end
    end
  end

  // the release marks the last command on its half
  reg [1:0] released_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      released_reg <= 2'b00;
    end else begin
      if (half_free) begin
        released_reg[half_free_id] <= 1'b0;
      end
      if (cmp_fire && cmp_release) begin
        released_reg[cmp_half] <= 1'b1;
      end
    end
  end

  wire rw_spad = rw_valid && (rw_dest == `BMX_DEST_SPAD_A || rw_dest == `BMX_DEST_SPAD_B);

  always @(*) begin
    if (rst_n) begin
      assume (!cmp_valid || (cmp_groups != 4'd0 && cmp_groups <= 4'd8 && cmp_kv_last != 6'd0 &&
                             cmp_kv_last <= 6'd32 && cmp_mv != 6'd0 && cmp_mv <= 6'd32 &&
                             cmp_nv != 6'd0 && cmp_nv <= 6'd32 && cmp_a_pitch != 5'd0 &&
                             cmp_b_pitch != 5'd0 && cmp_b_base != 8'd0));
      assume (!cmp_valid || !released_reg[cmp_half]);
      // sequencer ownership: read data lands only on a half that is not read
      assume (!rw_spad || !reading_reg[rw_addr[11]]);
      assume (!rw_spad || !(cmp_fire && cmp_half == rw_addr[11]));
      assume (!flush || spad_idle);
    end
    if (rst_n && !init_reg) begin
      assume (!cmp_held_reg || (cmp_valid && cmp_payload == cmp_payload_reg));
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // one access per bank and cycle
      a_bank_write_read_a : assert ((dut.bank_write & dut.bank_read_a) == 16'd0);
      a_bank_write_read_b : assert ((dut.bank_write & dut.bank_read_b) == 16'd0);
      a_bank_read_a_read_b : assert ((dut.bank_read_a & dut.bank_read_b) == 16'd0);
      // reads only from a half that a taken command names
      a_read_owned : assert (!dut.rd_valid || reading_reg[dut.rd_half]);
    end
  end

endmodule

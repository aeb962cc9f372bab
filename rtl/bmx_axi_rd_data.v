`include "bmx_defs.vh"

module bmx_axi_rd_data (
    input wire clk,
    input wire rst_n,

    // read data channel
    input  wire [  `BMX_ID_W-1:0] m_axi_rid,
    input  wire [`BMX_DATA_W-1:0] m_axi_rdata,
    input  wire [`BMX_RESP_W-1:0] m_axi_rresp,
    input  wire                   m_axi_rlast,
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,

    // request contexts from the issue side
    input wire                          ctx_push,
    input wire [         `BMX_ID_W-1:0] ctx_id,
    input wire [`BMX_BEAT_OFFSET_W-1:0] ctx_offset,
    input wire [  `BMX_REQ_BEATS_W-1:0] ctx_beats,
    input wire                          ctx_tail,
    input wire [        `BMX_JOB_W-1:0] ctx_job,
    input wire [       `BMX_DEST_W-1:0] ctx_dest,
    input wire [  `BMX_DEST_ADDR_W-1:0] ctx_dest_addr,
    input wire [      `BMX_PITCH_W-1:0] ctx_pitch,
    input wire [  `BMX_HALF_BANK_W-1:0] ctx_wrap_bank,

    input  wire [  `BMX_RD_IDS-1:0] trunc,
    input  wire [`BMX_RD_IDS*8-1:0] trunc_beats,
    output wire [  `BMX_RD_IDS-1:0] trunc_busy,

    output wire                 burst_done,
    output wire [`BMX_ID_W-1:0] burst_done_id,

    // realigned words
    output wire                        rw_valid,
    output wire [     `BMX_DEST_W-1:0] rw_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    output wire [      `BMX_JOB_W-1:0] rw_job,
    output wire [     `BMX_DATA_W-1:0] rw_data,

    // request completions
    output wire                        rdone_valid,
    output wire [     `BMX_DEST_W-1:0] rdone_dest,
    output wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    output wire [      `BMX_JOB_W-1:0] rdone_job,
    output wire [     `BMX_RESP_W-1:0] rdone_resp,

    output wire data_idle
);

  localparam IDS = `BMX_RD_IDS;
  localparam ID_W = `BMX_ID_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam DEST_W = `BMX_DEST_W;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam OFFSET_W = 5;
  localparam BEATS_W = 8;
  localparam PITCH_W = 5;
  localparam BANK_W = 3;
  localparam WORD_W = `BMX_BANK_AW;
  localparam CURSOR_W = DEST_ADDR_W + WORD_W + PITCH_W;

  // context fields
  localparam C_WRAP = 0;
  localparam C_PITCH = C_WRAP + BANK_W;
  localparam C_DADDR = C_PITCH + PITCH_W;
  localparam C_DEST = C_DADDR + DEST_ADDR_W;
  localparam C_JOB = C_DEST + DEST_W;
  localparam C_TAIL = C_JOB + JOB_W;
  localparam C_BEATS = C_TAIL + 1;
  localparam C_OFFSET = C_BEATS + BEATS_W;
  localparam C_W = C_OFFSET + OFFSET_W;

  function is_error;
    input [`BMX_RESP_W-1:0] resp;
    begin
      is_error = (resp == `BMX_RESP_SLVERR) || (resp == `BMX_RESP_DECERR);
    end
  endfunction

  wire [C_W-1:0] ctx_in = {
    ctx_offset, ctx_beats, ctx_tail, ctx_job, ctx_dest, ctx_dest_addr, ctx_pitch, ctx_wrap_bank
  };

  // beat capture
  reg s1_valid_reg;
  reg s1_valid_next;
  reg [ID_W-1:0] s1_id_reg;
  reg [DATA_W-1:0] s1_data_reg;
  reg [1:0] s1_resp_reg;
  reg s1_last_reg;
  reg stall_reg;
  reg stall_next;

  assign m_axi_rready = rst_n && !stall_reg;
  wire accept = m_axi_rvalid && m_axi_rready;

  always @(posedge clk) begin
    if (accept) begin
      s1_id_reg   <= m_axi_rid;
      s1_data_reg <= m_axi_rdata;
      s1_resp_reg <= m_axi_rresp;
      s1_last_reg <= m_axi_rlast;
    end
  end

  // per-id state gathered for the beat in stage 1
  wire [IDS*C_W-1:0] head_flat;
  wire [IDS-1:0] head_trunc;
  wire [IDS-1:0] ctx_empty;
  wire [IDS*BEATS_W-1:0] rx_beat_flat;
  wire [IDS*BEATS_W-1:0] trunc_beats_flat;
  wire [IDS*CURSOR_W-1:0] cursor_flat;
  wire [IDS*2-1:0] resp_flat;
  wire [IDS*DATA_W-1:0] carry_flat;

  wire [C_W-1:0] head = head_flat[s1_id_reg*C_W+:C_W];
  wire truncated = head_trunc[s1_id_reg];
  wire [OFFSET_W-1:0] offset = head[C_OFFSET+:OFFSET_W];
  wire [BEATS_W-1:0] beats = truncated ? trunc_beats_flat[s1_id_reg*BEATS_W+:BEATS_W] : head[C_BEATS+:BEATS_W];
  wire tail = head[C_TAIL] && !truncated;
  wire [PITCH_W-1:0] pitch = head[C_PITCH+:PITCH_W];
  wire [BANK_W-1:0] wrap_bank = head[C_WRAP+:BANK_W];
  wire [DEST_ADDR_W-1:0] first_addr = head[C_DADDR+:DEST_ADDR_W];
  wire [BEATS_W-1:0] rx_beat = rx_beat_flat[s1_id_reg*BEATS_W+:BEATS_W];
  wire [1:0] resp_so_far = resp_flat[s1_id_reg*2+:2];
  wire [DATA_W-1:0] carry = carry_flat[s1_id_reg*DATA_W+:DATA_W];

  // a beat emits word k, word k-1 or (at an unaligned tail) two words
  wire first_beat = (rx_beat == {BEATS_W{1'b0}});
  wire last_beat = (rx_beat == beats - 1'b1);
  wire emit_joined = (offset == {OFFSET_W{1'b0}}) || !first_beat;
  wire emit_tail = last_beat && tail;
  wire double = emit_joined && emit_tail;
  wire [1:0] resp_merged = is_error(
      resp_so_far
  ) ? resp_so_far : (is_error(
      s1_resp_reg
  ) ? s1_resp_reg : `BMX_RESP_OKAY);

  // destination cursor
  wire [CURSOR_W-1:0] cursor_init = {first_addr, first_addr[WORD_W-1:0], {PITCH_W{1'b0}}};
  wire [CURSOR_W-1:0] cursor = first_beat ? cursor_init : cursor_flat[s1_id_reg*CURSOR_W+:CURSOR_W];
  wire [DEST_ADDR_W-1:0] cursor_addr = cursor[CURSOR_W-1-:DEST_ADDR_W];
  wire [WORD_W-1:0] cursor_base = cursor[PITCH_W+:WORD_W];
  wire [PITCH_W-1:0] cursor_col = cursor[PITCH_W-1:0];

  // next word, linear for pitch 0, otherwise along the row and then to the next bank
  reg [CURSOR_W-1:0] cursor_step;
  reg [BANK_W-1:0] step_bank;
  reg [WORD_W-1:0] step_base;

  always @(*) begin
    step_bank = cursor_addr[WORD_W+:BANK_W] + 1'b1;
    step_base = cursor_base;
    if (pitch == {PITCH_W{1'b0}}) begin
      cursor_step = {cursor_addr + 1'b1, cursor_base, cursor_col};
    end else if (cursor_col == pitch - 1'b1) begin
      if (step_bank == wrap_bank) begin
        step_base = cursor_base + {{(WORD_W - PITCH_W) {1'b0}}, pitch};
      end
      cursor_step = {cursor_addr[DEST_ADDR_W-1], step_bank, step_base, step_base, {PITCH_W{1'b0}}};
    end else begin
      cursor_step = {
        cursor_addr[DEST_ADDR_W-1:WORD_W],
        cursor_addr[WORD_W-1:0] + 1'b1,
        cursor_base,
        cursor_col + 1'b1
      };
    end
  end

  // shift operands, and the second word of a double beat
  reg s2_valid_reg;
  reg s2_valid_next;
  reg s2_word_reg;
  reg s2_word_next;
  reg s2_second_reg;
  reg s2_second_next;
  reg s2_done_reg;
  reg s2_done_next;
  reg [DATA_W-1:0] s2_high_reg;
  reg [DATA_W-1:0] s2_high_next;
  reg [DATA_W-1:0] s2_low_reg;
  reg [DATA_W-1:0] s2_low_next;
  reg [OFFSET_W-1:0] s2_shift_reg;
  reg [OFFSET_W-1:0] s2_shift_next;
  reg [DEST_ADDR_W-1:0] s2_addr_reg;
  reg [DEST_ADDR_W-1:0] s2_addr_next;
  reg [DEST_ADDR_W-1:0] s2_second_addr_reg;
  reg [DEST_ADDR_W-1:0] s2_second_addr_next;
  reg [DEST_ADDR_W-1:0] s2_first_addr_reg;
  reg [DEST_ADDR_W-1:0] s2_first_addr_next;
  reg [DEST_W-1:0] s2_dest_reg;
  reg [DEST_W-1:0] s2_dest_next;
  reg [JOB_W-1:0] s2_job_reg;
  reg [JOB_W-1:0] s2_job_next;
  reg [1:0] s2_resp_reg;
  reg [1:0] s2_resp_next;

  wire second_pending = s2_valid_reg && s2_second_reg;
  wire beat_go = s1_valid_reg && !second_pending;

  always @(*) begin
    s1_valid_next = accept || (s1_valid_reg && !beat_go);
    stall_next = beat_go && double;

    s2_valid_next = 1'b0;
    s2_word_next = s2_word_reg;
    s2_second_next = 1'b0;
    s2_done_next = s2_done_reg;
    s2_high_next = s2_high_reg;
    s2_low_next = s2_low_reg;
    s2_shift_next = s2_shift_reg;
    s2_addr_next = s2_addr_reg;
    s2_second_addr_next = s2_second_addr_reg;
    s2_first_addr_next = s2_first_addr_reg;
    s2_dest_next = s2_dest_reg;
    s2_job_next = s2_job_reg;
    s2_resp_next = s2_resp_reg;

    if (second_pending) begin
      s2_valid_next = 1'b1;
      s2_word_next  = 1'b1;
      s2_low_next   = s2_high_reg;
      s2_addr_next  = s2_second_addr_reg;
    end else if (beat_go) begin
      s2_valid_next = emit_joined || emit_tail || (last_beat && !truncated);
      s2_word_next = emit_joined || emit_tail;
      s2_second_next = double;
      s2_done_next = last_beat && !truncated;
      s2_high_next = s1_data_reg;
      s2_low_next = ((offset == {OFFSET_W{1'b0}}) || !emit_joined) ? s1_data_reg : carry;
      s2_shift_next = offset;
      s2_addr_next = cursor_addr;
      s2_second_addr_next = cursor_step[CURSOR_W-1-:DEST_ADDR_W];
      s2_first_addr_next = first_addr;
      s2_dest_next = head[C_DEST+:DEST_W];
      s2_job_next = head[C_JOB+:JOB_W];
      s2_resp_next = resp_merged;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      stall_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s2_second_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s1_valid_next;
      stall_reg <= stall_next;
      s2_valid_reg <= s2_valid_next;
      s2_second_reg <= s2_second_next;
    end
  end

  always @(posedge clk) begin
    s2_word_reg <= s2_word_next;
    s2_done_reg <= s2_done_next;
    s2_high_reg <= s2_high_next;
    s2_low_reg <= s2_low_next;
    s2_shift_reg <= s2_shift_next;
    s2_addr_reg <= s2_addr_next;
    s2_second_addr_reg <= s2_second_addr_next;
    s2_first_addr_reg <= s2_first_addr_next;
    s2_dest_reg <= s2_dest_next;
    s2_job_reg <= s2_job_next;
    s2_resp_reg <= s2_resp_next;
  end

  assign burst_done = beat_go && s1_last_reg;
  assign burst_done_id = s1_id_reg;

  // per-id contexts, carry, cursor and error
  genvar g;
  generate
    for (g = 0; g < IDS; g = g + 1) begin : g_id
      reg [BEATS_W-1:0] rx_beat_reg;
      reg [BEATS_W-1:0] rx_beat_next;
      reg [CURSOR_W-1:0] cursor_reg;
      reg [CURSOR_W-1:0] cursor_next;
      reg [`BMX_RESP_W-1:0] resp_reg;
      reg [`BMX_RESP_W-1:0] resp_next;
      reg [DATA_W-1:0] carry_reg;
      reg trunc_reg;
      reg trunc_next;
      reg [BEATS_W-1:0] trunc_beats_reg;
      reg [BEATS_W-1:0] trunc_beats_next;

      wire here = beat_go && (s1_id_reg == g);
      wire ctx_valid;
      wire [C_W-1:0] ctx_head;
      wire [2:0] ctx_level;
      /* verilator lint_off UNUSEDSIGNAL */  // the pin rule keeps a free entry, the checker watches it
      wire ctx_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      // a truncated request is the newest on its id, so it is the head once the level is 1
      wire trunc_head = trunc_reg && (ctx_level == 3'd1);

      // truncated after every issued beat had already been processed
      wire trunc_spent = trunc_head && (rx_beat_reg == trunc_beats_reg);
      wire pop = (here && last_beat) || trunc_spent;

      bmx_fifo #(
          .WIDTH(C_W),
          .DEPTH(`BMX_RD_BURSTS_PER_ID),
          .PTR_W(2)
      ) u_ctx (
          .clk    (clk),
          .rst_n  (rst_n),
          .flush  (1'b0),
          .s_valid(ctx_push && (ctx_id == g)),
          .s_ready(ctx_ready),
          .s_data (ctx_in),
          .m_valid(ctx_valid),
          .m_ready(pop),
          .m_data (ctx_head),
          .level  (ctx_level)
      );

      assign head_flat[g*C_W+:C_W] = ctx_head;
      assign head_trunc[g] = trunc_head;
      assign ctx_empty[g] = !ctx_valid;
      assign rx_beat_flat[g*BEATS_W+:BEATS_W] = rx_beat_reg;
      assign trunc_beats_flat[g*BEATS_W+:BEATS_W] = trunc_beats_reg;
      assign cursor_flat[g*CURSOR_W+:CURSOR_W] = cursor_reg;
      assign resp_flat[g*2+:2] = resp_reg;
      assign carry_flat[g*DATA_W+:DATA_W] = carry_reg;
      assign trunc_busy[g] = trunc_reg;

      always @(*) begin
        rx_beat_next = rx_beat_reg;
        cursor_next = cursor_reg;
        resp_next = resp_reg;
        trunc_next = trunc_reg;
        trunc_beats_next = trunc_beats_reg;
        if (trunc[g]) begin
          trunc_next = 1'b1;
          trunc_beats_next = trunc_beats[g*8+:8];
        end
        if (pop && trunc_head) begin
          trunc_next = 1'b0;
        end
        if (trunc_spent) begin
          rx_beat_next = {BEATS_W{1'b0}};
          resp_next = `BMX_RESP_OKAY;
        end
        if (here) begin
          rx_beat_next = last_beat ? {BEATS_W{1'b0}} : rx_beat_reg + 1'b1;
          cursor_next = (emit_joined || emit_tail) ? cursor_step : cursor;
          resp_next = last_beat ? `BMX_RESP_OKAY : resp_merged;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          rx_beat_reg <= {BEATS_W{1'b0}};
          resp_reg <= `BMX_RESP_OKAY;
          trunc_reg <= 1'b0;
        end else begin
          rx_beat_reg <= rx_beat_next;
          resp_reg <= resp_next;
          trunc_reg <= trunc_next;
        end
      end

      always @(posedge clk) begin
        cursor_reg <= cursor_next;
        trunc_beats_reg <= trunc_beats_next;
        if (here) begin
          carry_reg <= s1_data_reg;
        end
      end
    end
  endgenerate

  // byte shift across the two beats
  reg rw_valid_reg;
  reg [DEST_W-1:0] rw_dest_reg;
  reg [DEST_ADDR_W-1:0] rw_addr_reg;
  reg [JOB_W-1:0] rw_job_reg;
  reg [DATA_W-1:0] rw_data_reg;
  reg rdone_valid_reg;
  reg [DEST_W-1:0] rdone_dest_reg;
  reg [DEST_ADDR_W-1:0] rdone_addr_reg;
  reg [JOB_W-1:0] rdone_job_reg;
  reg [`BMX_RESP_W-1:0] rdone_resp_reg;

  wire [2*DATA_W-1:0] shift_pair = {s2_high_reg, s2_low_reg};
  reg [DATA_W-1:0] shifted;

  always @(*) begin : shifted_logic
    integer byte_index;
    for (byte_index = 0; byte_index < DATA_W / 8; byte_index = byte_index + 1) begin
      shifted[byte_index*8+:8] = shift_pair[(byte_index+{27'd0, s2_shift_reg})*8+:8];
    end
  end
  wire word_out = s2_valid_reg && s2_word_reg;
  wire done_out = s2_valid_reg && s2_done_reg && !s2_second_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rw_valid_reg <= 1'b0;
      rdone_valid_reg <= 1'b0;
    end else begin
      rw_valid_reg <= word_out;
      rdone_valid_reg <= done_out;
    end
  end

  always @(posedge clk) begin
    if (word_out) begin
      rw_dest_reg <= s2_dest_reg;
      rw_addr_reg <= s2_addr_reg;
      rw_job_reg  <= s2_job_reg;
      rw_data_reg <= shifted;
    end
    if (done_out) begin
      rdone_dest_reg <= s2_dest_reg;
      rdone_addr_reg <= s2_first_addr_reg;
      rdone_job_reg  <= s2_job_reg;
      rdone_resp_reg <= s2_resp_reg;
    end
  end

  assign rw_valid = rst_n && rw_valid_reg;
  assign rw_dest = rw_dest_reg;
  assign rw_addr = rw_addr_reg;
  assign rw_job = rw_job_reg;
  assign rw_data = rw_data_reg;
  assign rdone_valid = rst_n && rdone_valid_reg;
  assign rdone_dest = rdone_dest_reg;
  assign rdone_addr = rdone_addr_reg;
  assign rdone_job = rdone_job_reg;
  assign rdone_resp = rdone_resp_reg;

  assign data_idle = !s1_valid_reg && !s2_valid_reg && !rw_valid_reg && !rdone_valid_reg &&
      (&ctx_empty) && !(|trunc_busy);

endmodule

`include "bmx_defs.vh"

module bmx_axi_rd_data #(
    parameter RD_BURSTS_PER_ID = `BMX_RD_BURSTS_PER_ID
) (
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

    input wire [`BMX_RD_IDS-1:0] trunc,
    input wire [`BMX_RD_IDS*`BMX_REQ_BEATS_W-1:0] trunc_beats,
    output wire [`BMX_RD_IDS-1:0] trunc_busy,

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

    // error beats
    output wire                   rerr_valid,
    output wire [`BMX_DEST_W-1:0] rerr_dest,
    output wire [ `BMX_JOB_W-1:0] rerr_job,
    output wire [`BMX_RESP_W-1:0] rerr_resp,

    output wire data_idle
);

  localparam IDS = `BMX_RD_IDS;
  localparam ID_W = `BMX_ID_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam DEST_W = `BMX_DEST_W;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam BEATS_W = `BMX_REQ_BEATS_W;
  localparam PITCH_W = `BMX_PITCH_W;
  localparam BANK_W = `BMX_HALF_BANK_W;
  localparam WORD_W = `BMX_BANK_AW;
  localparam CURSOR_W = DEST_ADDR_W + WORD_W + PITCH_W;
  localparam BYTE_W = 8;
  localparam INDEX_W = 32;
  localparam CTX_PTR_W = $clog2(RD_BURSTS_PER_ID);
  localparam [CTX_PTR_W:0] CTX_ONE = 1;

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
  reg [`BMX_RESP_W-1:0] s1_resp_reg;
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

  // per-id results for the beat in stage 1. Every id evaluates its own head
  // and cursor step in parallel, so only the results pass the 16:1 muxes.
  wire [IDS-1:0] ctx_empty;
  wire [IDS-1:0] id_truncated;
  wire [IDS-1:0] id_last;
  wire [IDS-1:0] id_joined;
  wire [IDS-1:0] id_tail;
  wire [IDS*OFFSET_W-1:0] id_offset;
  wire [IDS*DEST_ADDR_W-1:0] id_first_addr;
  wire [IDS*DEST_ADDR_W-1:0] id_addr;
  wire [IDS*DEST_ADDR_W-1:0] id_step_addr;
  wire [IDS*DEST_W-1:0] id_dest;
  wire [IDS*JOB_W-1:0] id_job;
  wire [IDS*`BMX_RESP_W-1:0] id_resp;
  wire [IDS*DATA_W-1:0] id_carry;

  wire truncated = id_truncated[s1_id_reg];
  wire last_beat = id_last[s1_id_reg];
  wire emit_joined = id_joined[s1_id_reg];
  wire emit_tail = id_tail[s1_id_reg];
  wire double = emit_joined && emit_tail;
  wire [OFFSET_W-1:0] offset = id_offset[s1_id_reg*OFFSET_W+:OFFSET_W];
  wire [DEST_ADDR_W-1:0] first_addr = id_first_addr[s1_id_reg*DEST_ADDR_W+:DEST_ADDR_W];
  wire [DEST_ADDR_W-1:0] beat_addr = id_addr[s1_id_reg*DEST_ADDR_W+:DEST_ADDR_W];
  wire [DEST_ADDR_W-1:0] step_addr = id_step_addr[s1_id_reg*DEST_ADDR_W+:DEST_ADDR_W];
  wire [DEST_W-1:0] beat_dest = id_dest[s1_id_reg*DEST_W+:DEST_W];
  wire [JOB_W-1:0] beat_job = id_job[s1_id_reg*JOB_W+:JOB_W];
  wire [`BMX_RESP_W-1:0] resp_merged = id_resp[s1_id_reg*`BMX_RESP_W+:`BMX_RESP_W];
  wire [DATA_W-1:0] carry = id_carry[s1_id_reg*DATA_W+:DATA_W];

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
  reg [`BMX_RESP_W-1:0] s2_resp_reg;
  reg [`BMX_RESP_W-1:0] s2_resp_next;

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
      s2_addr_next = beat_addr;
      s2_second_addr_next = step_addr;
      s2_first_addr_next = first_addr;
      s2_dest_next = beat_dest;
      s2_job_next = beat_job;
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

  // error beat, reported a cycle after the beat stage rather than with the
  // last beat, because the slave may hold the rest of the burst back
  reg rerr_valid_reg;
  reg [DEST_W-1:0] rerr_dest_reg;
  reg [JOB_W-1:0] rerr_job_reg;
  reg [`BMX_RESP_W-1:0] rerr_resp_reg;

  wire error_beat = beat_go && is_error(s1_resp_reg) && !truncated;

  always @(posedge clk) begin
    if (!rst_n) begin
      rerr_valid_reg <= 1'b0;
    end else begin
      rerr_valid_reg <= error_beat;
    end
  end

  always @(posedge clk) begin
    if (error_beat) begin
      rerr_dest_reg <= beat_dest;
      rerr_job_reg  <= beat_job;
      rerr_resp_reg <= s1_resp_reg;
    end
  end

  assign rerr_valid = rst_n && rerr_valid_reg;
  assign rerr_dest  = rerr_dest_reg;
  assign rerr_job   = rerr_job_reg;
  assign rerr_resp  = rerr_resp_reg;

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
      wire [CTX_PTR_W:0] ctx_level;
      /* verilator lint_off UNUSEDSIGNAL */  // the pin rule keeps a free entry, the checker watches it
      wire ctx_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      // a truncated request is the newest on its id, so it is the head once the level is 1
      wire trunc_head = trunc_reg && (ctx_level == CTX_ONE);

      // head fields
      wire [OFFSET_W-1:0] head_offset = ctx_head[C_OFFSET+:OFFSET_W];
      wire [BEATS_W-1:0] head_beats = trunc_head ? trunc_beats_reg : ctx_head[C_BEATS+:BEATS_W];
      wire head_tail = ctx_head[C_TAIL] && !trunc_head;
      wire [PITCH_W-1:0] pitch = ctx_head[C_PITCH+:PITCH_W];
      wire [BANK_W-1:0] wrap_bank = ctx_head[C_WRAP+:BANK_W];
      wire [DEST_ADDR_W-1:0] head_addr = ctx_head[C_DADDR+:DEST_ADDR_W];

      // a beat emits word k, word k-1 or (at an unaligned tail) two words
      wire first_beat = (rx_beat_reg == {BEATS_W{1'b0}});
      wire final_beat = (rx_beat_reg == head_beats - 1'b1);
      wire joined = (head_offset == {OFFSET_W{1'b0}}) || !first_beat;
      wire tail_word = final_beat && head_tail;
      wire [`BMX_RESP_W-1:0] merged_resp = is_error(
          resp_reg
      ) ? resp_reg : (is_error(
          s1_resp_reg
      ) ? s1_resp_reg : `BMX_RESP_OKAY);

      // destination cursor
      wire [CURSOR_W-1:0] cursor_init = {head_addr, head_addr[WORD_W-1:0], {PITCH_W{1'b0}}};
      wire [CURSOR_W-1:0] cursor = first_beat ? cursor_init : cursor_reg;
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
          cursor_step = {
            cursor_addr[DEST_ADDR_W-1], step_bank, step_base, step_base, {PITCH_W{1'b0}}
          };
        end else begin
          cursor_step = {
            cursor_addr[DEST_ADDR_W-1:WORD_W],
            cursor_addr[WORD_W-1:0] + 1'b1,
            cursor_base,
            cursor_col + 1'b1
          };
        end
      end

      // truncated after every issued beat had already been processed
      wire trunc_spent = trunc_head && (rx_beat_reg == trunc_beats_reg);
      wire pop = (here && final_beat) || trunc_spent;

      bmx_fifo #(
          .WIDTH(C_W),
          .DEPTH(RD_BURSTS_PER_ID),
          .PTR_W(CTX_PTR_W)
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

      assign ctx_empty[g] = !ctx_valid;
      assign id_truncated[g] = trunc_head;
      assign id_last[g] = final_beat;
      assign id_joined[g] = joined;
      assign id_tail[g] = tail_word;
      assign id_offset[g*OFFSET_W+:OFFSET_W] = head_offset;
      assign id_first_addr[g*DEST_ADDR_W+:DEST_ADDR_W] = head_addr;
      assign id_addr[g*DEST_ADDR_W+:DEST_ADDR_W] = cursor_addr;
      assign id_step_addr[g*DEST_ADDR_W+:DEST_ADDR_W] = cursor_step[CURSOR_W-1-:DEST_ADDR_W];
      assign id_dest[g*DEST_W+:DEST_W] = ctx_head[C_DEST+:DEST_W];
      assign id_job[g*JOB_W+:JOB_W] = ctx_head[C_JOB+:JOB_W];
      assign id_resp[g*`BMX_RESP_W+:`BMX_RESP_W] = merged_resp;
      assign id_carry[g*DATA_W+:DATA_W] = carry_reg;
      assign trunc_busy[g] = trunc_reg;

      always @(*) begin
        rx_beat_next = rx_beat_reg;
        cursor_next = cursor_reg;
        resp_next = resp_reg;
        trunc_next = trunc_reg;
        trunc_beats_next = trunc_beats_reg;
        if (trunc[g]) begin
          trunc_next = 1'b1;
          trunc_beats_next = trunc_beats[g*BEATS_W+:BEATS_W];
        end
        if (pop && trunc_head) begin
          trunc_next = 1'b0;
        end
        if (trunc_spent) begin
          rx_beat_next = {BEATS_W{1'b0}};
          resp_next = `BMX_RESP_OKAY;
        end
        if (here) begin
          rx_beat_next = final_beat ? {BEATS_W{1'b0}} : rx_beat_reg + 1'b1;
          cursor_next = (joined || tail_word) ? cursor_step : cursor;
          resp_next = final_beat ? `BMX_RESP_OKAY : merged_resp;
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
    for (byte_index = 0; byte_index < DATA_W / BYTE_W; byte_index = byte_index + 1) begin
      shifted[byte_index*BYTE_W+:BYTE_W] =
          shift_pair[(byte_index+{{(INDEX_W - OFFSET_W) {1'b0}}, s2_shift_reg})*BYTE_W+:BYTE_W];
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
      !rerr_valid_reg && (&ctx_empty) && !(|trunc_busy);

endmodule

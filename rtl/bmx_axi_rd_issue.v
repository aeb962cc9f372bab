`include "bmx_defs.vh"

module bmx_axi_rd_issue #(
    parameter RD_BURSTS_PER_ID = `BMX_RD_BURSTS_PER_ID
) (
    input wire clk,
    input wire rst_n,

    // requests from the address generator
    input  wire                        rq_valid,
    output wire                        rq_ready,
    input  wire [     `BMX_ADDR_W-1:0] rq_addr,
    input  wire [    `BMX_BYTES_W-1:0] rq_bytes,
    input  wire [      `BMX_JOB_W-1:0] rq_job,
    input  wire [     `BMX_DEST_W-1:0] rq_dest,
    input  wire [`BMX_DEST_ADDR_W-1:0] rq_dest_addr,
    input  wire [    `BMX_PITCH_W-1:0] rq_pitch,
    input  wire [`BMX_HALF_BANK_W-1:0] rq_wrap_bank,

    // requests from the host
    input  wire                        dq_valid,
    output wire                        dq_ready,
    input  wire [     `BMX_ADDR_W-1:0] dq_addr,
    input  wire [    `BMX_BYTES_W-1:0] dq_bytes,
    input  wire [`BMX_DEST_ADDR_W-1:0] dq_dest_addr,

    input wire [`BMX_JOBS-1:0] poison,

    // read address channel
    output wire [  `BMX_ID_W-1:0] m_axi_arid,
    output wire [`BMX_ADDR_W-1:0] m_axi_araddr,
    output wire [ `BMX_LEN_W-1:0] m_axi_arlen,
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,

    // request contexts to the data side
    output wire                          ctx_push,
    output wire [         `BMX_ID_W-1:0] ctx_id,
    output wire [`BMX_BEAT_OFFSET_W-1:0] ctx_offset,
    output wire [  `BMX_REQ_BEATS_W-1:0] ctx_beats,
    output wire                          ctx_tail,
    output wire [        `BMX_JOB_W-1:0] ctx_job,
    output wire [       `BMX_DEST_W-1:0] ctx_dest,
    output wire [  `BMX_DEST_ADDR_W-1:0] ctx_dest_addr,
    output wire [      `BMX_PITCH_W-1:0] ctx_pitch,
    output wire [  `BMX_HALF_BANK_W-1:0] ctx_wrap_bank,

    // truncation of poisoned requests, one flag and beat count per id
    output wire [`BMX_RD_IDS-1:0] trunc,
    output wire [`BMX_RD_IDS*`BMX_REQ_BEATS_W-1:0] trunc_beats,
    input wire [`BMX_RD_IDS-1:0] trunc_busy,

    // last beat of a burst processed by the data side
    input wire                 burst_done,
    input wire [`BMX_ID_W-1:0] burst_done_id,

    output wire issue_idle
);

  localparam IDS = `BMX_RD_IDS;
  localparam ID_W = `BMX_ID_W;
  localparam JOB_W = `BMX_JOB_W;
  localparam DEST_W = `BMX_DEST_W;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam OFFSET_W = `BMX_BEAT_OFFSET_W;
  localparam BEAT_ADDR_W = `BMX_ADDR_W - OFFSET_W;
  localparam BYTES_W = `BMX_BYTES_W;
  localparam BEATS_W = `BMX_REQ_BEATS_W;
  localparam LEN_W = `BMX_BURST_LEN_W + 1;
  localparam BURSTS_PER_ID = RD_BURSTS_PER_ID;
  localparam COUNT_W = $clog2(BURSTS_PER_ID + 1);
  localparam PITCH_W = `BMX_PITCH_W;
  localparam BANK_W = `BMX_HALF_BANK_W;
  localparam PAGE_BEAT_W = `BMX_PAGE_W - OFFSET_W;
  localparam QUEUE_PTR_W = 1;
  localparam [BEATS_W-1:0] PAGE_BEATS = 1 << PAGE_BEAT_W;
  localparam [LEN_W-1:0] MAX_BURST = `BMX_MAX_BURST;
  localparam [OFFSET_W:0] BEAT_BYTES = `BMX_BEAT_BYTES;
  localparam [COUNT_W-1:0] LEVEL_ONE = 1;
  localparam [COUNT_W-1:0] LEVEL_TWO = 2;

  // port hold register fields
  localparam RQ_PITCH = BANK_W;
  localparam RQ_DADDR = RQ_PITCH + PITCH_W;
  localparam RQ_DEST = RQ_DADDR + DEST_ADDR_W;
  localparam RQ_JOB = RQ_DEST + DEST_W;
  localparam RQ_BYTES = RQ_JOB + JOB_W;
  localparam RQ_W = RQ_BYTES + `BMX_BYTES_W + `BMX_ADDR_W;
  localparam DQ_W = `BMX_ADDR_W + `BMX_BYTES_W + DEST_ADDR_W;

  // request queue fields
  localparam Q_HOST = 0;
  localparam Q_WRAP = Q_HOST + 1;
  localparam Q_PITCH = Q_WRAP + BANK_W;
  localparam Q_DADDR = Q_PITCH + PITCH_W;
  localparam Q_DEST = Q_DADDR + DEST_ADDR_W;
  localparam Q_JOB = Q_DEST + DEST_W;
  localparam Q_TAIL = Q_JOB + JOB_W;
  localparam Q_BEATS = Q_TAIL + 1;
  localparam Q_OFFSET = Q_BEATS + BEATS_W;
  localparam Q_ADDR = Q_OFFSET + OFFSET_W;
  localparam Q_W = Q_ADDR + BEAT_ADDR_W;

  // context fields held by a slot until its first burst
  localparam C_WRAP = 0;
  localparam C_PITCH = C_WRAP + BANK_W;
  localparam C_DADDR = C_PITCH + PITCH_W;
  localparam C_DEST = C_DADDR + DEST_ADDR_W;
  localparam C_JOB = C_DEST + DEST_W;
  localparam C_TAIL = C_JOB + JOB_W;
  localparam C_BEATS = C_TAIL + 1;
  localparam C_OFFSET = C_BEATS + BEATS_W;
  localparam C_W = C_OFFSET + OFFSET_W;

  function [ID_W-1:0] lowest_set;
    input [IDS-1:0] mask;
    integer i;
    begin
      lowest_set = {ID_W{1'b0}};
      for (i = IDS - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_set = i[ID_W-1:0];
        end
      end
    end
  endfunction

  // first set bit at or after start, wrapping around
  function [ID_W-1:0] rotate_pick;
    input [IDS-1:0] mask;
    input [ID_W-1:0] start;
    reg [IDS-1:0] upper;
    integer i;
    begin
      for (i = 0; i < IDS; i = i + 1) begin
        upper[i] = mask[i] && (i >= start);
      end
      rotate_pick = (|upper) ? lowest_set(upper) : lowest_set(mask);
    end
  endfunction

  // port arbitration. A request that loses the queue to the other port waits
  // in its port's hold register, so each ready depends on registers alone and
  // no path runs from a port's valid to a ready.
  reg prio_host_reg;
  reg prio_host_next;
  reg rq_held_reg;
  reg rq_held_next;
  reg dq_held_reg;
  reg dq_held_next;
  reg [RQ_W-1:0] rq_hold_reg;
  reg [DQ_W-1:0] dq_hold_reg;

  wire queue_in_ready;

  assign rq_ready = rst_n && !rq_held_reg;
  assign dq_ready = rst_n && !dq_held_reg;

  wire rq_take = rq_valid && rq_ready;
  wire dq_take = dq_valid && dq_ready;
  wire rq_present = rq_held_reg || rq_take;
  wire dq_present = dq_held_reg || dq_take;
  wire select_host = dq_present && (!rq_present || prio_host_reg);
  wire queue_in_valid = rst_n && (rq_present || dq_present);
  wire queue_push = queue_in_valid && queue_in_ready;

  wire [RQ_W-1:0] rq_fields = rq_held_reg ? rq_hold_reg : {
    rq_addr, rq_bytes, rq_job, rq_dest, rq_dest_addr, rq_pitch, rq_wrap_bank
  };
  wire [DQ_W-1:0] dq_fields = dq_held_reg ? dq_hold_reg : {dq_addr, dq_bytes, dq_dest_addr};

  wire [`BMX_ADDR_W-1:0] in_addr = select_host ? dq_fields[DQ_W-1-:`BMX_ADDR_W] :
      rq_fields[RQ_W-1-:`BMX_ADDR_W];
  wire [`BMX_BYTES_W-1:0] in_bytes = select_host ? dq_fields[DEST_ADDR_W+:`BMX_BYTES_W] :
      rq_fields[RQ_BYTES+:`BMX_BYTES_W];
  wire [JOB_W-1:0] in_job = select_host ? {JOB_W{1'b0}} : rq_fields[RQ_JOB+:JOB_W];
  wire [DEST_W-1:0] in_dest = select_host ? `BMX_DEST_DESC : rq_fields[RQ_DEST+:DEST_W];
  wire [DEST_ADDR_W-1:0] in_dest_addr = select_host ? dq_fields[DEST_ADDR_W-1:0] :
      rq_fields[RQ_DADDR+:DEST_ADDR_W];
  wire [PITCH_W-1:0] in_pitch = select_host ? {PITCH_W{1'b0}} : rq_fields[RQ_PITCH+:PITCH_W];
  wire [BANK_W-1:0] in_wrap = select_host ? {BANK_W{1'b0}} : rq_fields[BANK_W-1:0];

  // beats on the bus and whether the last word sits in the last beat alone
  wire [OFFSET_W-1:0] in_offset = in_addr[OFFSET_W-1:0];
  wire in_part = (in_bytes[OFFSET_W-1:0] != {OFFSET_W{1'b0}});
  wire in_unaligned = (in_offset != {OFFSET_W{1'b0}});
  wire [OFFSET_W:0] in_last_bytes = in_part ? {1'b0, in_bytes[OFFSET_W-1:0]} : BEAT_BYTES;
  wire [BEATS_W-1:0] in_words = in_bytes[BYTES_W-1:OFFSET_W] + {{(BEATS_W - 1) {1'b0}}, in_part};
  wire [OFFSET_W+1:0] in_last_end = {2'b00, in_offset} + {1'b0, in_last_bytes};
  wire in_tail = in_unaligned && (in_last_end <= {1'b0, BEAT_BYTES});
  wire [BEATS_W-1:0] in_beats = in_words + {{(BEATS_W - 1) {1'b0}}, in_unaligned && !in_tail};

  wire [Q_W-1:0] queue_in_data = {
    in_addr[`BMX_ADDR_W-1:OFFSET_W],
    in_offset,
    in_beats,
    in_tail,
    in_job,
    in_dest,
    in_dest_addr,
    in_pitch,
    in_wrap,
    select_host
  };

  always @(*) begin
    prio_host_next = prio_host_reg;
    if (queue_push) begin
      prio_host_next = !select_host;
    end
    rq_held_next = rq_present && !(queue_push && !select_host);
    dq_held_next = dq_present && !(queue_push && select_host);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prio_host_reg <= 1'b0;
      rq_held_reg   <= 1'b0;
      dq_held_reg   <= 1'b0;
    end else begin
      prio_host_reg <= prio_host_next;
      rq_held_reg   <= rq_held_next;
      dq_held_reg   <= dq_held_next;
    end
  end

  always @(posedge clk) begin
    if (!rq_held_reg) begin
      rq_hold_reg <= rq_fields;
    end
    if (!dq_held_reg) begin
      dq_hold_reg <= dq_fields;
    end
  end

  wire                 queue_valid;
  wire                 queue_pop;
  wire [      Q_W-1:0] queue_data;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the checker
  wire [QUEUE_PTR_W:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  bmx_fifo #(
      .WIDTH(Q_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush  (1'b0),
      .s_valid(queue_in_valid),
      .s_ready(queue_in_ready),
      .s_data (queue_in_data),
      .m_valid(queue_valid),
      .m_ready(queue_pop),
      .m_data (queue_data),
      .level  (queue_level)
  );

  wire [JOB_W-1:0] head_job = queue_data[Q_JOB+:JOB_W];
  wire head_host = queue_data[Q_HOST];
  wire head_poisoned = !head_host && poison[head_job];

  // per-id state seen across slots
  wire [IDS-1:0] slot_valid;
  wire [IDS-1:0] slot_first;
  wire [IDS-1:0] slot_eligible;
  wire [IDS-1:0] count_full;
  wire [IDS*COUNT_W-1:0] count_flat;
  wire [IDS*BEAT_ADDR_W-1:0] slot_addr_flat;
  wire [IDS*LEN_W-1:0] slot_len_flat;
  wire [IDS*C_W-1:0] slot_ctx_flat;

  // pin the head request to the least loaded free id
  reg [ID_W-1:0] pin_ptr_reg;
  reg [ID_W-1:0] pin_ptr_next;
  reg [IDS-1:0] pin_free;
  reg [IDS-1:0] pin_level0;
  reg [IDS-1:0] pin_level1;
  reg [IDS-1:0] pin_level2;
  reg [IDS-1:0] pin_candidates;

  always @(*) begin : pin_free_logic
    integer id;
    for (id = 0; id < IDS; id = id + 1) begin
      pin_free[id]   = !slot_valid[id] && !trunc_busy[id] && !count_full[id];
      pin_level0[id] = pin_free[id] && (count_flat[id*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}});
      pin_level1[id] = pin_free[id] && (count_flat[id*COUNT_W+:COUNT_W] == LEVEL_ONE);
      pin_level2[id] = pin_free[id] && (count_flat[id*COUNT_W+:COUNT_W] == LEVEL_TWO);
    end
    if (|pin_level0) begin
      pin_candidates = pin_level0;
    end else if (|pin_level1) begin
      pin_candidates = pin_level1;
    end else if (|pin_level2) begin
      pin_candidates = pin_level2;
    end else begin
      pin_candidates = pin_free;
    end
  end

  wire [ID_W-1:0] pin_id = rotate_pick(pin_candidates, pin_ptr_reg);
  wire pin = queue_valid && !head_poisoned && (|pin_free);
  wire drop = queue_valid && head_poisoned;
  assign queue_pop = pin || drop;

  always @(*) begin
    pin_ptr_next = pin_ptr_reg;
    if (pin) begin
      pin_ptr_next = pin_id + 1'b1;
    end
  end

  // pick one slot per cycle for the address channel
  reg [ID_W-1:0] pick_ptr_reg;
  reg [ID_W-1:0] pick_ptr_next;
  reg arvalid_reg;
  reg arvalid_next;
  reg [ID_W-1:0] arid_reg;
  reg [ID_W-1:0] arid_next;
  reg [BEAT_ADDR_W-1:0] araddr_reg;
  reg [BEAT_ADDR_W-1:0] araddr_next;
  reg [LEN_W-1:0] arlen_reg;
  reg [LEN_W-1:0] arlen_next;

  wire ar_free = !arvalid_reg || m_axi_arready;
  wire [ID_W-1:0] pick_id = rotate_pick(slot_eligible, pick_ptr_reg);
  wire pick = ar_free && (|slot_eligible);
  wire [LEN_W-1:0] pick_len = slot_len_flat[pick_id*LEN_W+:LEN_W];

  // address of the following burst, written back one cycle after the pick
  wire [BEAT_ADDR_W-1:0] next_burst_addr = araddr_reg + {{(BEAT_ADDR_W - LEN_W) {1'b0}}, arlen_reg};

  always @(*) begin
    pick_ptr_next = pick_ptr_reg;
    arvalid_next = arvalid_reg;
    arid_next = arid_reg;
    araddr_next = araddr_reg;
    arlen_next = arlen_reg;
    if (pick) begin
      pick_ptr_next = pick_id + 1'b1;
      arvalid_next = 1'b1;
      arid_next = pick_id;
      araddr_next = slot_addr_flat[pick_id*BEAT_ADDR_W+:BEAT_ADDR_W];
      arlen_next = pick_len;
    end else if (m_axi_arready) begin
      arvalid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pin_ptr_reg  <= {ID_W{1'b0}};
      pick_ptr_reg <= {ID_W{1'b0}};
      arvalid_reg  <= 1'b0;
    end else begin
      pin_ptr_reg  <= pin_ptr_next;
      pick_ptr_reg <= pick_ptr_next;
      arvalid_reg  <= arvalid_next;
    end
  end

  always @(posedge clk) begin
    arid_reg   <= arid_next;
    araddr_reg <= araddr_next;
    arlen_reg  <= arlen_next;
  end

  assign m_axi_arvalid = rst_n && arvalid_reg;
  assign m_axi_arid = arid_reg;
  assign m_axi_araddr = {araddr_reg, {OFFSET_W{1'b0}}};
  assign m_axi_arlen = {{(`BMX_LEN_W - LEN_W) {1'b0}}, arlen_reg} - 1'b1;

  // context of the request whose first burst is picked
  wire [C_W-1:0] pick_ctx = slot_ctx_flat[pick_id*C_W+:C_W];

  assign ctx_push = pick && slot_first[pick_id];
  assign ctx_id = pick_id;
  assign ctx_offset = pick_ctx[C_OFFSET+:OFFSET_W];
  assign ctx_beats = pick_ctx[C_BEATS+:BEATS_W];
  assign ctx_tail = pick_ctx[C_TAIL];
  assign ctx_job = pick_ctx[C_JOB+:JOB_W];
  assign ctx_dest = pick_ctx[C_DEST+:DEST_W];
  assign ctx_dest_addr = pick_ctx[C_DADDR+:DEST_ADDR_W];
  assign ctx_pitch = pick_ctx[C_PITCH+:PITCH_W];
  assign ctx_wrap_bank = pick_ctx[C_WRAP+:BANK_W];

  // one issue slot per id
  genvar g;
  generate
    for (g = 0; g < IDS; g = g + 1) begin : g_slot
      reg valid_reg;
      reg valid_next;
      reg first_reg;
      reg first_next;
      reg busy_reg;
      reg busy_next;
      reg host_reg;
      reg host_next;
      reg [BEAT_ADDR_W-1:0] addr_reg;
      reg [BEAT_ADDR_W-1:0] addr_next;
      reg [BEATS_W-1:0] left_reg;
      reg [BEATS_W-1:0] left_next;
      reg [BEATS_W-1:0] room_reg;
      reg [BEATS_W-1:0] room_next;
      reg [C_W-1:0] ctx_reg;
      reg [C_W-1:0] ctx_next;
      reg [COUNT_W-1:0] count_reg;
      reg [COUNT_W-1:0] count_next;

      wire pinned = pin && (pin_id == g);
      wire picked = pick && (pick_id == g);
      wire done = (burst_done && (burst_done_id == g));
      wire poisoned = valid_reg && !host_reg && poison[ctx_reg[C_JOB+:JOB_W]];
      wire [BEATS_W-1:0] limit = (left_reg < room_reg) ? left_reg : room_reg;
      wire [LEN_W-1:0] len = (limit > {{(BEATS_W - LEN_W) {1'b0}}, MAX_BURST}) ? MAX_BURST : limit[LEN_W-1:0];
      wire last_burst = (left_reg == {{(BEATS_W - LEN_W) {1'b0}}, len});

      assign slot_valid[g] = valid_reg;
      assign slot_first[g] = first_reg;
      assign count_full[g] = (count_reg == BURSTS_PER_ID[COUNT_W-1:0]);
      assign slot_eligible[g] = valid_reg && !busy_reg && !count_full[g] && !poisoned;
      assign count_flat[g*COUNT_W+:COUNT_W] = count_reg;
      assign slot_addr_flat[g*BEAT_ADDR_W+:BEAT_ADDR_W] = addr_reg;
      assign slot_len_flat[g*LEN_W+:LEN_W] = len;
      assign slot_ctx_flat[g*C_W+:C_W] = ctx_reg;

      // a poisoned slot that has issued bursts reports how many beats will return
      assign trunc[g] = poisoned && !first_reg;
      assign trunc_beats[g*BEATS_W+:BEATS_W] = ctx_reg[C_BEATS+:BEATS_W] - left_reg;

      always @(*) begin
        valid_next = valid_reg;
        first_next = first_reg;
        busy_next  = 1'b0;
        host_next  = host_reg;
        addr_next  = addr_reg;
        left_next  = left_reg;
        room_next  = room_reg;
        ctx_next   = ctx_reg;
        count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, picked} - {{(COUNT_W - 1) {1'b0}}, done};

        if (busy_reg) begin
          addr_next = next_burst_addr;
        end

        if (pinned) begin
          valid_next = 1'b1;
          first_next = 1'b1;
          host_next  = queue_data[Q_HOST];
          addr_next  = queue_data[Q_ADDR+:BEAT_ADDR_W];
          left_next  = queue_data[Q_BEATS+:BEATS_W];
          room_next  = PAGE_BEATS - {1'b0, queue_data[Q_ADDR+:PAGE_BEAT_W]};
          ctx_next   = queue_data[Q_ADDR-1:Q_WRAP];
        end else if (picked) begin
          first_next = 1'b0;
          busy_next = !last_burst;
          valid_next = !last_burst;
          left_next = left_reg - {{(BEATS_W - LEN_W) {1'b0}}, len};
          room_next  = (room_reg == {{(BEATS_W - LEN_W) {1'b0}}, len}) ? PAGE_BEATS :
              room_reg - {{(BEATS_W - LEN_W) {1'b0}}, len};
        end else if (poisoned) begin
          valid_next = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
          busy_reg  <= 1'b0;
          count_reg <= {COUNT_W{1'b0}};
        end else begin
          valid_reg <= valid_next;
          busy_reg  <= busy_next;
          count_reg <= count_next;
        end
      end

      always @(posedge clk) begin
        first_reg <= first_next;
        host_reg  <= host_next;
        addr_reg  <= addr_next;
        left_reg  <= left_next;
        room_reg  <= room_next;
        ctx_reg   <= ctx_next;
      end
    end
  endgenerate

  assign issue_idle = !rq_held_reg && !dq_held_reg && !queue_valid && !(|slot_valid) && !arvalid_reg && (count_flat == {(IDS * COUNT_W) {1'b0}});

endmodule

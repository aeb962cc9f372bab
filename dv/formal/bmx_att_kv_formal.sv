`include "bmx_att_defs.vh"

`ifndef FORMAL_REQUESTS
`define FORMAL_REQUESTS 4
`endif

// ring under proof, 0 for K and 1 for V
`ifndef FORMAL_RING
`define FORMAL_RING 0
`endif

module bmx_att_kv_formal (
    input wire clk,
    input wire rst_n,

    input wire [`BMX_ATT_KV_FMT_W-1:0] fmt,
    input wire [`BMX_ATT_D_CODE_W-1:0] d_code,

    input wire                       kv_open_valid,
    input wire                       kv_open_v,
    input wire [`BMX_ATT_SLOT_W-1:0] kv_open_slot,
    input wire [ `BMX_ATT_BLOCK-1:0] kv_open_mask,

    // read stream: a beat of one of the requests in flight, or the first beat of a new one,
    // which asks for whole rows
    input wire                        beat_valid,
    input wire [                 3:0] beat_request,
    input wire [`BMX_ATT_RING_AW-1:0] start_addr,
    input wire [                 4:0] start_beats,
    input wire [     `BMX_DATA_W-1:0] rw_data,

    // ring reads: the next request of the pass in order, or the first of a new pass once the
    // last one has ended
    input wire                       krd_go,
    input wire [`BMX_ATT_SLOT_W-1:0] krd_start_slot,
    input wire                       vrd_go,
    input wire [`BMX_ATT_SLOT_W-1:0] vrd_start_slot
);

  localparam REQUESTS = `FORMAL_REQUESTS;
  localparam RING_V = `FORMAL_RING;
  localparam AW = `BMX_ATT_RING_AW;
  localparam SLOT_W = `BMX_ATT_SLOT_W;
  localparam POS_W = `BMX_ATT_BLOCK_W;
  localparam CHUNK_W = `BMX_ATT_SLICES_W;
  localparam COMMIT = `BMX_ATT_KV_COMMIT;
  localparam ENTRIES = 8;

  // job fields, one context
  wire [`BMX_ATT_DESC_W-1:0] ctx_desc = {{(`BMX_ATT_DESC_W - 50) {1'b0}}, d_code, {46{1'b0}}, fmt};

  // requests in flight, each a run of consecutive ring beats
  reg [REQUESTS-1:0] live_reg;
  reg [AW-1:0] request_addr_reg[0:REQUESTS-1];
  reg [4:0] request_left_reg[0:REQUESTS-1];

  wire beat_live = live_reg[beat_request];
  wire beat_v = (RING_V != 0);
  wire [AW-1:0] beat_addr = beat_live ? request_addr_reg[beat_request] : start_addr;
  wire [4:0] beat_left = beat_live ? request_left_reg[beat_request] : start_beats;

  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {REQUESTS{1'b0}};
    end else if (beat_valid) begin
      live_reg[beat_request] <= beat_left != 5'd1;
      request_addr_reg[beat_request] <= beat_addr + 1'b1;
      request_left_reg[beat_request] <= beat_left - 1'b1;
    end
  end

  wire rw_valid = beat_valid;
  wire [`BMX_DEST_W-1:0] rw_dest = beat_v ? `BMX_ATT_DEST_V : `BMX_ATT_DEST_K;
  wire [`BMX_DEST_ADDR_W-1:0] rw_addr = {{(`BMX_DEST_ADDR_W - AW) {1'b0}}, beat_addr};

  // ring geometry of the job
  wire fp8 = (fmt == `BMX_ATT_KV_E4M3) || (fmt == `BMX_ATT_KV_E5M2);
  wire [2:0] shift = {1'b0, d_code} + (fp8 ? 3'd1 : 3'd2);
  wire [CHUNK_W:0] chunks = fp8 ? ({{CHUNK_W{1'b0}}, 1'b1} << (shift + 1'b1)) :
      ({{CHUNK_W{1'b0}}, 1'b1} << shift);
  wire [CHUNK_W-1:0] chunk_last = chunks[CHUNK_W-1:0] - 1'b1;
  wire wide = (shift == 3'd4);
  wire [4:0] row_mask = ({4'd0, 1'b1} << shift) - 1'b1;

  // passes: K position-major, V slice-major, 16 positions of one slot
  reg k_on_reg;
  reg [SLOT_W-1:0] k_slot_reg;
  reg [POS_W-1:0] k_pos_reg;
  reg [CHUNK_W-1:0] k_chunk_reg;
  reg v_on_reg;
  reg [SLOT_W-1:0] v_slot_reg;
  reg [POS_W-1:0] v_pos_reg;
  reg [CHUNK_W-1:0] v_chunk_reg;

  wire k_new = !k_on_reg;
  wire v_new = !v_on_reg;
  wire krd_valid = krd_go && (RING_V == 0);
  wire vrd_valid = vrd_go && (RING_V != 0);
  wire [SLOT_W-1:0] krd_slot = k_new ? krd_start_slot : k_slot_reg;
  wire [POS_W-1:0] krd_pos = k_new ? {POS_W{1'b0}} : k_pos_reg;
  wire [CHUNK_W-1:0] krd_chunk = k_new ? {CHUNK_W{1'b0}} : k_chunk_reg;
  wire [SLOT_W-1:0] vrd_slot = v_new ? vrd_start_slot : v_slot_reg;
  wire [POS_W-1:0] vrd_pos = v_new ? {POS_W{1'b0}} : v_pos_reg;
  wire [CHUNK_W-1:0] vrd_chunk = v_new ? {CHUNK_W{1'b0}} : v_chunk_reg;

  wire k_chunk_end = (krd_chunk == chunk_last);
  wire v_pos_end = (vrd_pos == {POS_W{1'b1}});

  always @(posedge clk) begin
    if (!rst_n) begin
      k_on_reg <= 1'b0;
      v_on_reg <= 1'b0;
    end else begin
      if (krd_valid) begin
        k_on_reg    <= !(k_chunk_end && krd_pos == {POS_W{1'b1}});
        k_slot_reg  <= krd_slot;
        k_pos_reg   <= krd_pos + {{(POS_W - 1) {1'b0}}, k_chunk_end};
        k_chunk_reg <= k_chunk_end ? {CHUNK_W{1'b0}} : krd_chunk + 1'b1;
      end
      if (vrd_valid) begin
        v_on_reg    <= !(v_pos_end && vrd_chunk == chunk_last);
        v_slot_reg  <= vrd_slot;
        v_pos_reg   <= vrd_pos + 1'b1;
        v_chunk_reg <= vrd_chunk + {{(CHUNK_W - 1) {1'b0}}, v_pos_end};
      end
    end
  end

  wire [`BMX_DATA_W-1:0] krd_sig;
  wire [`BMX_ATT_EXP_W-1:0] krd_exp;
  wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] krd_class;
  wire [`BMX_DATA_W-1:0] vrd_sig;
  wire [`BMX_ATT_SLICE*`BMX_ATT_EXP_W-1:0] vrd_exp;
  wire [`BMX_ATT_SLICE*`BMX_ATT_CLASS_W-1:0] vrd_class;
  wire kv_idle;

  bmx_att_kv dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_valid    (1'b1),
      .ctx_ctx      (1'b0),
      .ctx_desc     (ctx_desc),
      .flush        (1'b0),
      .rw_valid     (rw_valid),
      .rw_dest      (rw_dest),
      .rw_addr      (rw_addr),
      .rw_data      (rw_data),
      .kv_open_valid(kv_open_valid),
      .kv_open_v    (kv_open_v),
      .kv_open_slot (kv_open_slot),
      .kv_open_ctx  (1'b0),
      .kv_open_mask (kv_open_mask),
      .krd_valid    (krd_valid),
      .krd_slot     (krd_slot),
      .krd_pos      (krd_pos),
      .krd_chunk    (krd_chunk),
      .krd_sig      (krd_sig),
      .krd_exp      (krd_exp),
      .krd_class    (krd_class),
      .vrd_valid    (vrd_valid),
      .vrd_slot     (vrd_slot),
      .vrd_pos      (vrd_pos),
      .vrd_chunk    (vrd_chunk),
      .vrd_sig      (vrd_sig),
      .vrd_exp      (vrd_exp),
      .vrd_class    (vrd_class),
      .kv_idle      (kv_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  // a ring is written after its first open and a slot read after its own, all with the
  // geometry of the one job
  reg [1:0] opened_reg;
  reg [`BMX_ATT_SLOTS-1:0] k_slot_opened_reg;
  reg [`BMX_ATT_SLOTS-1:0] v_slot_opened_reg;
  reg [`BMX_ATT_KV_FMT_W-1:0] fmt_reg;
  reg [`BMX_ATT_D_CODE_W-1:0] d_code_reg;

  always @(posedge clk) begin
    fmt_reg    <= fmt;
    d_code_reg <= d_code;
    if (!rst_n) begin
      opened_reg <= 2'b00;
      k_slot_opened_reg <= {`BMX_ATT_SLOTS{1'b0}};
      v_slot_opened_reg <= {`BMX_ATT_SLOTS{1'b0}};
    end else if (kv_open_valid) begin
      opened_reg[kv_open_v] <= 1'b1;
      if (kv_open_v) begin
        v_slot_opened_reg[kv_open_slot] <= 1'b1;
      end else begin
        k_slot_opened_reg[kv_open_slot] <= 1'b1;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (fmt <= `BMX_ATT_KV_E5M2);
      assume (d_code <= `BMX_ATT_D_256);
      assume (!beat_valid || beat_request < REQUESTS);
      assume (!beat_valid || beat_live ||
              (start_beats != 5'd0 && start_beats <= 5'd16 && (start_beats & row_mask) == 5'd0 &&
               (start_addr[4:0] & row_mask) == 5'd0));
      assume (!beat_valid || opened_reg[beat_v]);
      assume (!krd_valid || (k_slot_opened_reg[krd_slot] && (!wide || !krd_slot[SLOT_W-1])));
      assume (!vrd_valid || (v_slot_opened_reg[vrd_slot] && (!wide || !vrd_slot[SLOT_W-1])));
      assume (!kv_open_valid || !wide || !kv_open_slot[SLOT_W-1]);
    end
    if (rst_n && !init_reg) begin
      assume (fmt == fmt_reg && d_code == d_code_reg);
    end
  end

  // time each pooled beat has waited
  reg [2:0] k_age_reg[0:ENTRIES-1];
  reg [2:0] v_age_reg[0:ENTRIES-1];

  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      k_age_reg[i] <= (rst_n && dut.u_k_ring.entry_valid_reg[i] && k_age_reg[i] != 3'd7) ?
          k_age_reg[i] + 1'b1 : 3'd0;
      v_age_reg[i] <= (rst_n && dut.u_v_ring.entry_valid_reg[i] && v_age_reg[i] != 3'd7) ?
          v_age_reg[i] + 1'b1 : 3'd0;
    end
  end

  // bank accesses of one cycle
  wire [3:0] k_read_bank = dut.u_k_ring.busy;
  wire [3:0] v_read_bank = dut.u_v_ring.busy;
  wire [3:0] k_direct_bank = {4{dut.u_k_ring.direct}} & (4'd1 << dut.u_k_ring.wr_bank);
  wire [3:0] v_direct_bank = {4{dut.u_v_ring.direct}} & (4'd1 << dut.u_v_ring.wr_bank);

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      always @(posedge clk) begin
        if (rst_n && !init_reg) begin
          a_k_commit : assert (!dut.u_k_ring.entry_valid_reg[e] || k_age_reg[e] < COMMIT);
          a_v_commit : assert (!dut.u_v_ring.entry_valid_reg[e] || v_age_reg[e] < COMMIT);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      a_k_pool_room : assert (!dut.u_k_ring.enqueue || !(&dut.u_k_ring.entry_valid_reg));
      a_v_pool_room : assert (!dut.u_v_ring.enqueue || !(&dut.u_v_ring.entry_valid_reg));
      a_k_bank_once :
      assert (((k_read_bank & dut.u_k_ring.commit) | (k_read_bank & k_direct_bank) |
                                  (dut.u_k_ring.commit & k_direct_bank)) == 4'd0);
      a_v_bank_once :
      assert (((v_read_bank & dut.u_v_ring.commit) | (v_read_bank & v_direct_bank) |
                                  (dut.u_v_ring.commit & v_direct_bank)) == 4'd0);
    end
  end

endmodule

`include "bmx_att_defs.vh"

module bmx_att_kv_checker (
    input logic clk,
    input logic rst_n,

    input logic                         ctx_valid,
    input logic                         flush,
    input logic                         rw_valid,
    input logic                         kv_open_valid,
    input logic                         kv_open_v,
    input logic [  `BMX_ATT_SLOT_W-1:0] kv_open_slot,
    input logic                         krd_valid,
    input logic [`BMX_ATT_SLICES_W-1:0] krd_chunk,
    input logic [  `BMX_ATT_SLOT_W-1:0] krd_slot,
    input logic [      `BMX_DATA_W-1:0] krd_sig,
    input logic [ 2*`BMX_ATT_SLICE-1:0] krd_class,
    input logic [   `BMX_ATT_SLICE-1:0] krd_zero,
    input logic [   `BMX_ATT_SLICE-1:0] krd_sign,
    input logic                         vrd_valid,
    input logic [`BMX_ATT_SLICES_W-1:0] vrd_chunk,
    input logic [  `BMX_ATT_SLOT_W-1:0] vrd_slot,
    input logic                         kv_idle,

    // slot state
    input logic [2:0] k_row_shift,
    input logic [2:0] v_row_shift,
    input logic [1:0] k_read_fmt,
    input logic [1:0] v_read_fmt,

    // key ring
    input logic       k_rd_access,
    input logic [1:0] k_rd_bank,
    input logic       k_reuse,
    input logic [3:0] k_commit,
    input logic       k_direct,
    input logic [1:0] k_wr_bank,
    input logic       k_enqueue,
    input logic [7:0] k_entry_valid,
    input logic [7:0] k_hit,

    // value ring
    input logic       v_rd_access,
    input logic [1:0] v_rd_bank,
    input logic       v_reuse,
    input logic [3:0] v_commit,
    input logic       v_direct,
    input logic [1:0] v_wr_bank,
    input logic       v_enqueue,
    input logic [7:0] v_entry_valid,
    input logic [7:0] v_hit,

    // tracking
    input logic                       k_track_s0_valid,
    input logic                       k_track_s1_valid,
    input logic                       k_track_s2_valid,
    input logic [`BMX_ATT_SLOT_W-1:0] k_track_s0_slot,
    input logic [`BMX_ATT_SLOT_W-1:0] k_track_s1_slot,
    input logic [`BMX_ATT_SLOT_W-1:0] k_track_s2_slot,
    input logic                       v_cache_hit,
    input logic                       v_fetch,
    input logic                       k_order_fault,
    input logic                       v_order_fault
);

  localparam int COMMIT = `BMX_ATT_KV_COMMIT;
  localparam logic [1:0] FMT_BF16 = `BMX_ATT_KV_BF16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // no unknown control after reset
  a_known_inputs :
  assert property (!$isunknown({ctx_valid, flush, rw_valid, kv_open_valid, krd_valid, vrd_valid}));
  a_known_idle :
  assert property (!$isunknown(kv_idle));

  // chunks of a row: 16 dimensions each, a row being 2^shift beats of 32 bytes
  function automatic logic [4:0] chunks(input logic [2:0] shift, input logic [1:0] fmt);
    return (fmt == FMT_BF16) ? (5'd1 << shift) : (5'd2 << shift);
  endfunction

  a_krd_chunk :
  assert property (krd_valid |-> {1'b0, krd_chunk} < chunks(k_row_shift, k_read_fmt));
  a_vrd_chunk :
  assert property (vrd_valid |-> {1'b0, vrd_chunk} < chunks(v_row_shift, v_read_fmt));
  a_k_slot_fits :
  assert property (krd_valid && (k_row_shift == 3'd4) |-> !krd_slot[2]);
  a_v_slot_fits :
  assert property (vrd_valid && (v_row_shift == 3'd4) |-> !vrd_slot[2]);

  // no bank sees two accesses in one cycle
  for (genvar b = 0; b < 4; b++) begin : g_bank
    logic [2:0] k_access;
    logic [2:0] v_access;
    assign k_access = {k_rd_access && (k_rd_bank == b), k_commit[b], k_direct && (k_wr_bank == b)};
    assign v_access = {v_rd_access && (v_rd_bank == b), v_commit[b], v_direct && (v_wr_bank == b)};
    a_k_bank_once :
    assert property ($onehot0(k_access));
    a_v_bank_once :
    assert property ($onehot0(v_access));
  end

  // write pools never overflow, and a pending beat is found at most once
  a_k_pool_room :
  assert property (k_enqueue |-> !(&k_entry_valid));
  a_v_pool_room :
  assert property (v_enqueue |-> !(&v_entry_valid));
  a_k_hit_once :
  assert property ($onehot0(k_hit));
  a_v_hit_once :
  assert property ($onehot0(v_hit));
  a_idle :
  assert property (kv_idle |-> (k_entry_valid == 8'd0) && (v_entry_valid == 8'd0));

  // every beat is in its bank within the commit bound of its arrival
  logic [3:0] k_age_reg[8];
  logic [3:0] v_age_reg[8];

  always_ff @(posedge clk) begin
    for (int e = 0; e < 8; e++) begin
      k_age_reg[e] <= k_entry_valid[e] ? k_age_reg[e] + 4'd1 : 4'd0;
      v_age_reg[e] <= v_entry_valid[e] ? v_age_reg[e] + 4'd1 : 4'd0;
    end
  end

  for (genvar e = 0; e < 8; e++) begin : g_entry
    a_k_commit :
    assert property (k_entry_valid[e] |-> k_age_reg[e] < 4'(COMMIT));
    a_v_commit :
    assert property (v_entry_valid[e] |-> v_age_reg[e] < 4'(COMMIT));
    c_k_late :
    cover property (k_entry_valid[e] && (k_age_reg[e] == 4'(COMMIT - 1)));
  end

  // a slot is opened only once its beats have passed the tracking
  a_k_open_quiet :
  assert property (kv_open_valid && !kv_open_v |->
                   !(k_track_s0_valid && (k_track_s0_slot == kv_open_slot)) &&
                   !(k_track_s1_valid && (k_track_s1_slot == kv_open_slot)) &&
                   !(k_track_s2_valid && (k_track_s2_slot == kv_open_slot)));

  // a read never meets an element above its block exponent, which would mean
  // the read came before the tracking of its beat
  a_k_order :
  assert property (!k_order_fault);
  a_v_order :
  assert property (!v_order_fault);

  // key element flags agree with the aligned integers and classes
  logic [`BMX_ATT_KV_RD_LAT-1:0] krd_delay_reg;
  logic krd_data;
  logic krd_tiny;

  always_ff @(posedge clk) begin
    if (!rst_n) krd_delay_reg <= '0;
    else krd_delay_reg <= {krd_delay_reg[`BMX_ATT_KV_RD_LAT-2:0], krd_valid};
  end

  assign krd_data = krd_delay_reg[`BMX_ATT_KV_RD_LAT-1];

  always_comb begin
    krd_tiny = 1'b0;
    for (int i = 0; i < `BMX_ATT_SLICE; i++) begin
      if (!krd_zero[i] && (krd_sig[16*i+:16] == 16'd0) &&
          (krd_class[2*i+:2] == `BMX_ATT_CLASS_FINITE))
        krd_tiny = 1'b1;
    end
  end

  for (genvar i = 0; i < `BMX_ATT_SLICE; i++) begin : g_key_element
    a_krd_zero :
    assert property (krd_data && krd_zero[i] |->
                     (krd_sig[16*i+:16] == 16'd0) && (krd_class[2*i+:2] == `BMX_ATT_CLASS_FINITE));
    a_krd_sign :
    assert property (krd_data && (krd_sig[16*i+:16] != 16'd0) |-> krd_sign[i] == krd_sig[16*i+15]);
    a_krd_inf_sign :
    assert property (krd_data && (krd_class[2*i+:2] == `BMX_ATT_CLASS_PINF) |-> !krd_sign[i]);
    a_krd_ninf_sign :
    assert property (krd_data && (krd_class[2*i+:2] == `BMX_ATT_CLASS_NINF) |-> krd_sign[i]);
  end

  // interesting cases
  c_k_tiny :
  cover property (krd_data && krd_tiny);
  c_k_forward :
  cover property (krd_valid && (k_hit != 8'd0));
  c_v_forward :
  cover property (vrd_valid && (v_hit != 8'd0));
  c_k_reuse :
  cover property (k_reuse);
  c_k_queued :
  cover property (k_enqueue);
  c_v_queued :
  cover property (v_enqueue);
  c_k_pool_three :
  cover property ($countones(k_entry_valid) >= 3);
  c_v_pool_three :
  cover property ($countones(v_entry_valid) >= 3);
  c_v_cache :
  cover property (v_cache_hit && vrd_valid);
  c_v_fetch :
  cover property (v_fetch);

endmodule

bind bmx_att_kv bmx_att_kv_checker u_kv_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctx_valid       (ctx_valid),
    .flush           (flush),
    .rw_valid        (rw_valid),
    .kv_open_valid   (kv_open_valid),
    .kv_open_v       (kv_open_v),
    .kv_open_slot    (kv_open_slot),
    .krd_valid       (krd_valid),
    .krd_chunk       (krd_chunk),
    .krd_slot        (krd_slot),
    .krd_sig         (krd_sig),
    .krd_class       (krd_class),
    .krd_zero        (krd_zero),
    .krd_sign        (krd_sign),
    .vrd_valid       (vrd_valid),
    .vrd_chunk       (vrd_chunk),
    .vrd_slot        (vrd_slot),
    .kv_idle         (kv_idle),
    .k_row_shift     (row_shift_reg[0]),
    .v_row_shift     (row_shift_reg[1]),
    .k_read_fmt      (krd_fmt),
    .v_read_fmt      (vrd_fmt),
    .k_rd_access     (u_k_ring.rd_access),
    .k_rd_bank       (u_k_ring.rd_bank),
    .k_reuse         (u_k_ring.reuse),
    .k_commit        (u_k_ring.commit),
    .k_direct        (u_k_ring.direct),
    .k_wr_bank       (u_k_ring.wr_bank),
    .k_enqueue       (u_k_ring.enqueue),
    .k_entry_valid   (u_k_ring.entry_valid_reg),
    .k_hit           (u_k_ring.hit),
    .v_rd_access     (u_v_ring.rd_access),
    .v_rd_bank       (u_v_ring.rd_bank),
    .v_reuse         (u_v_ring.reuse),
    .v_commit        (u_v_ring.commit),
    .v_direct        (u_v_ring.direct),
    .v_wr_bank       (u_v_ring.wr_bank),
    .v_enqueue       (u_v_ring.enqueue),
    .v_entry_valid   (u_v_ring.entry_valid_reg),
    .v_hit           (u_v_ring.hit),
    .k_track_s0_valid(u_k_track.u_max.s0_valid_reg),
    .k_track_s1_valid(u_k_track.u_max.s1_valid_reg),
    .k_track_s2_valid(u_k_track.u_max.s2_valid_reg),
    .k_track_s0_slot (u_k_track.u_max.s0_tag_reg[6:4]),
    .k_track_s1_slot (u_k_track.u_max.s1_tag_reg[6:4]),
    .k_track_s2_slot (u_k_track.u_max.s2_tag_reg[6:4]),
    .v_cache_hit     (u_v_track.cache_hit),
    .v_fetch         (u_v_track.fetch),
    .k_order_fault   (k_order_fault),
    .v_order_fault   (v_order_fault)
);

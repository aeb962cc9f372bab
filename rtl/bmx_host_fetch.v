`include "bmx_defs.vh"

module bmx_host_fetch #(
    parameter DESC_W = `BMX_DESC_W,
    parameter DESC_BYTES = `BMX_DESC_BYTES,
    parameter RING_LO = 6
) (
    input wire clk,
    input wire rst_n,

    // control
    input wire                         fetch_enable,
    input wire                         seq_error,
    input wire                         hand_enable,
    input wire                         clear,
    input wire [     `BMX_INDEX_W-1:0] clear_index,
    input wire                         ring_reset,
    input wire [`BMX_ADDR_W-1:RING_LO] ring_base,
    input wire [     `BMX_INDEX_W-1:0] ring_mask,
    input wire [     `BMX_INDEX_W-1:0] ring_tail,

    // descriptor reads
    output wire                        dq_valid,
    input  wire                        dq_ready,
    output wire [     `BMX_ADDR_W-1:0] dq_addr,
    output wire [    `BMX_BYTES_W-1:0] dq_bytes,
    output wire [`BMX_DEST_ADDR_W-1:0] dq_dest_addr,

    // read data
    input wire                        rw_valid,
    input wire [     `BMX_DEST_W-1:0] rw_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rw_addr,
    input wire [     `BMX_DATA_W-1:0] rw_data,
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    input wire [     `BMX_RESP_W-1:0] rdone_resp,
    input wire                        rerr_valid,
    input wire [     `BMX_DEST_W-1:0] rerr_dest,

    // validation
    output wire                  check_start,
    output wire [    DESC_W-1:0] check_desc,
    output wire                  check_read_error,
    input  wire                  check_idle,
    input  wire                  check_done,
    input  wire [`BMX_ERR_W-1:0] check_code,

    // hand-over in ring order
    output wire                    job_valid,
    input  wire                    job_ready,
    output wire [      DESC_W-1:0] job_desc,
    output wire [`BMX_INDEX_W-1:0] job_index,
    output wire                    hand_error,
    output wire [  `BMX_ERR_W-1:0] hand_code,
    output wire [ `BMX_RESP_W-1:0] hand_resp,
    output wire [`BMX_INDEX_W-1:0] hand_index,

    output wire reads_pending,
    output wire fetch_idle
);

  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam ADDR_W = `BMX_ADDR_W;
  localparam DATA_W = `BMX_DATA_W;
  localparam INDEX_W = `BMX_INDEX_W;
  localparam DEST_ADDR_W = `BMX_DEST_ADDR_W;
  localparam BEATS = DESC_W / DATA_W;
  localparam BEAT_W = $clog2(BEATS);
  localparam WORD_W = SLOT_W + BEAT_W;
  localparam RING_MID = RING_LO + INDEX_W;
  localparam HIGH_W = ADDR_W - RING_MID;
  localparam [`BMX_BYTES_W-1:0] REQ_BYTES = DESC_BYTES;
  localparam [INDEX_W-1:0] INDEX_ONE = {{(INDEX_W - 1) {1'b0}}, 1'b1};
  localparam [SLOT_W-1:0] SLOT_ONE = {{(SLOT_W - 1) {1'b0}}, 1'b1};

  // slot state encoding
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WAIT = 2'd1;
  localparam [1:0] SLOT_LOADED = 2'd2;
  localparam [1:0] SLOT_CHECKED = 2'd3;

  reg [1:0] slot_state_reg[0:SLOTS-1];
  reg [1:0] slot_resp_reg[0:SLOTS-1];
  reg [7:0] slot_code_reg[0:SLOTS-1];
  reg [INDEX_W-1:0] slot_index_reg[0:SLOTS-1];
  reg [DATA_W-1:0] slot_word_reg[0:SLOTS*BEATS-1];

  reg [SLOT_W-1:0] alloc_ptr_reg;
  reg [SLOT_W-1:0] check_ptr_reg;
  reg [SLOT_W-1:0] hand_ptr_reg;
  reg [INDEX_W-1:0] fetch_ptr_reg;
  reg error_hold_reg;
  reg seq_error_reg;
  reg dq_valid_reg;
  reg [ADDR_W-1:0] dq_addr_reg;
  reg [SLOT_W-1:0] dq_slot_reg;
  reg [HIGH_W-1:0] base_high_inc_reg;

  // request issue
  // slots are taken and handed over in ring order, so the slot at the allocation
  // pointer is free exactly when fewer than four descriptors are held
  wire slot_free = (slot_state_reg[alloc_ptr_reg] == SLOT_FREE);
  wire ring_pending = (fetch_ptr_reg != ring_tail);
  wire dq_open = !dq_valid_reg || dq_ready;
  wire issue = fetch_enable && !error_hold_reg && !seq_error_reg && !ring_reset && !clear &&
               slot_free && ring_pending && dq_open;

  // descriptor address, carry-select on the upper base bits
  wire [INDEX_W:0] addr_low = {1'b0, ring_base[RING_MID-1:RING_LO]} + {1'b0, fetch_ptr_reg};
  wire [HIGH_W-1:0] addr_high = addr_low[INDEX_W] ? base_high_inc_reg : ring_base[ADDR_W-1:RING_MID];
  wire [ADDR_W-1:0] issue_addr = {addr_high, addr_low[INDEX_W-1:0], {RING_LO{1'b0}}};

  // read data and completion, word {slot, beat} of the slot store
  wire rw_hit = rw_valid && (rw_dest == `BMX_DEST_DESC) &&
                (rw_addr[DEST_ADDR_W-1:WORD_W] == {(DEST_ADDR_W - WORD_W) {1'b0}});
  wire [WORD_W-1:0] rw_word = rw_addr[WORD_W-1:0];
  wire rdone_hit = rdone_valid && (rdone_dest == `BMX_DEST_DESC) &&
                   (rdone_addr[DEST_ADDR_W-1:WORD_W] == {(DEST_ADDR_W - WORD_W) {1'b0}}) &&
                   (rdone_addr[BEAT_W-1:0] == {BEAT_W{1'b0}});
  wire [SLOT_W-1:0] rdone_slot = rdone_addr[WORD_W-1:BEAT_W];
  wire rerr_hit = rerr_valid && (rerr_dest == `BMX_DEST_DESC);

  // descriptors at the check and hand-over pointers
  wire [DESC_W-1:0] check_words;
  wire [DESC_W-1:0] hand_words;

  genvar b;
  generate
    for (b = 0; b < BEATS; b = b + 1) begin : g_beat
      localparam [BEAT_W-1:0] BEAT = b;
      assign check_words[b*DATA_W+:DATA_W] = slot_word_reg[{check_ptr_reg, BEAT}];
      assign hand_words[b*DATA_W+:DATA_W]  = slot_word_reg[{hand_ptr_reg, BEAT}];
    end
  endgenerate

  // validation in ring order
  // the check starts from the stored words a cycle after the read completes, so that no read
  // data port reaches the extent multipliers. clear is left out because it empties the check
  // pipeline in that cycle anyway
  assign check_start = check_idle && (slot_state_reg[check_ptr_reg] == SLOT_LOADED);
  assign check_desc = check_words;
  assign check_read_error = slot_resp_reg[check_ptr_reg][1];

  // hand-over
  wire hand_checked = (slot_state_reg[hand_ptr_reg] == SLOT_CHECKED);
  wire hand_good = (slot_code_reg[hand_ptr_reg] == `BMX_ERR_NONE);
  wire [1:0] hand_slot_resp = slot_resp_reg[hand_ptr_reg];
  wire hand_fire = job_valid && job_ready;

  // a descriptor that passes its check at the head of the ring is offered in the same cycle
  wire hand_bypass = check_done && (check_ptr_reg == hand_ptr_reg) && (check_code == `BMX_ERR_NONE);

  assign job_valid  = hand_enable && ((hand_checked && hand_good) || hand_bypass);
  assign job_desc   = hand_words;
  assign job_index  = slot_index_reg[hand_ptr_reg];
  assign hand_error = hand_checked && !hand_good;
  assign hand_code  = slot_code_reg[hand_ptr_reg];
  assign hand_resp  = hand_slot_resp[1] ? hand_slot_resp : `BMX_RESP_OKAY;
  assign hand_index = slot_index_reg[hand_ptr_reg];

  // occupancy
  reg any_wait;
  reg any_held;
  always @(*) begin : any_wait_logic
    integer s;
    any_wait = 1'b0;
    any_held = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      any_wait = any_wait || (slot_state_reg[s] == SLOT_WAIT);
      any_held = any_held || (slot_state_reg[s] != SLOT_FREE);
    end
  end

  assign reads_pending = dq_valid_reg || any_wait;
  assign fetch_idle = !dq_valid_reg && !any_held;

  assign dq_valid = dq_valid_reg;
  assign dq_addr = dq_addr_reg;
  assign dq_bytes = REQ_BYTES;
  assign dq_dest_addr = {{(DEST_ADDR_W - WORD_W) {1'b0}}, dq_slot_reg, {BEAT_W{1'b0}}};

  // slot states
  always @(posedge clk) begin : slot_state_update
    integer i;
    if (!rst_n || clear) begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        slot_state_reg[i] <= SLOT_FREE;
      end
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (issue && (alloc_ptr_reg == i[SLOT_W-1:0])) begin
          slot_state_reg[i] <= SLOT_WAIT;
        end
        if (rdone_hit && (rdone_slot == i[SLOT_W-1:0]) && (slot_state_reg[i] == SLOT_WAIT)) begin
          slot_state_reg[i] <= SLOT_LOADED;
        end
        if (check_done && (check_ptr_reg == i[SLOT_W-1:0])) begin
          slot_state_reg[i] <= SLOT_CHECKED;
        end
        if (hand_fire && (hand_ptr_reg == i[SLOT_W-1:0])) begin
          slot_state_reg[i] <= SLOT_FREE;
        end
      end
    end
  end

  // slot contents
  always @(posedge clk) begin
    if (issue) begin
      slot_index_reg[alloc_ptr_reg] <= fetch_ptr_reg;
    end
    if (rw_hit) begin
      slot_word_reg[rw_word] <= rw_data;
    end
    if (rdone_hit) begin
      slot_resp_reg[rdone_slot] <= rdone_resp;
    end
    if (check_done) begin
      slot_code_reg[check_ptr_reg] <= check_code;
    end
  end

  // pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg  <= {SLOT_W{1'b0}};
      check_ptr_reg  <= {SLOT_W{1'b0}};
      hand_ptr_reg   <= {SLOT_W{1'b0}};
      fetch_ptr_reg  <= {INDEX_W{1'b0}};
      error_hold_reg <= 1'b0;
    end else if (clear) begin
      alloc_ptr_reg  <= {SLOT_W{1'b0}};
      check_ptr_reg  <= {SLOT_W{1'b0}};
      hand_ptr_reg   <= {SLOT_W{1'b0}};
      fetch_ptr_reg  <= clear_index;
      error_hold_reg <= 1'b0;
    end else begin
      if (issue) begin
        alloc_ptr_reg <= alloc_ptr_reg + SLOT_ONE;
      end
      if (ring_reset) begin
        fetch_ptr_reg <= {INDEX_W{1'b0}};
      end else if (issue) begin
        fetch_ptr_reg <= (fetch_ptr_reg + INDEX_ONE) & ring_mask;
      end
      if (check_done) begin
        check_ptr_reg <= check_ptr_reg + SLOT_ONE;
      end
      // a failed read or check stops fetching, since every later descriptor is discarded
      if (rerr_hit || (check_done && (check_code != `BMX_ERR_NONE))) begin
        error_hold_reg <= 1'b1;
      end
      if (hand_fire) begin
        hand_ptr_reg <= hand_ptr_reg + SLOT_ONE;
      end
    end
  end

  // the sequencer discards every job it is offered while it handles an error, which frees
  // slots, so its error state stops fetching until the halt. registered to keep the port
  // off the issue path
  always @(posedge clk) begin
    if (!rst_n) begin
      seq_error_reg <= 1'b0;
    end else begin
      seq_error_reg <= seq_error;
    end
  end

  // request register
  always @(posedge clk) begin
    if (!rst_n) begin
      dq_valid_reg <= 1'b0;
    end else if (issue) begin
      dq_valid_reg <= 1'b1;
    end else if (dq_ready) begin
      dq_valid_reg <= 1'b0;
    end
  end

  // the incremented base lags a base write by one cycle, which is safe because that write
  // also clears the tail and no request can be issued from the stale value
  always @(posedge clk) begin
    base_high_inc_reg <= ring_base[ADDR_W-1:RING_MID] + {{(HIGH_W - 1) {1'b0}}, 1'b1};
    if (issue) begin
      dq_addr_reg <= issue_addr;
      dq_slot_reg <= alloc_ptr_reg;
    end
  end

endmodule

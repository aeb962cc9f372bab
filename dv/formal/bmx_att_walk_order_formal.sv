`include "bmx_att_defs.vh"

module bmx_att_walk_order_formal (
    input wire clk,
    input wire rst_n,

    // two jobs in tag order, the first tag and context chosen freely
    input wire [    `BMX_JOB_W-1:0] first_tag,
    input wire [`BMX_ATT_CTX_W-1:0] first_ctx,
    input wire                      ctx_valid,
    input wire [            1023:0] ctx_desc,
    input wire                      walk_valid,
    input wire                      complete,

    input wire [`BMX_JOBS-1:0] write_open,
    input wire                 rq_ready,
    input wire                 kblk_ready,
    input wire                 vblk_ready,
    input wire                 kfree_valid,
    input wire                 vfree_valid,
    input wire                 apd_ready,
    input wire                 apbuf_free_valid,
    input wire                 append_done_valid,
    input wire                 append_done_second
);

  localparam JOB_W = `BMX_JOB_W;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam POS_W = `BMX_ATT_POS_W;

  // jobs given, taken and completed, counted from the first
  reg  [        1:0] given_reg;
  reg  [        1:0] taken_reg;
  reg                done_reg;
  wire [  JOB_W-1:0] given_tag = first_tag + {{(JOB_W - 1) {1'b0}}, given_reg[0]};
  wire [  CTX_W-1:0] given_ctx = first_ctx ^ given_reg[0];
  wire [  CTX_W-1:0] walk_ctx = first_ctx ^ taken_reg[0];
  wire [  JOB_W-1:0] append_done_job = first_tag + {{(JOB_W - 1) {1'b0}}, append_done_second};

  wire               walk_ready;
  wire               rq_valid;
  wire [  JOB_W-1:0] rq_job;
  wire [`BMX_DEST_W-1:0] rq_dest;
  wire               kv_open_valid;
  wire               kv_open_v;
  wire [`BMX_ATT_BLOCK-1:0] kv_open_mask;
  wire               kblk_valid;
  wire               vblk_valid;
  wire               apd_valid;
  wire               perr_valid;
  wire               walk_idle;

  bmx_att_walk dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_valid        (ctx_valid),
      .ctx_ctx          (given_ctx),
      .ctx_job          (given_tag),
      .ctx_desc         (ctx_desc),
      .poison           ({`BMX_JOBS{1'b0}}),
      .flush            (1'b0),
      .write_open       (write_open),
      .walk_valid       (walk_valid),
      .walk_ready       (walk_ready),
      .walk_ctx         (walk_ctx),
      .rq_valid         (rq_valid),
      .rq_ready         (rq_ready),
      .rq_addr          (),
      .rq_bytes         (),
      .rq_job           (rq_job),
      .rq_dest          (rq_dest),
      .rq_dest_addr     (),
      .rw_valid         (1'b0),
      .rw_dest          ({`BMX_DEST_W{1'b0}}),
      .rw_addr          ({`BMX_DEST_ADDR_W{1'b0}}),
      .rw_data          ({`BMX_DATA_W{1'b0}}),
      .rdone_valid      (1'b0),
      .rdone_dest       ({`BMX_DEST_W{1'b0}}),
      .rdone_addr       ({`BMX_DEST_ADDR_W{1'b0}}),
      .rdone_job        ({JOB_W{1'b0}}),
      .rdone_resp       ({`BMX_RESP_W{1'b0}}),
      .kv_open_valid    (kv_open_valid),
      .kv_open_v        (kv_open_v),
      .kv_open_slot     (),
      .kv_open_ctx      (),
      .kv_open_mask     (kv_open_mask),
      .kblk_valid       (kblk_valid),
      .kblk_ready       (kblk_ready),
      .kblk_ctx         (),
      .kblk_slot        (),
      .kblk_pos0        (),
      .kblk_last        (),
      .vblk_valid       (vblk_valid),
      .vblk_ready       (vblk_ready),
      .vblk_ctx         (),
      .vblk_slot        (),
      .vblk_pos0        (),
      .vblk_last        (),
      .kfree_valid      (kfree_valid),
      .vfree_valid      (vfree_valid),
      .qload_valid      (),
      .qload_ctx        (),
      .apd_valid        (apd_valid),
      .apd_ready        (apd_ready),
      .apd_addr         (),
      .apbuf_free_valid (apbuf_free_valid),
      .append_done_valid(append_done_valid),
      .append_done_job  (append_done_job),
      .perr_valid       (perr_valid),
      .perr_job         (),
      .walk_idle        (walk_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  wire walk_take = walk_valid && walk_ready;
  wire rq_fire = rq_valid && rq_ready;
  wire rq_kv = (rq_dest == `BMX_ATT_DEST_K) || (rq_dest == `BMX_ATT_DEST_V);
  wire rq_second = (rq_job != first_tag);
  wire current = taken_reg[1];

  // descriptor fields of each job
  reg [1:0] append_reg;
  reg [1:0] fence_reg;
  reg [1:0] owed_reg;
  reg [1:0] read_reg;
  reg [POS_W-1:0] s_reg[0:1];
  reg [POS_W-1:0] append_first_reg[0:1];

  wire desc_append = ctx_desc[`BMX_ATT_CTL_APPEND];
  wire [POS_W-1:0] desc_lseq = ctx_desc[`BMX_ATT_DESC_LSEQ];
  wire [POS_W-1:0] desc_s = ctx_desc[`BMX_ATT_DESC_S];
  wire [POS_W-1:0] desc_l = ctx_desc[`BMX_ATT_DESC_L];
  wire [4:0] desc_t = ctx_desc[`BMX_ATT_DESC_T];

  always @(posedge clk) begin
    if (!rst_n) begin
      given_reg <= 2'd0;
      taken_reg <= 2'd0;
      done_reg  <= 1'b0;
      owed_reg  <= 2'b00;
      read_reg  <= 2'b00;
    end else begin
      if (ctx_valid) begin
        given_reg                      <= given_reg + 1'b1;
        append_reg[given_reg[0]]       <= desc_append;
        fence_reg[given_reg[0]]        <= ctx_desc[`BMX_ATT_CTL_FENCE];
        s_reg[given_reg[0]]            <= desc_s;
        append_first_reg[given_reg[0]] <= desc_lseq - {15'd0, desc_t};
      end
      if (append_done_valid) begin
        owed_reg[append_done_second] <= 1'b0;
      end
      if (ctx_valid && desc_append) begin
        owed_reg[given_reg[0]] <= 1'b1;
      end
      if (walk_take) begin
        taken_reg <= taken_reg + 1'b1;
      end
      if (complete) begin
        done_reg <= 1'b1;
      end
      if (rq_fire) begin
        read_reg[rq_second] <= 1'b1;
      end
    end
  end

  // blocks opened by the job under the walker, per ring
  reg [2:0] opened_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n || walk_take) begin
      opened_reg[0] <= 3'd0;
      opened_reg[1] <= 3'd0;
    end else if (kv_open_valid) begin
      opened_reg[kv_open_v] <= opened_reg[kv_open_v] + 1'b1;
    end
  end

  reg [4:0] mask_rows;
  integer i;

  always @(*) begin
    mask_rows = 5'd0;
    for (i = 0; i < 16; i = i + 1) begin
      mask_rows = mask_rows + {4'd0, kv_open_mask[i]};
    end
  end

  // blocks taken and not yet freed
  reg [3:0] owned_reg[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg[0] <= 4'd0;
      owned_reg[1] <= 4'd0;
    end else begin
      owned_reg[0] <= owned_reg[0] + {3'd0, kblk_valid && kblk_ready} - {3'd0, kfree_valid};
      owned_reg[1] <= owned_reg[1] + {3'd0, vblk_valid && vblk_ready} - {3'd0, vfree_valid};
    end
  end

  // descriptors the host has checked, at small sizes, with positions counted from 0 or, in the
  // own task when the top bit of Lseq is set, from 2^20 - 48 so that a slice can end at the top
  // of the position space. The unbounded proof keeps positions from 0, because pdr did not
  // converge with the top of the space in scope.
  localparam [POS_W-1:0] TOP_BASE = 20'hFFFD0;

`ifdef ORDER_OWN
  wire [POS_W-1:0] desc_base = desc_lseq[POS_W-1] ? TOP_BASE : {POS_W{1'b0}};
`else
  wire [POS_W-1:0] desc_base = {POS_W{1'b0}};
`endif
  wire [POS_W-1:0] desc_s_rel = desc_s - desc_base;
  wire [POS_W-1:0] desc_lseq_rel = desc_lseq - desc_base;
  wire [  POS_W:0] desc_end = {1'b0, desc_s} + {1'b0, desc_l};

  always @(*) begin
    if (ctx_valid) begin
      assume (ctx_desc[1:0] != 2'd3 && ctx_desc[`BMX_ATT_DESC_D] != 2'd3);
      assume (ctx_desc[`BMX_ATT_DESC_P] <= 3'd1);
      assume (ctx_desc[`BMX_ATT_DESC_G] != 5'd0 && ctx_desc[`BMX_ATT_DESC_G] <= 5'd2);
      assume (desc_t != 5'd0 && desc_t <= 5'd2);
      assume (desc_s[3:0] == 4'd0 && desc_s_rel <= 20'd32);
      assume (desc_l != 20'd0 && desc_l <= 20'd32);
      assume (desc_lseq_rel <= 20'd96 && desc_end <= {1'b0, desc_lseq});
      assume (desc_lseq >= {15'd0, desc_t});
    end
  end

  // first tag and context held
  reg [JOB_W-1:0] first_tag_reg;
  reg [CTX_W-1:0] first_ctx_reg;

  always @(posedge clk) begin
    first_tag_reg <= first_tag;
    first_ctx_reg <= first_ctx;
  end

  always @(*) begin
    if (!init_reg) begin
      assume (first_tag == first_tag_reg && first_ctx == first_ctx_reg);
    end
  end

  // the sequencer: contexts before their jobs, jobs in order, a fenced job only once every
  // earlier job has completed, and a completion only once the walker has left the job with
  // its reads issued and its appends answered
  always @(*) begin
    if (rst_n && !init_reg) begin
      assume (!ctx_valid || given_reg < 2'd2);
      assume (!walk_valid || taken_reg < given_reg);
      assume (!walk_valid || !taken_reg[0] || !fence_reg[1] || done_reg);
      assume (!complete || (!done_reg && taken_reg != 2'd0 && walk_ready));
      assume (!complete || !(rq_valid && !rq_second) && !owed_reg[0]);
      assume (!append_done_valid || (owed_reg[append_done_second] && read_reg[append_done_second]));
      assume (!kfree_valid || owned_reg[0] != 4'd0);
      assume (!vfree_valid || owned_reg[1] != 4'd0);
    end
  end

  // appended positions of the job under the walker that the opened block holds
  wire [POS_W:0] block_first = {1'b0, s_reg[current]} +
      {{(POS_W - 6) {1'b0}}, opened_reg[kv_open_v], 4'd0};
  wire [POS_W:0] block_end = block_first + {{(POS_W - 4) {1'b0}}, mask_rows};
  wire holds_appended = append_reg[current] && (block_end > {1'b0, append_first_reg[current]});

  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
`ifdef ORDER_EARLIER
      // K and V reads of the second job wait for every append write of the first
      a_kv_after_earlier_appends : assert (!(rq_fire && rq_kv && rq_second) || !owed_reg[0]);
`elsif ORDER_OWN
      // a block that holds an appended position waits for every append write of its job
      a_kv_after_own_append : assert (!(kv_open_valid && holds_appended) || !owed_reg[current]);
`else
      // reads of a job only after its take, and only of the two jobs given
      a_rq_taken : assert (!rq_fire || taken_reg > {1'b0, rq_second});
      a_rq_tag : assert (!rq_valid || rq_job == first_tag || rq_job == first_tag + 1'b1);
      // a fenced job reads only once every earlier job has completed
      a_fence : assert (!(rq_fire && rq_second && fence_reg[1]) || done_reg);
`endif
    end
  end

endmodule

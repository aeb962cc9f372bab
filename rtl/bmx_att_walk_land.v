`include "bmx_att_defs.vh"

module bmx_att_walk_land (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // contexts
    input wire [`BMX_JOBS-1:0] poison,
    input wire [`BMX_ATT_CTXS*(`BMX_ATT_ROW_W+1)-1:0] ctx_rows,
    input wire [`BMX_ATT_CTXS*`BMX_JOB_W-1:0] ctx_tags,

    // issued reads and their completions
    input wire                        rq_fire,
    input wire [      `BMX_JOB_W-1:0] rq_job,
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    // a ring or Q buffer address fits in the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [      `BMX_JOB_W-1:0] rdone_job,

    // ring completions
    output wire                        done_valid,
    output wire                        done_v,
    output wire [`BMX_ATT_RING_AW-1:0] done_addr,

    // Q rows loaded
    output wire                      qload_valid,
    output wire [`BMX_ATT_CTX_W-1:0] qload_ctx,

    output wire idle
);

  localparam JOB_W = `BMX_JOB_W;
  localparam JOBS = `BMX_JOBS;
  localparam CTX_W = `BMX_ATT_CTX_W;
  localparam CTXS = `BMX_ATT_CTXS;
  localparam DEST_W = `BMX_DEST_W;
  localparam BLOCK_W = `BMX_ATT_BLOCK_W;
  localparam ROW_W = `BMX_ATT_ROW_W;
  localparam RING_AW = `BMX_ATT_RING_AW;
  localparam COMMIT = `BMX_ATT_KV_COMMIT;
  localparam OUT_W = 9;
  localparam [DEST_W-1:0] DEST_FIRST = `BMX_ATT_DEST_TABLE;
  localparam [DEST_W-1:0] DEST_LAST = `BMX_ATT_DEST_APPEND;

  // reads outstanding per tag
  reg [OUT_W-1:0] out_count_reg[0:JOBS-1];
  wire rdone_mine = rdone_valid && (rdone_dest >= DEST_FIRST) && (rdone_dest <= DEST_LAST);
  reg [JOBS-1:0] tag_quiet;

  genvar t;
  generate
    for (t = 0; t < JOBS; t = t + 1) begin : g_tag
      wire issue = rq_fire && (rq_job == t);
      wire retire = rdone_mine && (rdone_job == t);

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          out_count_reg[t] <= {OUT_W{1'b0}};
        end else begin
          out_count_reg[t] <= out_count_reg[t] + {{(OUT_W - 1) {1'b0}}, issue} -
              {{(OUT_W - 1) {1'b0}}, retire};
        end
      end

      always @(*) begin
        tag_quiet[t] = poison[t] || (out_count_reg[t] == {OUT_W{1'b0}});
      end
    end
  endgenerate

  // completions of ring and Q reads wait out the commit time before they count
  reg [ COMMIT-1:0] late_valid_reg;
  reg [ DEST_W-1:0] late_dest_reg  [0:COMMIT-1];
  reg [RING_AW-1:0] late_addr_reg  [0:COMMIT-1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      late_valid_reg <= {COMMIT{1'b0}};
    end else begin
      late_valid_reg <= {late_valid_reg[COMMIT-2:0], rdone_mine};
    end
  end

  always @(posedge clk) begin : late_shift
    integer stage;
    late_dest_reg[0] <= rdone_dest;
    late_addr_reg[0] <= rdone_addr[RING_AW-1:0];
    for (stage = 1; stage < COMMIT; stage = stage + 1) begin
      late_dest_reg[stage] <= late_dest_reg[stage-1];
      late_addr_reg[stage] <= late_addr_reg[stage-1];
    end
  end

  wire late_valid = late_valid_reg[COMMIT-1];
  wire [DEST_W-1:0] late_dest = late_dest_reg[COMMIT-1];
  wire [RING_AW-1:0] late_addr = late_addr_reg[COMMIT-1];

  assign done_valid = late_valid &&
      ((late_dest == `BMX_ATT_DEST_K) || (late_dest == `BMX_ATT_DEST_V));
  assign done_v = (late_dest == `BMX_ATT_DEST_V);
  assign done_addr = late_addr;

  // Q rows per context, announced once all have landed, unless the job is poisoned
  reg [ROW_W:0] q_count_reg[0:CTXS-1];
  reg qload_valid_reg;
  reg [CTX_W-1:0] qload_ctx_reg;

  wire q_landed = late_valid && (late_dest == `BMX_ATT_DEST_Q);
  wire [CTX_W-1:0] q_landed_ctx = late_addr[ROW_W+BLOCK_W+:CTX_W];
  wire [ROW_W:0] q_count_next = q_count_reg[q_landed_ctx] + 1'b1;
  wire q_all = (q_count_next == ctx_rows[q_landed_ctx*(ROW_W+1)+:ROW_W+1]);

  always @(posedge clk) begin : q_count_update
    integer c;
    if (!rst_n || flush) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        q_count_reg[c] <= {(ROW_W + 1) {1'b0}};
      end
      qload_valid_reg <= 1'b0;
    end else begin
      qload_valid_reg <= q_landed && q_all && !poison[ctx_tags[q_landed_ctx*JOB_W+:JOB_W]];
      if (q_landed) begin
        q_count_reg[q_landed_ctx] <= q_all ? {(ROW_W + 1) {1'b0}} : q_count_next;
      end
    end
  end

  always @(posedge clk) begin
    if (q_landed) begin
      qload_ctx_reg <= q_landed_ctx;
    end
  end

  assign qload_valid = qload_valid_reg;
  assign qload_ctx = qload_ctx_reg;
  assign idle = (&tag_quiet) && !(|late_valid_reg) && !qload_valid_reg;

endmodule

`include "bmx_defs.vh"

module bmx_seq_formal (
    input wire clk,
    input wire rst_n,

    input wire                    job_valid,
    input wire [ `BMX_DESC_W-1:0] job_desc,
    input wire [`BMX_INDEX_W-1:0] job_index,
    input wire                    done_ready,
    input wire                    rec_ok,
    input wire                    job_abort,

    input wire                        ld_ready,
    input wire                        ld_issued,
    input wire                        ld_issued_half,
    input wire [                 1:0] ld_issued_kind,
    input wire [                10:0] ld_issued_count,
    input wire                        rdone_valid,
    input wire [     `BMX_DEST_W-1:0] rdone_dest,
    input wire [`BMX_DEST_ADDR_W-1:0] rdone_addr,
    input wire [      `BMX_JOB_W-1:0] rdone_job,
    input wire                        rerr_valid,
    input wire [     `BMX_DEST_W-1:0] rerr_dest,
    input wire [      `BMX_JOB_W-1:0] rerr_job,
    input wire [                 1:0] rerr_resp,

    input wire cmp_ready,
    input wire half_free,
    input wire half_free_id,
    input wire dr_ready,
    input wire dr_done,

    input wire                  st_ready,
    input wire                  st_done,
    input wire [`BMX_JOB_W-1:0] st_done_job,
    input wire [ `BMX_JOBS-1:0] wr_pending,
    input wire                  wdone_valid,
    input wire [`BMX_JOB_W-1:0] wdone_job,
    input wire [           1:0] wdone_resp,

    input wire agen_idle,
    input wire axi_idle,
    input wire spad_idle,
    input wire racc_idle,
    input wire epi_idle
);

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam SLOTS = `BMX_SLOTS;

  wire                       job_ready;
  wire                       done_valid;
  wire [                7:0] done_code;
  wire [                1:0] done_resp;
  wire                       seq_idle;
  wire                       seq_error;
  wire                       ctx_valid;
  wire [          JOB_W-1:0] ctx_job;
  wire [    `BMX_DESC_W-1:0] ctx_desc;
  wire [           JOBS-1:0] poison;
  wire                       flush;
  wire                       ld_valid;
  wire [          JOB_W-1:0] ld_job;
  wire [                1:0] ld_kind;
  wire                       ld_half;
  wire [`BMX_TILE_IDX_W-1:0] ld_tm0;
  wire [`BMX_TILE_IDX_W-1:0] ld_tn0;
  wire [                4:0] ld_bm;
  wire [                4:0] ld_bn;
  wire [     `BMX_DIM_W-1:0] ld_k0;
  wire [                8:0] ld_kv;
  wire [                4:0] ld_pitch;
  wire [   `BMX_BANK_AW-1:0] ld_base;
  wire                       cmp_valid;
  wire [          JOB_W-1:0] cmp_job;
  wire                       cmp_half;
  wire [                3:0] cmp_ti;
  wire [                3:0] cmp_tj;
  wire [                3:0] cmp_groups;
  wire [                5:0] cmp_kv_last;
  wire [                5:0] cmp_mv;
  wire [                5:0] cmp_nv;
  wire [    `BMX_SLOT_W-1:0] cmp_slot;
  wire                       cmp_first;
  wire                       cmp_last;
  wire                       cmp_release;
  wire [                4:0] cmp_a_pitch;
  wire [                4:0] cmp_b_pitch;
  wire [   `BMX_BANK_AW-1:0] cmp_b_base;
  wire                       dr_valid;
  wire [          JOB_W-1:0] dr_job;
  wire [    `BMX_SLOT_W-1:0] dr_slot0;
  wire [                4:0] dr_bn;
  wire [                5:0] dr_mv;
  wire                       st_valid;
  wire [          JOB_W-1:0] st_job;
  wire [`BMX_TILE_IDX_W-1:0] st_tm;
  wire [`BMX_TILE_IDX_W-1:0] st_tn0;
  wire [                4:0] st_bn;
  wire                       st_first;

  bmx_seq dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job_desc       (job_desc),
      .job_index      (job_index),
      .done_valid     (done_valid),
      .done_ready     (done_ready),
      .done_code      (done_code),
      .done_resp      (done_resp),
      .rec_ok         (rec_ok),
      .job_abort      (job_abort),
      .seq_idle       (seq_idle),
      .seq_error      (seq_error),
      .ctx_valid      (ctx_valid),
      .ctx_job        (ctx_job),
      .ctx_desc       (ctx_desc),
      .poison         (poison),
      .flush          (flush),
      .ld_valid       (ld_valid),
      .ld_ready       (ld_ready),
      .ld_job         (ld_job),
      .ld_kind        (ld_kind),
      .ld_half        (ld_half),
      .ld_tm0         (ld_tm0),
      .ld_tn0         (ld_tn0),
      .ld_bm          (ld_bm),
      .ld_bn          (ld_bn),
      .ld_k0          (ld_k0),
      .ld_kv          (ld_kv),
      .ld_pitch       (ld_pitch),
      .ld_base        (ld_base),
      .ld_issued      (ld_issued),
      .ld_issued_half (ld_issued_half),
      .ld_issued_kind (ld_issued_kind),
      .ld_issued_count(ld_issued_count),
      .rdone_valid    (rdone_valid),
      .rdone_dest     (rdone_dest),
      .rdone_addr     (rdone_addr),
      .rerr_valid     (rerr_valid),
      .rerr_dest      (rerr_dest),
      .rerr_job       (rerr_job),
      .rerr_resp      (rerr_resp),
      .cmp_valid      (cmp_valid),
      .cmp_ready      (cmp_ready),
      .cmp_job        (cmp_job),
      .cmp_half       (cmp_half),
      .cmp_ti         (cmp_ti),
      .cmp_tj         (cmp_tj),
      .cmp_groups     (cmp_groups),
      .cmp_kv_last    (cmp_kv_last),
      .cmp_mv         (cmp_mv),
      .cmp_nv         (cmp_nv),
      .cmp_slot       (cmp_slot),
      .cmp_first      (cmp_first),
      .cmp_last       (cmp_last),
      .cmp_release    (cmp_release),
      .cmp_a_pitch    (cmp_a_pitch),
      .cmp_b_pitch    (cmp_b_pitch),
      .cmp_b_base     (cmp_b_base),
      .half_free      (half_free),
      .half_free_id   (half_free_id),
      .dr_valid       (dr_valid),
      .dr_ready       (dr_ready),
      .dr_job         (dr_job),
      .dr_slot0       (dr_slot0),
      .dr_bn          (dr_bn),
      .dr_mv          (dr_mv),
      .dr_done        (dr_done),
      .st_valid       (st_valid),
      .st_ready       (st_ready),
      .st_job         (st_job),
      .st_tm          (st_tm),
      .st_tn0         (st_tn0),
      .st_bn          (st_bn),
      .st_first       (st_first),
      .st_done        (st_done),
      .st_done_job    (st_done_job),
      .wr_pending     (wr_pending),
      .wdone_valid    (wdone_valid),
      .wdone_job      (wdone_job),
      .wdone_resp     (wdone_resp),
      .agen_idle      (agen_idle),
      .axi_idle       (axi_idle),
      .spad_idle      (spad_idle),
      .racc_idle      (racc_idle),
      .epi_idle       (epi_idle)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  wire job_fire = job_valid && job_ready;
  wire ld_fire = ld_valid && ld_ready;
  wire cmp_fire = cmp_valid && cmp_ready;
  wire dr_fire = dr_valid && dr_ready;
  wire st_fire = st_valid && st_ready;
  wire done_fire = done_valid && done_ready;
  wire done_good = done_fire && (done_code == `BMX_ERR_NONE);
  wire done_error = done_fire && (done_code != `BMX_ERR_NONE);

  // jobs inside, in ring order by tag
  reg [1:0] inside_reg;
  reg [JOB_W-1:0] oldest_reg;
  reg [JOB_W-1:0] newest_reg;
  reg [JOBS-1:0] live_reg;
  reg [JOBS-1:0] fence_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      inside_reg <= 2'd0;
      oldest_reg <= {JOB_W{1'b0}};
      newest_reg <= {JOB_W{1'b0}};
      live_reg   <= {JOBS{1'b0}};
    end else begin
      inside_reg <= inside_reg + {1'b0, ctx_valid} - {1'b0, done_good};
      if (ctx_valid) begin
        live_reg[ctx_job]  <= 1'b1;
        fence_reg[ctx_job] <= ctx_desc[`BMX_CTL_FENCE];
        newest_reg         <= ctx_job + 1'b1;
      end
      if (done_good) begin
        live_reg[oldest_reg] <= 1'b0;
        oldest_reg           <= oldest_reg + 1'b1;
      end
    end
  end

  // descriptors: two jobs inside at most, checked by the host, small shapes
  wire [15:0] desc_m = job_desc[`BMX_DESC_M];
  wire [15:0] desc_n = job_desc[`BMX_DESC_N];
  wire [15:0] desc_k = job_desc[`BMX_DESC_K];
  wire [ 2:0] desc_in = job_desc[2:0];
  wire [ 2:0] desc_out = job_desc[6:4];

  always @(*) begin
    if (rst_n) begin
      assume (!job_valid || (inside_reg + {1'b0, ctx_valid}) < 2'd2);
      assume (!job_valid || ((job_desc[`BMX_DESC_CTL] & `BMX_CTL_RESERVED_MASK) == 32'd0));
      assume (!job_valid || desc_in != `BMX_IN_MXFP4);
      assume (!job_valid || desc_out <= `BMX_OUT_INT8);
      assume (!job_valid || (desc_m != 16'd0 && desc_m <= 16'd64));
      assume (!job_valid || (desc_n != 16'd0 && desc_n <= 16'd64));
      assume (!job_valid || (desc_k != 16'd0 && desc_k <= 16'd512));
    end
  end

  // write state one cycle back
  reg [JOBS-1:0] wr_pending_past_reg;

  always @(posedge clk) begin
    wr_pending_past_reg <= wr_pending;
  end

  integer i;

  // drain and stores
  reg [2:0] drains_reg;
  reg [2:0] stores_reg[0:JOBS-1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      drains_reg <= 3'd0;
      for (i = 0; i < JOBS; i = i + 1) begin
        stores_reg[i] <= 3'd0;
      end
    end else begin
      drains_reg <= drains_reg + {2'd0, dr_fire} - {2'd0, dr_done};
      for (i = 0; i < JOBS; i = i + 1) begin
        stores_reg[i] <= stores_reg[i] + {2'd0, st_fire && st_job == i} -
                         {2'd0, st_done && st_done_job == i};
      end
    end
  end

  // load side: one ld_issued per command, then as many read completions
  reg [1:0] ld_open_reg[0:3];
  reg [JOB_W-1:0] ld_job_reg[0:3];
  reg [3:0] reads_owed_reg[0:3];
  wire [1:0] ld_slot = {ld_half, ld_kind[0]};
  wire [1:0] issued_slot = {ld_issued_half, ld_issued_kind[0]};
  wire rdone_spad = rdone_valid && (rdone_dest == `BMX_DEST_SPAD_A || rdone_dest == `BMX_DEST_SPAD_B);
  wire [1:0] rdone_slot = {rdone_addr[11], rdone_dest == `BMX_DEST_SPAD_B};

  // an error beat comes before the completion of its request
  reg rerr_owed;

  always @(*) begin : rerr_owed_logic
    integer s;
    rerr_owed = 1'b0;
    for (s = 0; s < 4; s = s + 1) begin
      rerr_owed = rerr_owed || (reads_owed_reg[s] != 4'd0 && ld_job_reg[s] == rerr_job);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (i = 0; i < 4; i = i + 1) begin
        ld_open_reg[i]    <= 2'd0;
        reads_owed_reg[i] <= 4'd0;
      end
    end else begin
      for (i = 0; i < 4; i = i + 1) begin
        ld_open_reg[i] <= ld_open_reg[i] + {1'b0, ld_fire && ld_slot == i} -
                          {1'b0, ld_issued && issued_slot == i};
        reads_owed_reg[i] <= reads_owed_reg[i] +
                             ((ld_issued && issued_slot == i) ? ld_issued_count[3:0] : 4'd0) -
                             {3'd0, rdone_spad && rdone_slot == i};
      end
      if (ld_fire) begin
        ld_job_reg[ld_slot] <= ld_job;
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!ld_issued || ld_issued_kind[1] == 1'b0);
      assume (!ld_issued || ld_open_reg[issued_slot] != 2'd0);
      assume (!ld_issued || (ld_issued_count != 11'd0 && ld_issued_count <= 11'd3));
      assume (!rdone_valid || rdone_spad || rdone_dest == `BMX_DEST_C_IN ||
              rdone_dest == `BMX_DEST_VECTOR);
      assume (!rdone_spad || reads_owed_reg[rdone_slot] != 4'd0);
      assume (!rdone_spad || rdone_job == ld_job_reg[rdone_slot]);
      assume (!(rdone_valid && !rdone_spad) || (live_reg[rdone_job] && stores_reg[rdone_job] != 3'd0));
      assume (!wdone_valid || (live_reg[wdone_job] && wr_pending_past_reg[wdone_job]));
      assume (!rerr_valid || rerr_owed || (live_reg[rerr_job] && stores_reg[rerr_job] != 3'd0));
    end
  end

  // compute side: a half is read from its first command until its release
  // is answered or the feeders go idle
  reg [1:0] reading_reg;
  reg [1:0] release_owed_reg;
  reg cmp_taken_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg      <= 2'b00;
      release_owed_reg <= 2'b00;
      cmp_taken_reg    <= 1'b0;
    end else begin
      cmp_taken_reg <= cmp_fire;
      for (i = 0; i < 2; i = i + 1) begin
        if (flush || spad_idle || (half_free && half_free_id == i)) begin
          reading_reg[i]      <= 1'b0;
          release_owed_reg[i] <= 1'b0;
        end
        if (cmp_fire && cmp_half == i) begin
          reading_reg[i] <= 1'b1;
          if (cmp_release) begin
            release_owed_reg[i] <= 1'b1;
          end
        end
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!half_free || release_owed_reg[half_free_id]);
      assume (!spad_idle || (!cmp_taken_reg && release_owed_reg == 2'b00));
    end
  end

  wire stores_any = (stores_reg[0] != 3'd0) || (stores_reg[1] != 3'd0) ||
                    (stores_reg[2] != 3'd0) || (stores_reg[3] != 3'd0);
  wire loads_any = (ld_open_reg[0] != 2'd0) || (ld_open_reg[1] != 2'd0) ||
                   (ld_open_reg[2] != 2'd0) || (ld_open_reg[3] != 2'd0);
  wire reads_any = (reads_owed_reg[0] != 4'd0) || (reads_owed_reg[1] != 4'd0) ||
                   (reads_owed_reg[2] != 4'd0) || (reads_owed_reg[3] != 4'd0);

  always @(*) begin
    if (rst_n) begin
      assume (!dr_done || drains_reg != 3'd0);
      assume (!st_done || stores_reg[st_done_job] != 3'd0);
      assume (!racc_idle || drains_reg == 3'd0);
      assume (!epi_idle || !stores_any);
      assume (!agen_idle || !loads_any);
      assume (!axi_idle || (!reads_any && wr_pending == {JOBS{1'b0}}));
      assume ((wr_pending & ~live_reg) == {JOBS{1'b0}});
    end
  end

  // a write burst is handed over only while its store is open, at the
  // latest in the cycle of the store's done
  reg [JOBS-1:0] storing_reg;

  always @(posedge clk) begin
    for (i = 0; i < JOBS; i = i + 1) begin
      storing_reg[i] <= stores_reg[i] != 3'd0;
    end
  end

  // only a command wakes a unit; the AXI master alone can also be woken by
  // descriptor reads, which no flush touches
  reg agen_idle_reg;
  reg spad_idle_reg;
  reg racc_idle_reg;
  reg epi_idle_reg;
  reg ld_fire_reg;
  reg st_fire_reg;
  reg dr_fire_reg;

  always @(posedge clk) begin
    agen_idle_reg <= agen_idle;
    spad_idle_reg <= spad_idle;
    racc_idle_reg <= racc_idle;
    epi_idle_reg  <= epi_idle;
    ld_fire_reg   <= ld_fire;
    st_fire_reg   <= st_fire;
    dr_fire_reg   <= dr_fire;
  end

  always @(*) begin
    if (rst_n && !init_reg) begin
      assume (agen_idle || !agen_idle_reg || ld_fire_reg || st_fire_reg);
      assume (spad_idle || !spad_idle_reg || cmp_taken_reg);
      assume (racc_idle || !racc_idle_reg || dr_fire_reg || !spad_idle_reg);
      assume (epi_idle || !epi_idle_reg || st_fire_reg || !racc_idle_reg || !agen_idle_reg);
      assume ((wr_pending & ~wr_pending_past_reg & ~storing_reg) == {JOBS{1'b0}});
    end
  end

  // good records owed by the host
  reg [1:0] records_reg;

  always @(posedge clk) begin
    if (!rst_n || job_abort) begin
      records_reg <= 2'd0;
    end else begin
      records_reg <= records_reg + {1'b0, done_good} - {1'b0, rec_ok};
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!rec_ok || records_reg != 2'd0);
      assume (!job_abort || records_reg != 2'd0);
    end
  end

  // tile slots: first panel on a free slot, later panels on its own slot,
  // drained once after the last panel, free again at the drain's done
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_ACCUMULATING = 2'd1;
  localparam [1:0] SLOT_FINISHED = 2'd2;
  localparam [1:0] SLOT_DRAINING = 2'd3;
  localparam USED = 4;

  reg [1:0] slot_reg[0:USED-1];
  reg [USED-1:0] drain_mask_reg[0:2];
  wire [USED+1:0] dr_span = ({{USED{1'b0}}, 2'b11} >> (2'd2 - dr_bn[1:0])) << dr_slot0[1:0];
  wire [USED-1:0] dr_mask = dr_span[USED-1:0];
  reg [USED-1:0] dr_finished;

  always @(*) begin
    for (i = 0; i < USED; i = i + 1) begin
      dr_finished[i] = !dr_mask[i] || slot_reg[i] == SLOT_FINISHED;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      for (i = 0; i < USED; i = i + 1) begin
        slot_reg[i] <= SLOT_FREE;
      end
    end else begin
      for (i = 0; i < USED; i = i + 1) begin
        if (cmp_fire && cmp_slot == i) begin
          slot_reg[i] <= cmp_last ? SLOT_FINISHED : SLOT_ACCUMULATING;
        end
        if (dr_fire && dr_mask[i]) begin
          slot_reg[i] <= SLOT_DRAINING;
        end
        if (dr_done && drain_mask_reg[0][i]) begin
          slot_reg[i] <= SLOT_FREE;
        end
      end
      if (dr_done) begin
        drain_mask_reg[0] <= drain_mask_reg[1];
        drain_mask_reg[1] <= drain_mask_reg[2];
      end
      if (dr_fire) begin
        drain_mask_reg[drains_reg[1:0]-{1'b0, dr_done}] <= dr_mask;
      end
    end
  end

  // error responses seen per job
  reg  [JOBS-1:0] error_reg;
  wire [JOBS-1:0] error_now;

  genvar j;
  generate
    for (j = 0; j < JOBS; j = j + 1) begin : g_error
      assign error_now[j] = error_reg[j] || (wdone_valid && wdone_resp[1] && wdone_job == j) ||
                            (rerr_valid && rerr_dest != `BMX_DEST_DESC && rerr_job == j);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      error_reg <= {JOBS{1'b0}};
    end else begin
      error_reg <= error_now & live_reg;
      if (ctx_valid) begin
        error_reg[ctx_job] <= 1'b0;
      end
    end
  end

  // properties
`ifdef FORMAL_CLEAN
  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // no good done for a job that has seen an error response
      a_done_clean : assert (!(done_valid && done_code == `BMX_ERR_NONE) || !error_now[oldest_reg]);
      // every job offered while an error done waits is taken and discarded
      a_error_done_discard :
      assert (!(done_valid && done_code != `BMX_ERR_NONE) || (job_ready && !dut.u_jobs.accept));
      // the host fetches nothing new while a job can be discarded
      a_discard_error : assert (!(job_valid && job_ready && !dut.u_jobs.accept) || seq_error);
      a_error_done_error : assert (!(done_valid && done_code != `BMX_ERR_NONE) || seq_error);
    end
  end
`else
  always @(posedge clk) begin
    if (rst_n && !init_reg) begin
      // no load of a half that is still being read
      a_load_free_half : assert (!ld_valid || !reading_reg[ld_half]);
      // no read of a half before its loads have all completed
      a_compute_loaded :
      assert (!cmp_valid || (ld_open_reg[{cmp_half, 1'b0}] == 2'd0 &&
                                                 ld_open_reg[{cmp_half, 1'b1}] == 2'd0 &&
                                                 reads_owed_reg[{cmp_half, 1'b0}] == 4'd0 &&
                                                 reads_owed_reg[{cmp_half, 1'b1}] == 4'd0));
      // dones in ring order, each after its stores and its last write response
      a_done_oldest :
      assert (!(done_valid && done_code == `BMX_ERR_NONE) ||
                              (inside_reg != 2'd0 && live_reg[oldest_reg]));
      a_done_stored :
      assert (!(done_valid && done_code == `BMX_ERR_NONE) ||
                              (stores_reg[oldest_reg] == 3'd0 && !wr_pending[oldest_reg] &&
                               !wr_pending_past_reg[oldest_reg]));
      // slot ownership
      a_slot_range : assert (!cmp_valid || cmp_slot < USED);
      a_slot_first_free : assert (!(cmp_fire && cmp_first) || slot_reg[cmp_slot[1:0]] == SLOT_FREE);
      a_slot_own :
      assert (!(cmp_fire && !cmp_first) || slot_reg[cmp_slot[1:0]] == SLOT_ACCUMULATING);
      a_drain_finished :
      assert (!dr_valid || poison[dr_job] ||
                                 (dr_bn != 5'd0 && {1'b0, dr_slot0} + dr_bn <= USED &&
                                  dr_finished == {USED{1'b1}}));
      // a fenced job loads only once every earlier job has its record
      a_fence :
      assert (!ld_valid || !fence_reg[ld_job] || poison[ld_job] ||
                        (ld_job == oldest_reg && records_reg == 2'd0));
      // C gate: stores only for the oldest job, once the previous record is back
      a_store_gate :
      assert (!st_valid || poison[st_job] || (st_job == oldest_reg && records_reg == 2'd0));
      // flush only with every unit idle
      a_flush_idle :
      assert (!flush || (agen_idle && spad_idle && racc_idle && epi_idle && !reads_any &&
                                        wr_pending == {JOBS{1'b0}}));
    end
  end
`endif

endmodule

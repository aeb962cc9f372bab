`include "bmx_defs.vh"

module bmx_host_comp_formal (
    input wire clk,
    input wire rst_n,

    input wire                    enable,
    input wire                    resume,
    input wire                    ring_reset,
    input wire [             3:0] ring_size,
    input wire [ `BMX_ADDR_W-1:5] comp_base,
    input wire                    fetch_idle,
    input wire                    reads_pending,
    input wire                    hand_error,
    input wire [             7:0] hand_code,
    input wire [             1:0] hand_resp,
    input wire [`BMX_INDEX_W-1:0] hand_index,
    input wire                    job_valid,
    input wire                    job_ready,
    input wire                    done_valid,
    input wire [             7:0] done_code,
    input wire [             1:0] done_resp,
    input wire                    seq_idle,
    input wire                    axi_idle,
    input wire                    rec_ready,
    input wire                    rec_done_valid,
    input wire [             1:0] rec_done_resp
);

  localparam INDEX_W = `BMX_INDEX_W;
  localparam [INDEX_W-1:0] INDEX_ONE = 1;

  wire                   busy;
  wire                   halted;
  wire [            7:0] halt_code;
  wire [    INDEX_W-1:0] ring_head;
  wire [    INDEX_W-1:0] error_index;
  wire [            1:0] error_resp;
  wire [           31:0] job_count;
  wire                   irq_done_set;
  wire                   irq_error_set;
  wire                   fetch_enable;
  wire                   hand_enable;
  wire                   clear;
  wire [    INDEX_W-1:0] clear_index;
  wire                   done_ready;
  wire                   rec_ok;
  wire                   job_abort;
  wire                   rec_valid;
  wire [`BMX_ADDR_W-1:0] rec_addr;
  wire [`BMX_DATA_W-1:0] rec_data;

  // ring of 2 to 65,536 entries, fixed while the ring runs
  wire [    INDEX_W-1:0] ring_mask = (INDEX_ONE << (ring_size + 4'd1)) - INDEX_ONE;

  bmx_host_comp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .resume        (resume),
      .ring_reset    (ring_reset),
      .ring_mask     (ring_mask),
      .comp_base     (comp_base),
      .busy          (busy),
      .halted        (halted),
      .halt_code     (halt_code),
      .ring_head     (ring_head),
      .error_index   (error_index),
      .error_resp    (error_resp),
      .job_count     (job_count),
      .irq_done_set  (irq_done_set),
      .irq_error_set (irq_error_set),
      .fetch_enable  (fetch_enable),
      .hand_enable   (hand_enable),
      .clear         (clear),
      .clear_index   (clear_index),
      .fetch_idle    (fetch_idle),
      .reads_pending (reads_pending),
      .hand_error    (hand_error),
      .hand_code     (hand_code),
      .hand_resp     (hand_resp),
      .hand_index    (hand_index),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_code     (done_code),
      .done_resp     (done_resp),
      .rec_ok        (rec_ok),
      .job_abort     (job_abort),
      .seq_idle      (seq_idle),
      .axi_idle      (axi_idle),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_addr      (rec_addr),
      .rec_data      (rec_data),
      .rec_done_valid(rec_done_valid),
      .rec_done_resp (rec_done_resp)
  );

  // reset in the first cycle
  `include "bmx_formal_reset.vh"

  // record port environment
  reg rec_out_reg;
  reg size_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_out_reg <= 1'b0;
    end else if (rec_valid && rec_ready) begin
      rec_out_reg <= 1'b1;
    end else if (rec_done_valid) begin
      rec_out_reg <= 1'b0;
    end
  end

  // jobs inside the sequencer, which answers each with one done in order and
  // drops them all on an abort
  reg [2:0] open_reg;

  always @(posedge clk) begin
    if (!rst_n || job_abort || (done_valid && done_ready && done_code != `BMX_ERR_NONE)) begin
      open_reg <= 3'd0;
    end else begin
      open_reg <= open_reg + {2'd0, job_valid && job_ready} - {2'd0, done_valid && done_ready};
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!done_valid || open_reg != 3'd0);
      assume (!job_valid || hand_enable);
      assume (!(job_valid && job_ready) || open_reg != 3'd4);
      assume (!rec_done_valid || rec_out_reg);
      assume (!ring_reset || !busy);
      assume (!hand_error || hand_code != `BMX_ERR_NONE);
    end
  end

  reg [3:0] ring_size_reg;

  always @(posedge clk) begin
    ring_size_reg <= ring_size;
    if (!init_reg && rst_n && busy) begin
      assume (ring_size == ring_size_reg);
    end
  end

  // completion records in ring order, none skipped or repeated
  wire [INDEX_W-1:0] rec_index = rec_data[`BMX_REC_INDEX];
  wire rec_good = rec_data[`BMX_REC_CODE] == `BMX_ERR_NONE;
  reg [INDEX_W-1:0] next_index_reg;

  always @(posedge clk) begin
    if (!rst_n || ring_reset) begin
      next_index_reg <= {INDEX_W{1'b0}};
    end else if (rec_valid && rec_ready) begin
      next_index_reg <= (rec_index + INDEX_ONE) & ring_mask;
    end
  end

  // a good record for every good done, after it and one at a time
  reg good_owed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      good_owed_reg <= 1'b0;
    end else if (done_valid && done_ready && done_code == `BMX_ERR_NONE && !job_abort &&
                 !(rec_valid && rec_ready)) begin
      good_owed_reg <= 1'b1;
    end else if (rec_valid && rec_ready && rec_good) begin
      good_owed_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_ring_order : assert (!rec_valid || rec_index == next_index_reg);
      a_head_order :
      assert (ring_head == next_index_reg || rec_valid || rec_out_reg || dut.state_reg == 3'd5 || dut.state_reg == 3'd6);
      a_good_after_done : assert (!(rec_valid && rec_good) || good_owed_reg);
      a_one_good_owed :
      assert (!(good_owed_reg && done_valid && done_ready && done_code == `BMX_ERR_NONE && !job_abort));
    end
  end

endmodule

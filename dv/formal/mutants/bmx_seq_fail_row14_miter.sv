`include "bmx_defs.vh"

module bmx_seq_fail_row14_miter (
    input wire clk,
    input wire rst_n,

    // host side
    input wire                    enable,
    input wire                    resume,
    input wire                    ring_reset,
    input wire [`BMX_INDEX_W-1:0] ring_mask,
    input wire [ `BMX_ADDR_W-1:5] comp_base,
    input wire                    fetch_idle,
    input wire                    reads_pending,
    input wire                    hand_error,
    input wire [  `BMX_ERR_W-1:0] hand_code,
    input wire [ `BMX_RESP_W-1:0] hand_resp,
    input wire [`BMX_INDEX_W-1:0] hand_index,
    input wire                    job_offer,
    input wire                    axi_idle,
    input wire                    rec_ready,
    input wire                    rec_done_valid,
    input wire [ `BMX_RESP_W-1:0] rec_done_resp,

    // sequencer side
    input wire                   walk_take,
    input wire [ `BMX_JOB_W-1:0] walk_job,
    input wire                   head_done,
    input wire                   jobs_empty,
    input wire                   drain_hold,
    input wire                   error_valid,
    input wire [ `BMX_JOB_W-1:0] error_job,
    input wire [ `BMX_ERR_W-1:0] error_code,
    input wire [`BMX_RESP_W-1:0] error_resp,
    input wire                   commands_quiet,
    input wire                   units_idle
);
  `include "bmx_formal_reset.vh"

  wire busy, halted, irq_done_set, irq_error_set, fetch_enable, hand_enable, clear;
  wire [`BMX_ERR_W-1:0] halt_code;
  wire [`BMX_INDEX_W-1:0] ring_head, error_index, clear_index;
  wire [`BMX_RESP_W-1:0] error_resp_out;
  wire [31:0] job_count;
  wire done_ready, rec_ok, job_abort, rec_valid;
  wire [`BMX_ADDR_W-1:0] rec_addr;
  wire [`BMX_DATA_W-1:0] rec_data;

  wire g_done_valid, m_done_valid, g_done_good, m_done_good, g_seq_idle, m_seq_idle;
  wire g_seq_error, m_seq_error, g_running, m_running, g_flushing, m_flushing;
  wire g_gate_open, m_gate_open;
  wire [`BMX_ERR_W-1:0] g_done_code, m_done_code;
  wire [`BMX_RESP_W-1:0] g_done_resp, m_done_resp;
  wire [`BMX_JOBS-1:0] g_poison, m_poison;

  // the fetch offers a job only while the host hands jobs on
  wire job_valid = job_offer && hand_enable;

  // the sequencer's job tags, taken only while running
  wire [`BMX_JOB_W-1:0] head;
  wire [`BMX_JOB_W-1:0] tail;
  wire [`BMX_JOBS-1:0] tag_valid;
  wire [`BMX_JOBS-1:0] tag_walked;
  wire full;
  wire empty;
  wire seq_job_ready = !g_running || !full;
  wire accept = job_valid && seq_job_ready && g_running;

  bmx_seq_tags u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .accept    (accept),
      .done_good (g_done_good),
      .flushing  (g_flushing),
      .walk_take (walk_take),
      .walk_job  (walk_job),
      .head      (head),
      .tail      (tail),
      .tag_valid (tag_valid),
      .tag_walked(tag_walked),
      .full      (full),
      .empty     (empty)
  );

  bmx_host_comp u_host (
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
      .error_resp    (error_resp_out),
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
      .job_ready     (seq_job_ready),
      .done_valid    (g_done_valid),
      .done_ready    (done_ready),
      .done_code     (g_done_code),
      .done_resp     (g_done_resp),
      .rec_ok        (rec_ok),
      .job_abort     (job_abort),
      .seq_idle      (g_seq_idle),
      .axi_idle      (axi_idle),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_addr      (rec_addr),
      .rec_data      (rec_data),
      .rec_done_valid(rec_done_valid),
      .rec_done_resp (rec_done_resp)
  );

  bmx_seq_fail_gold u_gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .done_valid    (g_done_valid),
      .done_ready    (done_ready),
      .done_code     (g_done_code),
      .done_resp     (g_done_resp),
      .done_good     (g_done_good),
      .rec_ok        (rec_ok),
      .job_abort     (job_abort),
      .seq_idle      (g_seq_idle),
      .seq_error     (g_seq_error),
      .running       (g_running),
      .flushing      (g_flushing),
      .poison        (g_poison),
      .gate_open     (g_gate_open),
      .head          (head),
      .tag_valid     (tag_valid),
      .head_done     (head_done),
      .jobs_empty    (jobs_empty),
      .drain_hold    (drain_hold),
      .error_valid   (error_valid),
      .error_job     (error_job),
      .error_code    (error_code),
      .error_resp    (error_resp),
      .commands_quiet(commands_quiet),
      .units_idle    (units_idle)
  );

  bmx_seq_fail_mutant u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .done_valid    (m_done_valid),
      .done_ready    (done_ready),
      .done_code     (m_done_code),
      .done_resp     (m_done_resp),
      .done_good     (m_done_good),
      .rec_ok        (rec_ok),
      .job_abort     (job_abort),
      .seq_idle      (m_seq_idle),
      .seq_error     (m_seq_error),
      .running       (m_running),
      .flushing      (m_flushing),
      .poison        (m_poison),
      .gate_open     (m_gate_open),
      .head          (head),
      .tag_valid     (tag_valid),
      .head_done     (head_done),
      .jobs_empty    (jobs_empty),
      .drain_hold    (drain_hold),
      .error_valid   (error_valid),
      .error_job     (error_job),
      .error_code    (error_code),
      .error_resp    (error_resp),
      .commands_quiet(commands_quiet),
      .units_idle    (units_idle)
  );

  wire differ = (g_gate_open != m_gate_open);
  wire abort_held = u_gold.abort_reg;
  reg  differ_reg;
  reg  flushing_reg;

  always @(posedge clk) begin
    differ_reg   <= rst_n && differ;
    flushing_reg <= rst_n && g_flushing;
  end

  // the AXI master takes a record at once when idle and is busy until the
  // record's response has gone back to the host (write_idle of bmx_axi_wr,
  // part of units_idle in bmx_seq_retire)
  wire rec_sending = (u_host.rec_state_reg == u_host.REC_SEND);
  wire rec_waiting = (u_host.rec_state_reg == u_host.REC_WAIT);

  always @(*) begin
    if (rst_n) begin
      assume (!rec_waiting || !units_idle);
      assume (!rec_sending || !units_idle || rec_ready);
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      a_flush_none_owed : assert (!(g_flushing && !abort_held) || !(|u_gold.records_reg));
      a_differ_abort : assert (!differ || abort_held);

      // every other output the same
      a_done_valid : assert (g_done_valid == m_done_valid);
      a_done_code : assert (!g_done_valid || (g_done_code == m_done_code));
      a_done_resp : assert (!g_done_valid || (g_done_resp == m_done_resp));
      a_done_good : assert (g_done_good == m_done_good);
      a_seq_idle : assert (g_seq_idle == m_seq_idle);
      a_seq_error : assert (g_seq_error == m_seq_error);
      a_running : assert (g_running == m_running);
      a_flushing : assert (g_flushing == m_flushing);
      a_poison : assert (g_poison == m_poison);

      // gates apart only from a flush on, with no job taken and every job poisoned
      a_differ_no_job : assert (!differ || !(g_running && hand_enable));
      a_differ_start : assert (!differ || differ_reg || flushing_reg || abort_held);
      a_differ_poisoned : assert (!differ || ((tag_valid & ~g_poison) == {`BMX_JOBS{1'b0}}));
    end
  end

  // counts apart after a flush without an abort, then a good done
  reg parted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      parted_reg <= 1'b0;
    end else if (differ) begin
      parted_reg <= 1'b1;
    end
  end

  always @(*) begin
    if (!init_reg && rst_n) begin
      c_differ : cover (differ);
      c_flush_no_abort : cover (g_flushing && !abort_held);
      c_good_after_parted : cover (parted_reg && !differ && g_done_good);
    end
  end

endmodule

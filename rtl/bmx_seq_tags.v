`include "bmx_defs.vh"

module bmx_seq_tags (
    input wire clk,
    input wire rst_n,

    // tag events
    input wire                  accept,
    input wire                  done_good,
    input wire                  flushing,
    input wire                  walk_take,
    input wire [`BMX_JOB_W-1:0] walk_job,

    // tags in ring order
    output wire [`BMX_JOB_W-1:0] head,
    output wire [`BMX_JOB_W-1:0] tail,
    output wire [ `BMX_JOBS-1:0] tag_valid,
    output wire [ `BMX_JOBS-1:0] tag_walked,
    output wire                  full,
    output wire                  empty
);

  localparam JOBS = `BMX_JOBS;
  localparam JOB_W = `BMX_JOB_W;
  localparam COUNT_W = JOB_W + 1;

  reg [  JOB_W-1:0] head_reg;
  reg [  JOB_W-1:0] head_next;
  reg [  JOB_W-1:0] tail_reg;
  reg [  JOB_W-1:0] tail_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [   JOBS-1:0] tag_valid_reg;
  reg [   JOBS-1:0] tag_valid_next;
  reg [   JOBS-1:0] tag_walked_reg;
  reg [   JOBS-1:0] tag_walked_next;

  always @(*) begin
    head_next       = head_reg;
    tail_next       = tail_reg;
    count_next      = count_reg;
    tag_valid_next  = tag_valid_reg;
    tag_walked_next = tag_walked_reg;

    // a tag is walked once, so the walker never restarts the oldest job
    // when it wraps onto it with four jobs inside
    if (walk_take) begin
      tag_walked_next[walk_job] = 1'b1;
    end
    if (accept) begin
      tag_valid_next[tail_reg]  = 1'b1;
      tag_walked_next[tail_reg] = 1'b0;
      tail_next                 = tail_reg + 1'b1;
    end
    if (done_good) begin
      tag_valid_next[head_reg] = 1'b0;
      head_next                = head_reg + 1'b1;
    end
    count_next = count_reg + {{JOB_W{1'b0}}, accept} - {{JOB_W{1'b0}}, done_good};

    if (flushing) begin
      head_next       = {JOB_W{1'b0}};
      tail_next       = {JOB_W{1'b0}};
      count_next      = {COUNT_W{1'b0}};
      tag_valid_next  = {JOBS{1'b0}};
      tag_walked_next = {JOBS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg       <= {JOB_W{1'b0}};
      tail_reg       <= {JOB_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      tag_valid_reg  <= {JOBS{1'b0}};
      tag_walked_reg <= {JOBS{1'b0}};
    end else begin
      head_reg       <= head_next;
      tail_reg       <= tail_next;
      count_reg      <= count_next;
      tag_valid_reg  <= tag_valid_next;
      tag_walked_reg <= tag_walked_next;
    end
  end

  assign head = head_reg;
  assign tail = tail_reg;
  assign tag_valid = tag_valid_reg;
  assign tag_walked = tag_walked_reg;
  assign full = (count_reg == JOBS[COUNT_W-1:0]);
  assign empty = (count_reg == {COUNT_W{1'b0}});

endmodule

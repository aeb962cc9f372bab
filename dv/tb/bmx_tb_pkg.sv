package bmx_tb_pkg;

  `include "tb_common.svh"

  localparam bit [31:0] ID_VALUE = 32'h424D_0100;

  // formats
  localparam bit [2:0] IN_INT8 = 3'd0;
  localparam bit [2:0] IN_E4M3 = 3'd1;
  localparam bit [2:0] IN_E5M2 = 3'd2;
  localparam bit [2:0] IN_MXFP4 = 3'd3;
  localparam bit [2:0] OUT_FP32 = 3'd0;
  localparam bit [2:0] OUT_INT32 = 3'd1;
  localparam bit [2:0] OUT_BF16 = 3'd2;
  localparam bit [2:0] OUT_E4M3 = 3'd3;
  localparam bit [2:0] OUT_INT8 = 3'd4;

  `include "mem_image.svh"
  `include "job.svh"
  `include "coverage.svh"
  `include "ref_model.svh"
  `include "axi_memory.svh"
  `include "order_monitor.svh"
  `include "memory_profile.svh"
  `include "axil_driver.svh"
  `include "job_builder.svh"
  `include "scoreboard.svh"
  `include "env.svh"
  `include "test_base.svh"
  `include "test_shapes.svh"
  `include "test_edges.svh"
  `include "test_odd_strides.svh"
  `include "test_unaligned.svh"
  `include "test_transposed.svh"
  `include "test_random.svh"
  `include "test_ring_wrap.svh"
  `include "test_malformed.svh"
  `include "test_ring_setup.svh"
  `include "test_latency.svh"
  `include "test_utilization.svh"
  `include "test_axi_error.svh"
  `include "test_error_early_beat.svh"
  `include "test_reset_traffic.svh"
  `include "test_float.svh"
  `include "test_epilogue.svh"
  `include "test_model_check.svh"
  `include "test_record_path.svh"
  `include "test_error_pipeline.svh"
  `include "test_error_queue_drain.svh"
  `include "test_shape_list.svh"
  `include "test_chain.svh"
  `include "test_queue.svh"
  `include "test_early_resume.svh"
  `include "test_error_record_owed.svh"
  `include "test_blocks.svh"
  `include "test_epilogue_error.svh"
  `include "test_full_queues.svh"
  `include "test_reset_first_cycle.svh"
  `include "test_formats.svh"
  `include "test_k_split.svh"
  `include "test_epilogue_values.svh"
  `include "test_constrained.svh"
  `include "test_poison.svh"
  `include "test_select.svh"

endpackage

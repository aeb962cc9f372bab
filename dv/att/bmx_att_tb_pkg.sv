package bmx_att_tb_pkg;

  `include "tb_common.svh"

  localparam bit [31:0] ID_VALUE = 32'h4241_0001;

  `include "mem_image.svh"
  `include "att_fp32.svh"
  `include "att_job.svh"
  `include "att_coverage.svh"
  `include "axi_memory.svh"
  `include "order_monitor.svh"
  `include "memory_profile.svh"
  `include "axil_driver.svh"
  `include "att_page_allocator.svh"
  `include "att_job_builder.svh"
  `include "att_ref_model.svh"
  `include "att_scoreboard.svh"
  `include "att_env.svh"
  `include "att_test_base.svh"
  `include "att_test_model_check.svh"
  `include "att_test_single.svh"
  `include "att_test_queue.svh"
  `include "att_test_pages.svh"
  `include "att_test_a1.svh"
  `include "att_test_random.svh"
  `include "att_test_malformed.svh"
  `include "att_test_reset_traffic.svh"
  `include "att_test_reset_first_cycle.svh"
  `include "att_test_perf.svh"
  `include "att_test_registers.svh"
  `include "att_test_order.svh"
  `include "att_test_errors.svh"
  `include "att_test_a3.svh"
  `include "att_test_rollback.svh"
  `include "att_test_full.svh"
  `include "att_test_select.svh"

endpackage

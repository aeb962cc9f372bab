# the attention sequencer feeds about a thousand flops straight from its
# ports, and each needs a hold buffer to reach the hold margin, more than the
# 20 % of its instances that repair_timing inserts by default
rename repair_timing_helper bmx_repair_timing_helper
proc repair_timing_helper { args } {
  bmx_repair_timing_helper -max_buffer_percent 40 {*}$args
}

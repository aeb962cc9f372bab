class att_test_select;
  static function att_test_base create(string name, att_env e);
    att_test_base t;
    case (name)
      "att_model_check": t = att_test_model_check::new(e, name);
      "att_single_fp32_r1": t = att_test_single::new(e, name, 0, 1, 1, '{1, 15, 16, 17});
      "att_single_fp32_r8": t = att_test_single::new(e, name, 0, 8, 1, '{1, 15, 16, 17});
      "att_single_fp32_r16": t = att_test_single::new(e, name, 0, 8, 2, '{1, 15, 16, 17});
      "att_single_bf16_r1": t = att_test_single::new(e, name, 1, 1, 1, '{1, 15, 16, 17});
      "att_single_bf16_r8": t = att_test_single::new(e, name, 1, 8, 1, '{1, 15, 16, 17});
      "att_single_bf16_r16": t = att_test_single::new(e, name, 1, 8, 2, '{1, 15, 16, 17});
      "att_long_fp32_r1": t = att_test_single::new(e, name, 0, 1, 1, '{3001});
      "att_long_fp32_r8": t = att_test_single::new(e, name, 0, 8, 1, '{2999});
      "att_long_bf16_r16": t = att_test_single::new(e, name, 1, 8, 2, '{3000});
      "att_append": t = att_test_append::new(e, name);
      "att_queue": t = att_test_queue::new(e, name);
      "att_pages": t = att_test_pages::new(e, name);
      "att_a1": t = att_test_a1::new(e, name);
      "att_special_tiny": t = att_test_special_tiny::new(e, name);
      "att_o_high": t = att_test_o_high::new(e, name);
      "att_random": t = att_test_random::new(e, name, 4, 6, 200);
      "att_random_append": t = att_test_random::new(e, name, 4, 6, 200, 1);
      "att_random_long": t = att_test_random::new(e, name, 12, 8, 1000);
      "att_random_fields": t = att_test_random_fields::new(e, name, 4, 8, 200, 0);
      "att_random_fields_append": t = att_test_random_fields::new(e, name, 4, 8, 200, 1);
      "att_merge": t = att_test_merge::new(e, name);
      "att_prefix_share": t = att_test_shapes::new(e, name, "share");
      "att_mixed_jobs": t = att_test_shapes::new(e, name, "mixed");
      "att_sweep": t = att_test_shapes::new(e, name, "sweep");
      "att_causal_slices": t = att_test_shapes::new(e, name, "causal");
      "att_special_nan_inf": t = att_test_special::new(e, name, "nan_inf");
      "att_special_softmax": t = att_test_special::new(e, name, "softmax");
      "att_special_fp8": t = att_test_special::new(e, name, "fp8");
      "att_registers": t = att_test_registers::new(e, name);
      "att_malformed": t = att_test_malformed::new(e, name);
      "att_reset_traffic": t = att_test_reset_traffic::new(e, name);
      "att_reset_first_cycle": t = att_test_reset_first_cycle::new(e, name);
      "att_decode_bf16_perf": t = att_test_perf::new(e, name, KV_BF16, 0, 8, 1, 0, 4096);
      "att_decode_e4m3_perf": t = att_test_perf::new(e, name, KV_E4M3, 0, 8, 1, 0, 4096, 1, 0, 85);
      "att_decode_bf16_r16_perf": begin
        t = att_test_perf::new(e, name, KV_BF16, 0, 8, 2, 1, 4096, 1, 0, 85);
      end
      "att_batch_perf": t = att_test_perf::new(e, name, KV_E4M3, 0, 8, 1, 0, 512, 32, 10, 80);
      "att_vllm_d64_perf": begin
        t = att_test_perf::new(e, name, KV_E4M3, 0, 8, 1, 0, 4096, 1, 0, 0, 0, 0, 8);
      end
      "att_latency": t = att_test_perf::new(e, name, KV_E4M3, 1, 8, 1, 0, 64, 1, 0, 0, 1800);
      "att_order_a2": t = att_test_order::new(e, name, "a2");
      "att_order_rollback": t = att_test_order::new(e, name, "rollback");
      "att_order_a5": t = att_test_order::new(e, name, "a5");
      "att_order_own_append": t = att_test_order::new(e, name, "own_append");
      "att_order_earlier_append": t = att_test_order::new(e, name, "earlier_append");
      "att_order_fence": t = att_test_order::new(e, name, "fence");
      "att_order_held_read": t = att_test_order::new(e, name, "held_read");
      "att_error_descriptor": t = att_test_errors::new(e, name, "descriptor");
      "att_error_table": t = att_test_errors::new(e, name, "table");
      "att_error_q": t = att_test_errors::new(e, name, "q");
      "att_error_k": t = att_test_errors::new(e, name, "k");
      "att_error_v": t = att_test_errors::new(e, name, "v");
      "att_error_append_read": t = att_test_errors::new(e, name, "append_read");
      "att_error_o": t = att_test_errors::new(e, name, "o");
      "att_error_stats": t = att_test_errors::new(e, name, "stats");
      "att_error_append_write": t = att_test_errors::new(e, name, "append_write");
      "att_error_record": t = att_test_errors::new(e, name, "record");
      "att_error_page": t = att_test_errors::new(e, name, "page");
      "att_error_early_beat": t = att_test_error_early_beat::new(e, name);
      "att_position_top": t = att_test_position_top::new(e, name, 0);
      "att_position_top_slices": t = att_test_position_top::new(e, name, 1);
      "att_a3": t = att_test_a3::new(e, name);
      "att_rollback_gate": t = att_test_rollback::new(e, name, "gate");
      "att_rollback_o_decerr": t = att_test_rollback::new(e, name, "o_decerr");
      "att_rollback_read_error": t = att_test_rollback::new(e, name, "read_error");
      "att_rollback_record_error": t = att_test_rollback::new(e, name, "record_error");
      "att_full_reads": t = att_test_full::new(e, name, "reads");
      "att_full_k_ring": t = att_test_full::new(e, name, "k_ring");
      "att_full_v_ring": t = att_test_full::new(e, name, "v_ring");
      "att_full_write_buffer": t = att_test_full::new(e, name, "write_buffer");
      "att_reset_states": t = att_test_reset_states::new(e, name);
      default: t = null;
    endcase
    return t;
  endfunction
endclass

class test_select;
  static function test_base create(string name, env e);
    test_base t;
    case (name)
      "int8_32": t = test_shapes::new(e, name, 32, 32, 32);
      "int8_64": t = test_shapes::new(e, name, 64, 64, 64);
      "int8_96x160x320": t = test_shapes::new(e, name, 96, 160, 320);
      "int8_edges": t = test_edges::new(e, name);
      "int8_odd_strides": t = test_odd_strides::new(e, name);
      "int8_unaligned": t = test_unaligned::new(e, name);
      "int8_transposed": t = test_transposed::new(e, name);
      "int8_random": t = test_random::new(e, name, 0, 0);
      "int8_random_transposed": t = test_random::new(e, name, 0, 1);
      "ready_random": t = test_random::new(e, name, 10, 0);
      "ring_wrap": t = test_ring_wrap::new(e, name);
      "malformed": t = test_malformed::new(e, name);
      "ring_setup": t = test_ring_setup::new(e, name);
      "latency": t = test_latency::new(e, name);
      "utilization": t = test_utilization::new(e, name, IN_INT8, OUT_INT32, 0, 0, 85);
      "utilization_bf16": t = test_utilization::new(e, name, IN_INT8, OUT_BF16, 0, 0, 85);
      "utilization_e4m3": t = test_utilization::new(e, name, IN_E4M3, OUT_BF16, 0, 0, 85);
      "utilization_e4m3_vectors": begin
        t = test_utilization::new(e, name, IN_E4M3, OUT_BF16, 0, 0, 85, 1, 50);
      end
      "utilization_write_slow": begin
        t = test_utilization::new(e, name, IN_INT8, OUT_BF16, 0, 0, 85, 0, 200);
      end
      "utilization_mxfp4": t = test_utilization::new(e, name, IN_MXFP4, OUT_BF16, 1, 10, 80);
      // shapes without a stated target, measured only
      "utilization_short_k": begin
        t = test_utilization::new(e, name, IN_INT8, OUT_INT32, 0, 0, 0, 0, 50, 128, 128, 64, 64);
      end
      "utilization_e4m3_vectors_k256": begin
        t = test_utilization::new(e, name, IN_E4M3, OUT_BF16, 0, 0, 0, 1, 50, 512, 512, 256);
      end
      "error_queue_drain": t = test_error_queue_drain::new(e, name);
      "axi_read_error": t = test_axi_error::new(e, name, 0);
      "axi_write_error": t = test_axi_error::new(e, name, 1);
      "descriptor_read_error": t = test_axi_error::new(e, name, 2);
      "scale_read_error": t = test_axi_error::new(e, name, 3);
      "axi_write_error_last": t = test_axi_error::new(e, name, 5);
      "axi_error_early_beat": t = test_error_early_beat::new(e, name, 2'b10);
      "axi_error_early_beat_decerr": t = test_error_early_beat::new(e, name, 2'b11);
      "record_write_error": t = test_axi_error::new(e, name, 4);
      "reset_traffic": t = test_reset_traffic::new(e, name);
      "fp8_e4m3": t = test_float::new(e, name, IN_E4M3);
      "fp8_e5m2": t = test_float::new(e, name, IN_E5M2);
      "mxfp4": t = test_float::new(e, name, IN_MXFP4);
      "epilogue": t = test_epilogue::new(e, name);
      "model_check": t = test_model_check::new(e, name);
      "record_path_big": t = test_record_path::new(e, name, 0);
      "record_path_delay": t = test_record_path::new(e, name, 1);
      "error_last_panel": t = test_error_pipeline::new(e, name, 0);
      "malformed_prefetched": t = test_error_pipeline::new(e, name, 1);
      "int8_thin", "mxfp4_thin", "mxfp4_then_int8": t = test_shape_list::new(e, name, name);
      "chain": t = test_chain::new(e, name);
      "queue_deep": t = test_queue::new(e, name, 0);
      "irq_control": t = test_queue::new(e, name, 1);
      "int8_blocks", "int8_large_sums": t = test_blocks::new(e, name);
      "early_resume": t = test_early_resume::new(e, name);
      "error_record_owed": t = test_error_record_owed::new(e, name);
      "vector_read_error_slverr": t = test_epilogue_error::new(e, name, 0, 2'b10);
      "vector_read_error_decerr": t = test_epilogue_error::new(e, name, 0, 2'b11);
      "c_input_read_error_slverr": t = test_epilogue_error::new(e, name, 1, 2'b10);
      "c_input_read_error_decerr": t = test_epilogue_error::new(e, name, 1, 2'b11);
      "write_buffer_full": t = test_full_queues::new(e, name, 0);
      "c_input_ring_full": t = test_full_queues::new(e, name, 1);
      "read_contexts_full": t = test_full_queues::new(e, name, 2);
      "reset_first_cycle": t = test_reset_first_cycle::new(e, name);
      "format_transpose", "bank_stride_formats", "mxfp4_1x16": t = test_formats::new(e, name, name);
      "k_split": t = test_k_split::new(e, name);
      "epilogue_values", "epilogue_narrow_c": t = test_epilogue_values::new(e, name, name);
      "poison_aw_write": t = test_poison::new(e, name, "a", "w", -6, 3, "0f");
      "poison_aw_read": t = test_poison::new(e, name, "a", "r", -6, 3, "0f");
      "poison_aw_next_read": t = test_poison::new(e, name, "a", "n", -6, 3, "0f");
      "poison_w_write": t = test_poison::new(e, name, "w", "w", -6, 3, "0f");
      "poison_w_read": t = test_poison::new(e, name, "w", "r", -6, 3, "0f");
      "poison_w_next_read": t = test_poison::new(e, name, "w", "n", -6, 3, "0f");
      "poison_sweep_1", "poison_sweep_2", "poison_sweep_3", "poison_sweep_4", "poison_sweep_5",
          "poison_sweep_6":
      t = test_poison::new(e, name, "aw", "wrn", -14, 10, "0f", -6, 3,
                           name.substr(13, 13).atoi() - 1, 6);
      default: t = random_tests::create(name, e);
    endcase
    return t;
  endfunction
endclass

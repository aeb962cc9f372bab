class test_select;
  static function test_base create(string name, env e);
    case (name)
      "int8_32": begin
        test_shapes t;
        t = new(e, name, 32, 32, 32);
        return t;
      end
      "int8_64": begin
        test_shapes t;
        t = new(e, name, 64, 64, 64);
        return t;
      end
      "int8_96x160x320": begin
        test_shapes t;
        t = new(e, name, 96, 160, 320);
        return t;
      end
      "int8_edges": begin
        test_edges t;
        t = new(e, name);
        return t;
      end
      "int8_odd_strides": begin
        test_odd_strides t;
        t = new(e, name);
        return t;
      end
      "int8_unaligned": begin
        test_unaligned t;
        t = new(e, name);
        return t;
      end
      "int8_transposed": begin
        test_transposed t;
        t = new(e, name);
        return t;
      end
      "int8_random": begin
        test_random t;
        t = new(e, name, 0, 0);
        return t;
      end
      "int8_random_transposed": begin
        test_random t;
        t = new(e, name, 0, 1);
        return t;
      end
      "ready_random": begin
        test_random t;
        t = new(e, name, 10, 0);
        return t;
      end
      "ring_wrap": begin
        test_ring_wrap t;
        t = new(e, name);
        return t;
      end
      "malformed": begin
        test_malformed t;
        t = new(e, name);
        return t;
      end
      "ring_setup": begin
        test_ring_setup t;
        t = new(e, name);
        return t;
      end
      "latency": begin
        test_latency t;
        t = new(e, name);
        return t;
      end
      "utilization": begin
        test_utilization t;
        t = new(e, name, IN_INT8, OUT_INT32, 0, 0, 85);
        return t;
      end
      "utilization_bf16": begin
        test_utilization t;
        t = new(e, name, IN_INT8, OUT_BF16, 0, 0, 85);
        return t;
      end
      "utilization_e4m3": begin
        test_utilization t;
        t = new(e, name, IN_E4M3, OUT_BF16, 0, 0, 85);
        return t;
      end
      "utilization_e4m3_vectors": begin
        test_utilization t;
        t = new(e, name, IN_E4M3, OUT_BF16, 0, 0, 85, 1, 50);
        return t;
      end
      "utilization_write_slow": begin
        test_utilization t;
        t = new(e, name, IN_INT8, OUT_BF16, 0, 0, 85, 0, 200);
        return t;
      end
      "utilization_mxfp4": begin
        test_utilization t;
        t = new(e, name, IN_MXFP4, OUT_BF16, 1, 10, 80);
        return t;
      end
      "error_queue_drain": begin
        test_error_queue_drain t;
        t = new(e, name);
        return t;
      end
      "axi_read_error": begin
        test_axi_error t;
        t = new(e, name, 0);
        return t;
      end
      "axi_write_error": begin
        test_axi_error t;
        t = new(e, name, 1);
        return t;
      end
      "descriptor_read_error": begin
        test_axi_error t;
        t = new(e, name, 2);
        return t;
      end
      "scale_read_error": begin
        test_axi_error t;
        t = new(e, name, 3);
        return t;
      end
      "axi_write_error_last": begin
        test_axi_error t;
        t = new(e, name, 5);
        return t;
      end
      "record_write_error": begin
        test_axi_error t;
        t = new(e, name, 4);
        return t;
      end
      "reset_traffic": begin
        test_reset_traffic t;
        t = new(e, name);
        return t;
      end
      "fp8_e4m3": begin
        test_float t;
        t = new(e, name, IN_E4M3);
        return t;
      end
      "fp8_e5m2": begin
        test_float t;
        t = new(e, name, IN_E5M2);
        return t;
      end
      "mxfp4": begin
        test_float t;
        t = new(e, name, IN_MXFP4);
        return t;
      end
      "epilogue": begin
        test_epilogue t;
        t = new(e, name);
        return t;
      end
      "model_check": begin
        test_model_check t;
        t = new(e, name);
        return t;
      end
      "record_path_big": begin
        test_record_path t;
        t = new(e, name, 0);
        return t;
      end
      "record_path_delay": begin
        test_record_path t;
        t = new(e, name, 1);
        return t;
      end
      "error_last_panel": begin
        test_error_pipeline t;
        t = new(e, name, 0);
        return t;
      end
      "malformed_prefetched": begin
        test_error_pipeline t;
        t = new(e, name, 1);
        return t;
      end
      "int8_thin", "mxfp4_thin", "mxfp4_then_int8": begin
        test_shape_list t;
        t = new(e, name, name);
        return t;
      end
      "chain": begin
        test_chain t;
        t = new(e, name);
        return t;
      end
      "queue_deep": begin
        test_queue t;
        t = new(e, name, 0);
        return t;
      end
      "irq_control": begin
        test_queue t;
        t = new(e, name, 1);
        return t;
      end
      "int8_blocks", "int8_large_sums": begin
        test_blocks t;
        t = new(e, name);
        return t;
      end
      "early_resume": begin
        test_early_resume t;
        t = new(e, name);
        return t;
      end
      "vector_read_error_slverr": begin
        test_epilogue_error t;
        t = new(e, name, 0, 2'b10);
        return t;
      end
      "vector_read_error_decerr": begin
        test_epilogue_error t;
        t = new(e, name, 0, 2'b11);
        return t;
      end
      "c_input_read_error_slverr": begin
        test_epilogue_error t;
        t = new(e, name, 1, 2'b10);
        return t;
      end
      "c_input_read_error_decerr": begin
        test_epilogue_error t;
        t = new(e, name, 1, 2'b11);
        return t;
      end
      "write_buffer_full": begin
        test_full_queues t;
        t = new(e, name, 0);
        return t;
      end
      "c_input_ring_full": begin
        test_full_queues t;
        t = new(e, name, 1);
        return t;
      end
      "read_contexts_full": begin
        test_full_queues t;
        t = new(e, name, 2);
        return t;
      end
      "reset_first_cycle": begin
        test_reset_first_cycle t;
        t = new(e, name);
        return t;
      end
      "format_transpose", "bank_stride_formats", "mxfp4_1x16": begin
        test_formats t;
        t = new(e, name, name);
        return t;
      end
      "k_split": begin
        test_k_split t;
        t = new(e, name);
        return t;
      end
      "epilogue_values", "epilogue_narrow_c": begin
        test_epilogue_values t;
        t = new(e, name, name);
        return t;
      end
      "job_file": begin
        test_job_file t;
        t = new(e, name);
        return t;
      end
      default: return random_tests::create(name, e);
    endcase
  endfunction
endclass

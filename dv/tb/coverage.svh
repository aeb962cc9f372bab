typedef enum bit [2:0] {
  PHASE_DESCRIPTOR_READ,
  PHASE_OPERAND_READ,
  PHASE_SCALE_READ,
  PHASE_VECTOR_READ,
  PHASE_C_INPUT_READ,
  PHASE_C_WRITE,
  PHASE_RECORD_WRITE,
  PHASE_UNKNOWN
} access_phase_e;

typedef enum bit [1:0] {
  STRIDE_IS_DENSE,
  STRIDE_IS_ODD,
  STRIDE_IS_BANK_MULTIPLE,
  STRIDE_IS_LONGER
} stride_class_e;

class job_coverage;
  bit [2:0] in_format;
  bit [2:0] out_format;
  bit transpose_a;
  bit transpose_b;
  int unsigned m;
  int unsigned n;
  int unsigned k;
  bit partial_group;
  bit c_input;
  bit column_scale;
  bit bias;
  bit relu;
  bit fence;
  stride_class_e a_stride;
  stride_class_e b_stride;
  stride_class_e c_stride;
  bit unaligned_base;
  bit page_crossing;

  covergroup job_cg;
    input_format: coverpoint in_format {
      bins int8 = {0}; bins e4m3 = {1}; bins e5m2 = {2}; bins mxfp4 = {3};
    }
    output_format: coverpoint out_format {
      bins fp32 = {0}; bins int32 = {1}; bins bf16 = {2}; bins e4m3 = {3}; bins int8 = {4};
    }
    a_layout: coverpoint transpose_a {bins natural = {0}; bins transposed = {1};}
    b_layout: coverpoint transpose_b {bins natural = {0}; bins transposed = {1};}
    input_by_output: cross input_format, output_format;
    input_by_transposes: cross input_format, a_layout, b_layout;

    m_size: coverpoint m {
      bins one = {1};
      bins from_2_to_30 = {[2 : 30]};
      bins edge_31 = {31};
      bins edge_32 = {32};
      bins edge_33 = {33};
      bins from_34_to_62 = {[34 : 62]};
      bins edge_63 = {63};
      bins edge_64 = {64};
      bins edge_65 = {65};
      bins above_65 = {[66 : 65535]};
    }
    n_size: coverpoint n {
      bins one = {1};
      bins from_2_to_30 = {[2 : 30]};
      bins edge_31 = {31};
      bins edge_32 = {32};
      bins edge_33 = {33};
      bins from_34_to_62 = {[34 : 62]};
      bins edge_63 = {63};
      bins edge_64 = {64};
      bins edge_65 = {65};
      bins above_65 = {[66 : 65535]};
    }
    k_size: coverpoint k {
      bins one = {1};
      bins from_2_to_30 = {[2 : 30]};
      bins edge_31 = {31};
      bins edge_32 = {32};
      bins edge_33 = {33};
      bins from_34_to_62 = {[34 : 62]};
      bins edge_63 = {63};
      bins edge_64 = {64};
      bins edge_65 = {65};
      bins above_65 = {[66 : 65535]};
    }
    k_last_group: coverpoint partial_group {bins whole = {0}; bins partial = {1};}
    last_group_by_input: cross input_format, k_last_group;

    c_input_flag: coverpoint c_input {bins off = {0}; bins on = {1};}
    column_scale_flag: coverpoint column_scale {bins off = {0}; bins on = {1};}
    bias_flag: coverpoint bias {bins off = {0}; bins on = {1};}
    relu_flag: coverpoint relu {bins off = {0}; bins on = {1};}
    fence_flag: coverpoint fence {bins off = {0}; bins on = {1};}
    c_input_by_output: cross output_format, c_input_flag;
    column_scale_by_output: cross output_format, column_scale_flag;
    relu_by_output: cross output_format, relu_flag;

    a_stride_class: coverpoint a_stride {
      bins dense = {STRIDE_IS_DENSE};
      bins odd = {STRIDE_IS_ODD};
      bins multiple_of_256 = {STRIDE_IS_BANK_MULTIPLE};
      bins longer = {STRIDE_IS_LONGER};
    }
    b_stride_class: coverpoint b_stride {
      bins dense = {STRIDE_IS_DENSE};
      bins odd = {STRIDE_IS_ODD};
      bins multiple_of_256 = {STRIDE_IS_BANK_MULTIPLE};
      bins longer = {STRIDE_IS_LONGER};
    }
    c_stride_class: coverpoint c_stride {
      bins dense = {STRIDE_IS_DENSE};
      bins odd = {STRIDE_IS_ODD};
      bins multiple_of_256 = {STRIDE_IS_BANK_MULTIPLE};
      bins longer = {STRIDE_IS_LONGER};
    }
    a_stride_by_layout: cross a_layout, a_stride_class;
    b_stride_by_layout: cross b_layout, b_stride_class;
    base_alignment: coverpoint unaligned_base {bins all_aligned = {0}; bins unaligned = {1};}
    row_crosses_4k: coverpoint page_crossing {bins crossing = {1};}
  endgroup

  function new();
    job_cg = new();
  endfunction

  static function stride_class_e stride_class(longint unsigned stride, longint unsigned row_bytes);
    if (stride == row_bytes) return STRIDE_IS_DENSE;
    if (stride % 256 == 0) return STRIDE_IS_BANK_MULTIPLE;
    if (stride[0]) return STRIDE_IS_ODD;
    return STRIDE_IS_LONGER;
  endfunction

  static function bit crosses_page(longint unsigned base, longint unsigned rows,
                                   longint unsigned stride, longint unsigned row_bytes);
    for (longint unsigned row = 0; row < rows; row++) begin
      longint unsigned start;
      start = base + row * stride;
      if ((start >> 12) != ((start + row_bytes - 1) >> 12)) return 1;
    end
    return 0;
  endfunction

  function void sample (job j);
    in_format = j.in_format;
    out_format = j.out_format;
    transpose_a = j.transpose_a;
    transpose_b = j.transpose_b;
    m = j.m;
    n = j.n;
    k = j.k;
    partial_group = j.k % 32 != 0;
    c_input = j.c_input;
    column_scale = j.column_scale;
    bias = j.bias;
    relu = j.relu;
    fence = j.fence;
    a_stride = stride_class(j.a_stride, j.a_row_bytes());
    b_stride = stride_class(j.b_stride, j.b_row_bytes());
    c_stride = stride_class(j.c_stride, j.c_row_bytes());
    unaligned_base = j.a_base[4:0] != 0 || j.b_base[4:0] != 0 || j.c_base[4:0] != 0;
    page_crossing = crosses_page(j.a_base, j.a_rows(), j.a_stride, j.a_row_bytes()) ||
        crosses_page(j.b_base, j.b_rows(), j.b_stride, j.b_row_bytes()) ||
        crosses_page(j.c_base, j.m, j.c_stride, j.c_row_bytes());
    job_cg.sample();
  endfunction
endclass

class memory_coverage;
  covergroup error_cg with function sample (bit [1:0] resp, bit is_write, access_phase_e phase);
    response: coverpoint resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
    channel: coverpoint is_write {bins read = {0}; bins write = {1};}
    access: coverpoint phase {
      bins descriptor_read = {PHASE_DESCRIPTOR_READ};
      bins operand_read = {PHASE_OPERAND_READ};
      bins scale_read = {PHASE_SCALE_READ};
      bins vector_read = {PHASE_VECTOR_READ};
      bins c_input_read = {PHASE_C_INPUT_READ};
      bins c_write = {PHASE_C_WRITE};
      bins record_write = {PHASE_RECORD_WRITE};
    }
    response_by_access: cross response, access;
  endgroup

  covergroup port_cg with function sample (
      int unsigned reads,
      int unsigned ids_busy,
      bit id_at_limit,
      int unsigned writes,
      bit ar_stalled,
      bit aw_stalled,
      bit w_stalled,
      bit data_before_address,
      bit rready_low,
      bit interleaved
  );
    reads_in_flight: coverpoint reads {
      bins none = {0};
      bins from_1_to_15 = {[1 : 15]};
      bins from_16_to_63 = {[16 : 63]};
      bins all_64 = {64};
    }
    read_ids_busy: coverpoint ids_busy {
      bins none = {0}; bins from_1_to_15 = {[1 : 15]}; bins all_16 = {16};
    }
    read_id_full: coverpoint id_at_limit {bins four_on_one_id = {1};}
    writes_in_flight: coverpoint writes {
      bins none = {0}; bins from_1_to_7 = {[1 : 7]}; bins all_8 = {8};
    }
    read_address_stalled: coverpoint ar_stalled {bins held = {1};}
    write_address_stalled: coverpoint aw_stalled {bins held = {1};}
    write_data_stalled: coverpoint w_stalled {bins held = {1};}
    write_data_first: coverpoint data_before_address {bins data_before_address = {1};}
    read_data_paused: coverpoint rready_low {bins rready_low_with_rvalid = {1};}
    read_beats_interleaved: coverpoint interleaved {bins interleaved = {1};}
  endgroup

  function new();
    error_cg = new();
    port_cg  = new();
  endfunction
endclass

// what each address holds, for the memory model's error and port cover
// points; the names the shared memory model uses are kept
typedef enum bit [3:0] {
  PHASE_DESCRIPTOR_READ,
  PHASE_TABLE_READ,
  PHASE_Q_READ,
  PHASE_K_READ,
  PHASE_V_READ,
  PHASE_APPEND_READ,
  PHASE_O_WRITE,
  PHASE_STATS_WRITE,
  PHASE_APPEND_WRITE,
  PHASE_RECORD_WRITE,
  PHASE_UNKNOWN
} access_phase_e;

class memory_coverage;
  covergroup error_cg with function sample (bit [1:0] resp, bit is_write, access_phase_e phase);
    response: coverpoint resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
    channel: coverpoint is_write {bins read = {0}; bins write = {1};}
    access: coverpoint phase {
      bins descriptor_read = {PHASE_DESCRIPTOR_READ};
      bins table_read = {PHASE_TABLE_READ};
      bins q_read = {PHASE_Q_READ};
      bins k_read = {PHASE_K_READ};
      bins v_read = {PHASE_V_READ};
      bins append_read = {PHASE_APPEND_READ};
      bins o_write = {PHASE_O_WRITE};
      bins stats_write = {PHASE_STATS_WRITE};
      bins append_write = {PHASE_APPEND_WRITE};
      bins record_write = {PHASE_RECORD_WRITE};
    }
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
      bins from_1_to_63 = {[1 : 63]};
      bins from_64_to_127 = {[64 : 127]};
      bins all_128 = {128};
    }
    read_ids_busy: coverpoint ids_busy {
      bins none = {0}; bins from_1_to_15 = {[1 : 15]}; bins all_16 = {16};
    }
    read_id_full: coverpoint id_at_limit {bins eight_on_one_id = {1};}
    writes_in_flight: coverpoint writes {
      bins none = {0}; bins from_1_to_7 = {[1 : 7]}; bins all_8 = {8};
    }
    read_address_stalled: coverpoint ar_stalled {bins held = {1};}
    write_address_stalled: coverpoint aw_stalled {bins held = {1};}
    write_data_stalled: coverpoint w_stalled {bins held = {1};}
    write_data_first: coverpoint data_before_address {bins data_before_address = {1};}
    read_beats_interleaved: coverpoint interleaved {bins interleaved = {1};}
  endgroup

  function new();
    error_cg = new();
    port_cg  = new();
  endfunction
endclass

class att_job_coverage;
  int unsigned kv_format;
  bit out_bf16;
  bit partial;
  bit causal;
  bit append;
  bit fence;
  int unsigned rows;
  int unsigned heads;
  int unsigned dim;
  int unsigned page;
  int unsigned length;
  bit slice_start;
  bit unseen_row;
  bit nan_row;
  bit interleaved_heads;
  bit row_crosses_4k;
  bit far_pages;
  int unsigned token_count;
  int unsigned slice_start_at;
  int unsigned sequence_length;
  int unsigned v_scale_class;
  bit negative_scale;
  bit q_head_major;
  bit o_head_major;
  bit block_unseen;
  bit shared_page;
  bit [4:0] q_classes;
  bit [4:0] k_classes;
  bit [4:0] v_classes;
  bit [3:0] result_classes;
  bit [3:0] fp8_classes;

  // memory for the value classes, and the pages that earlier jobs read
  static mem_image image;
  int page_read[longint unsigned];

  covergroup job_cg;
    format: coverpoint kv_format {bins bf16 = {0}; bins e4m3 = {1}; bins e5m2 = {2};}
    output_format: coverpoint out_bf16 {bins fp32 = {0}; bins bf16 = {1};}
    mode: coverpoint partial {bins normalized = {0}; bins partial = {1};}
    mask: coverpoint causal {bins full = {0}; bins causal = {1};}
    append_flag: coverpoint append {bins off = {0}; bins on = {1};}
    fence_flag: coverpoint fence {bins off = {0}; bins on = {1};}
    row_count: coverpoint rows {
      bins one = {1}; bins from_2_to_7 = {[2 : 7]}; bins eight = {8}; bins from_9_to_15 = {[9 : 15]};
      bins sixteen = {16};
    }
    group_size: coverpoint heads {bins one = {1}; bins several = {[2 : 15]}; bins sixteen = {16};}
    head_dim: coverpoint dim {bins d64 = {64}; bins d128 = {128}; bins d256 = {256};}
    page_size: coverpoint page {
      bins p16 = {16}; bins p32 = {32}; bins p64 = {64}; bins p128 = {128}; bins p256 = {256};
    }
    slice_length: coverpoint length {
      bins one = {1};
      bins from_2_to_15 = {[2 : 15]};
      bins block = {16};
      bins block_plus_one = {17};
      bins from_18_to_256 = {[18 : 256]};
      bins above_256 = {[257 : $]};
    }
    offset_slice: coverpoint slice_start {bins from_zero = {0}; bins later = {1};}
    row_unseen: coverpoint unseen_row {bins unseen = {1};}
    row_nan: coverpoint nan_row {bins nan = {1};}
    heads_in_page: coverpoint interleaved_heads {bins alone = {0}; bins interleaved = {1};}
    crossing: coverpoint row_crosses_4k {bins crossing = {1};}
    far: coverpoint far_pages {bins near = {0}; bins far = {1};}
    token_count_point: coverpoint token_count {
      bins one = {1}; bins several = {[2 : 15]}; bins sixteen = {16};
    }
    slice_position: coverpoint slice_start_at {
      bins zero = {0}; bins near = {[16 : 4095]}; bins far = {[4096 : $]};
    }
    sequence_size: coverpoint sequence_length {
      bins up_to_256 = {[1 : 256]};
      bins up_to_4096 = {[257 : 4096]};
      bins up_to_2_19 = {[4097 : 524287]};
      bins above_2_19 = {[524288 : 1048575]};
    }
    v_scale_range: coverpoint v_scale_class {
      bins one = {0}; bins from_2_8_to_16 = {1}; bins below_2_8 = {2}; bins smallest_normal = {3};
    }
    scale_sign: coverpoint negative_scale {bins positive = {0}; bins negative = {1};}
    q_layout: coverpoint q_head_major {bins token_major = {0}; bins head_major = {1};}
    o_layout: coverpoint o_head_major {bins token_major = {0}; bins head_major = {1};}
    block_without_position: coverpoint block_unseen {bins unseen = {1};}
    page_shared: coverpoint shared_page {bins shared = {1};}
    q_values: coverpoint q_classes {
      wildcard bins nan = {5'b????1}; wildcard bins infinity = {5'b???1?};
      wildcard bins subnormal = {5'b??1??};
    }
    k_values: coverpoint k_classes {
      wildcard bins nan = {5'b????1}; wildcard bins infinity = {5'b???1?};
      wildcard bins subnormal = {5'b??1??}; wildcard bins largest = {5'b?1???};
    }
    v_values: coverpoint v_classes {
      wildcard bins nan = {5'b????1}; wildcard bins infinity = {5'b???1?};
      wildcard bins subnormal = {5'b??1??}; wildcard bins largest = {5'b?1???};
    }
    results: coverpoint result_classes {
      wildcard bins nan = {4'b???1}; wildcard bins infinity = {4'b??1?};
      wildcard bins subnormal = {4'b?1??}; wildcard bins zero = {4'b1???};
    }
    format_by_output: cross format, output_format;
    format_by_mode: cross format, mode;
    fp8_values: coverpoint fp8_classes {
      wildcard bins e4m3_nan = {4'b???1}; wildcard bins e5m2_infinity = {4'b??1?};
      wildcard bins e4m3_subnormal = {4'b?1??}; wildcard bins e5m2_subnormal = {4'b1???};
    }
    mask_by_tokens: cross mask, token_count_point;
    mask_by_slice: cross mask, offset_slice;
    format_by_v_scale: cross format, v_scale_range;
    format_by_dim: cross format, head_dim;
    mask_by_mode: cross mask, mode;
    dim_by_page: cross head_dim, page_size;
  endgroup

  function new();
    job_cg = new();
  endfunction

  function void sample(att_job j);
    kv_format = j.kv_format;
    out_bf16 = j.out_bf16;
    partial = j.partial;
    causal = j.causal;
    append = j.append;
    fence = j.fence;
    rows = j.rows();
    heads = j.heads;
    dim = j.dim();
    page = j.page_size();
    length = j.length;
    slice_start = j.start != 0;
    unseen_row = 0;
    nan_row = 0;
    foreach (j.row_seen[r]) if (!j.row_seen[r]) unseen_row = 1;
    foreach (j.row_nan[r]) if (j.row_nan[r]) nan_row = 1;
    interleaved_heads = j.token_stride >= 2 * j.row_bytes();
    row_crosses_4k = j.crosses_4k;
    far_pages = j.far_pages;
    token_count = j.tokens;
    slice_start_at = j.start;
    sequence_length = j.lseq;
    if (j.v_scale == 32'h3F80_0000) v_scale_class = 0;
    else if (j.v_scale[30:0] == 31'h0080_0000) v_scale_class = 3;
    else if (j.v_scale[30:23] < 8'd119) v_scale_class = 2;
    else v_scale_class = 1;
    negative_scale = j.scale[31];
    q_head_major = j.q_head_stride > j.q_token_stride;
    o_head_major = j.o_head_stride > j.o_token_stride;
    block_unseen = 0;
    for (int unsigned r = 0; r < j.rows() && j.causal; r++) begin
      for (int unsigned b = 0; b < j.blocks(); b++)
      if (!j.sees(r, j.start + 16 * b)) block_unseen = 1;
    end
    scan_values(j);
    job_cg.sample();
  endfunction

  // bit 0 NaN, 1 infinity, 2 subnormal, 3 largest finite
  static function bit [4:0] classify(bit [15:0] code, kv_format_e format);
    case (format)
      KV_BF16: begin
        return {1'b0, code[14:0] == 15'h7F7F, code[14:7] == 0 && code[6:0] != 0,
                code[14:7] == 8'hFF && code[6:0] == 0, code[14:7] == 8'hFF && code[6:0] != 0};
      end
      KV_E4M3: return {1'b0, code[6:0] == 7'h7E, code[6:3] == 0 && code[2:0] != 0, 1'b0,
                       code[6:0] == 7'h7F};
      default: return {1'b0, code[6:0] == 7'h7B, code[6:2] == 0 && code[1:0] != 0,
                       code[6:0] == 7'h7C, code[6:2] == 5'h1F && code[1:0] != 0};
    endcase
  endfunction

  static function bit [15:0] code_at(longint unsigned row, int unsigned index, kv_format_e format);
    if (format == KV_BF16) return {image.get(row + 2 * index + 1), image.get(row + 2 * index)};
    return {8'h0, image.get(row + index)};
  endfunction

  function void scan_values(att_job j);
    q_classes = 0;
    k_classes = 0;
    v_classes = 0;
    result_classes = 0;
    fp8_classes = 0;
    shared_page = 0;
    if (image == null) return;
    for (int unsigned r = 0; r < j.rows(); r++)
    for (int unsigned d = 0; d < j.dim(); d++)
    q_classes |= classify(code_at(j.q_row_address(r), d, KV_BF16), KV_BF16);
    for (int unsigned t = j.start; t < j.start + j.length; t++) begin
      longint unsigned k_row;
      longint unsigned v_row;
      if (j.is_appended(t)) begin
        k_row = j.new_row_address(0, t - (j.lseq - j.tokens));
        v_row = j.new_row_address(1, t - (j.lseq - j.tokens));
      end else begin
        longint unsigned offset;
        offset = longint'(image.get32(j.table_base + 4 * (t / j.page_size()))) * j.page_stride +
            longint'(t % j.page_size()) * j.token_stride;
        k_row = j.k_base + offset;
        v_row = j.v_base + offset;
      end
      for (int unsigned d = 0; d < j.dim(); d++) begin
        k_classes |= classify(code_at(k_row, d, j.kv_format), j.kv_format);
        v_classes |= classify(code_at(v_row, d, j.kv_format), j.kv_format);
      end
    end

    // NaN, infinity and subnormals of the FP8 formats, in K or V
    if (j.kv_format == KV_E4M3) begin
      fp8_classes[0] = k_classes[0] | v_classes[0];
      fp8_classes[2] = k_classes[2] | v_classes[2];
    end
    if (j.kv_format == KV_E5M2) begin
      fp8_classes[1] = k_classes[1] | v_classes[1];
      fp8_classes[3] = k_classes[2] | v_classes[2];
    end

    // pages are known by their K address, so that two heads of one page
    // count apart
    for (int unsigned entry = j.first_page(); entry <= j.last_page(); entry++) begin
      longint unsigned key;
      key = j.k_base + longint'(image.get32(j.table_base + 4 * entry)) * j.page_stride;
      if (page_read.exists(key) && page_read[key] != j.number) shared_page = 1;
      else page_read[key] = j.number;
    end

    // results: bit 0 NaN, 1 infinity, 2 subnormal, 3 zero
    foreach (j.expected_o[i]) begin
      bit [31:0] value;
      value = j.out_bf16 ? {j.expected_o[i][15:0], 16'h0} : j.expected_o[i];
      if (value[30:23] == 8'hFF && value[22:0] != 0) result_classes[0] = 1;
      if (value[30:23] == 8'hFF && value[22:0] == 0) result_classes[1] = 1;
      if (value[30:23] == 0 && value[22:0] != 0) result_classes[2] = 1;
      if (value[30:0] == 0) result_classes[3] = 1;
    end
  endfunction
endclass

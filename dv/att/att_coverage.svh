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
    format_by_output: cross format, output_format, mode;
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
    job_cg.sample();
  endfunction
endclass

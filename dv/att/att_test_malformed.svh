// each validation code behind a good job and ahead of another: an error
// record, the halt, nothing of the job read or written, and the resume
class att_test_malformed extends att_test_base;
  localparam longint unsigned Top = 64'h1_0000_0000_0000;

  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  function att_job good(bit partial = 0, int unsigned heads = 0);
    att_job j;
    if (heads == 0) heads = $urandom_range(1, 4);
    j = e.builder.create(kv_format_e'($urandom_range(2)), 0, heads, 1,
                         20 + $urandom_range(20), 0, 20, 1);
    j.partial = partial;
    e.builder.place(j);
    return j;
  endfunction

  // the fault, and the code it should give
  function att_job bad(int variant, output bit [7:0] code, ref longint unsigned rows[$][2]);
    att_job j;
    code = 8'h02;
    if (variant == 14 || variant == 27) begin
      j = e.builder.create(kv_format_e'($urandom_range(2)), 0, 1, variant == 14 ? 1 : 2,
                           variant == 14 ? 1 : 17, variant == 14 ? 0 : 16, 1, 1);
      j.append = variant == 14;
      j.causal = variant == 27;
      e.builder.place(j);
    end else j = good(variant inside {7, 25}, variant == 25 ? 8 : 0);
    rows.delete();
    for (int unsigned t = j.start; t < j.start + j.length; t++) begin
      for (int is_v = 0; is_v < 2; is_v++) begin
        longint unsigned row;
        row = att_ref_model::kv_row_address(j, e.image, is_v, t);
        rows.push_back('{row, row + j.row_bytes()});
      end
    end
    case (variant)
      0: j.word_flip[0] = 32'h0000_0008;
      1: j.word_flip[1] = 32'h0000_0080;
      2: j.word_flip[7] = 32'h0000_0001;
      3: j.word_flip[31] = 32'h8000_0000;
      4: j.word_flip[0] = 32'(j.kv_format ^ 2'd3);
      5: j.word_flip[1] = 32'(j.d_code ^ 2'd3) << 16;
      6: j.word_flip[1] = 32'(j.p_code ^ 3'd5) << 20;
      7: j.out_bf16 = 1;
      8: j.word_flip[11] = 32'h0001_0000;
      9: begin
        j.word_flip[1] = 32'(j.heads);
        code = 8'h01;
      end
      10: begin
        j.word_flip[1] = 32'(j.tokens ^ 17) << 8;
        code = 8'h01;
      end
      11: begin
        j.word_flip[1] = 32'(j.heads ^ 6) | 32'(j.tokens ^ 3) << 8;
        code = 8'h01;
      end
      12: begin
        j.word_flip[2] = 32'(j.lseq);
        code = 8'h01;
      end
      13: begin
        j.word_flip[4] = 32'(j.length);
        code = 8'h01;
      end
      14: begin
        // review case A4: two new tokens in a sequence of one
        j.word_flip[1] = 32'(1 ^ 2) << 8;
        code = 8'h01;
      end
      15: begin
        j.word_flip[3] = 32'h8;
        code = 8'h01;
      end
      16: begin
        j.word_flip[3] = 32'((j.lseq + 15) / 16 * 16);
        code = 8'h01;
      end
      17: begin
        j.k_base += 16;
        code = 8'h03;
      end
      18: begin
        j.token_stride = j.row_bytes() - 32;
        code = 8'h03;
      end
      19: begin
        j.table_base += 2;
        code = 8'h03;
      end
      20: begin
        j.o_head_stride += 8;
        code = 8'h03;
      end
      21: begin
        j.append = 1;
        j.new_k_base = e.builder.allocator.allocate(1024);
        j.new_v_base = e.builder.allocator.allocate(1024);
        j.new_stride = j.row_bytes() - 32;
        code = 8'h03;
      end
      22: begin
        j.q_base = Top - 64;
        code = 8'h04;
      end
      23: begin
        j.o_base = Top - 4 * j.dim() + 32;
        code = 8'h04;
      end
      24: begin
        j.table_base = Top - 4;
        code = 8'h04;
      end
      25: begin
        // statistics of eight rows from the last beat below 2^48
        j.stats_base = Top - 32;
        code = 8'h04;
      end
      26: begin
        j.append = 1;
        j.new_k_base = Top - 32;
        j.new_v_base = e.builder.allocator.allocate(1024);
        j.new_stride = j.row_bytes();
        code = 8'h04;
      end
      27: begin
        code = 8'h05;
      end
      default: begin
        j.word_flip[0] = 32'h8000_0000;
        j.word_flip[1] = 32'(j.heads);
      end
    endcase
    return j;
  endfunction

  virtual task body();
    e.setup_ring(3);
    for (int variant = 0; variant < 29; variant++) begin
      att_job jobs[$];
      att_job faulty;
      bit [7:0] code;
      longint unsigned allowed[$][2];
      longint unsigned rows[$][2];
      jobs.push_back(good());
      faulty = bad(variant, code, rows);
      jobs.push_back(faulty);
      jobs.push_back(good($urandom_range(1)));
      if (att_ref_model::validate_job(faulty) != code)
        tb_error($sformatf(
                 "model gives code %h for fault %0d, expected %h",
                 att_ref_model::validate_job(faulty),
                 variant,
                 code
                 ));
      e.submit(jobs, 0);
      e.board.snapshot();
      e.ring_doorbell();
      e.wait_done();
      e.board.check_no_access(rows, faulty.submit_cycle, $sformatf("malformed job %0d", faulty.number));
      allowed.push_back('{e.comp_base, e.comp_base + 32 * e.ring_entries});
      foreach (jobs[i]) begin
        longint unsigned ranges[$][2];
        if (jobs[i] == faulty) continue;
        e.board.write_ranges(jobs[i], ranges);
        foreach (ranges[r]) allowed.push_back(ranges[r]);
      end
      e.board.check_changes(allowed, $sformatf("around the descriptor with fault %0d", variant));
    end
  endtask
endclass

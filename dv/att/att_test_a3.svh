// review case A3 after jobs that leave NaNs and large values behind
class att_test_a3 extends att_test_base;
  function new(att_env e, string name);
    super.new(e, name);
  endfunction

  // every row sees position 0, whose V row is NaN in even dimensions and
  // 2^39 (or the format's largest value) in odd ones; K is zero so that
  // position 0 carries full weight
  function att_job dirty(kv_format_e format);
    att_job j;
    longint unsigned row;
    bit [15:0] big_code;
    bit [15:0] nan_code;
    j = e.builder.create(format, 0, 2, 8, 32, 0, 32);
    j.partial = 1;
    e.builder.place(j);
    case (format)
      KV_BF16: begin
        big_code = 16'h5300;
        nan_code = 16'h7FC1;
      end
      KV_E4M3: begin
        big_code = 16'h007E;
        nan_code = 16'h007F;
      end
      default: begin
        big_code = 16'h007B;
        nan_code = 16'h007D;
      end
    endcase
    for (int unsigned t = 0; t < j.length; t++) begin
      row = att_ref_model::kv_row_address(j, e.image, 0, t);
      for (int unsigned d = 0; d < j.dim(); d++) e.builder.set_element(format, row, d, 16'h0000);
    end
    row = att_ref_model::kv_row_address(j, e.image, 1, 0);
    for (int unsigned d = 0; d < j.dim(); d++)
    e.builder.set_element(format, row, d, d % 2 ? big_code : nan_code);
    j.v_scale = format == KV_BF16 ? 32'h3F80_0000 : 32'h4F80_0000;
    tb_info(j.describe());
    return j;
  endfunction

  function att_job unseen(kv_format_e format);
    att_job j;
    j = e.builder.create(format, 0, 2, 8, 4100, 4096, 4);
    j.partial = 1;
    j.causal = 1;
    e.builder.place(j);
    tb_info(j.describe());
    return j;
  endfunction

  // the model's view of the earlier jobs, so that a wrong test set-up shows
  function void check_dirty(att_job j);
    for (int unsigned r = 0; r < j.rows(); r++) begin
      bit any_nan;
      bit any_large;
      any_nan   = 0;
      any_large = 0;
      for (int unsigned d = 0; d < j.dim(); d++) begin
        bit [31:0] value;
        value = j.expected_o[r*j.dim()+d];
        if (att_fp32::is_nan(value)) any_nan = 1;
        else if (value[30:23] >= 8'd127 + 8'd30) any_large = 1;
      end
      if (!any_nan || !any_large)
        tb_error($sformatf("job %0d row %0d leaves no NaN or no large value", j.number, r));
    end
  endfunction

  function void check_unseen(att_job j);
    tb_info($sformatf("job %0d: rows 0 to 7 see no position", j.number));
    for (int unsigned r = 0; r < j.rows(); r++) begin
      bit sees_any;
      sees_any = 0;
      for (int unsigned t = j.start; t < j.start + j.length; t++) if (j.sees(r, t)) sees_any = 1;
      if (sees_any != (j.token_of(r) >= 4))
        tb_error($sformatf("row %0d of the A3 job %s positions", r, sees_any ? "sees" : "sees no"));
      if (sees_any) continue;
      for (int unsigned d = 0; d < j.dim(); d++)
      if (e.board.read_output(j, r, d) != 32'h0) begin
        tb_error($sformatf("unseen row %0d has O(%0d) = %h", r, d, e.board.read_output(j, r, d)));
        break;
      end
      if (e.image.get32(
              j.stats_address(r)
          ) != 32'hFF80_0000 || e.image.get32(
              j.stats_address(r) + 4
          ) != 32'h0)
        tb_error($sformatf(
                 "unseen row %0d has (m, l) = (%h, %h)",
                 r,
                 e.image.get32(
                     j.stats_address(r)
                 ),
                 e.image.get32(
                     j.stats_address(r) + 4
                 )
                 ));
    end
  endfunction

  virtual task body();
    att_job jobs[$];
    att_job earlier[$];
    att_job later[$];
    e.setup_ring(3);
    earlier.push_back(dirty(KV_BF16));
    earlier.push_back(dirty(KV_E4M3));
    later.push_back(unseen(KV_BF16));
    earlier.push_back(dirty(KV_E5M2));
    later.push_back(unseen(KV_E4M3));
    later.push_back(unseen(KV_E5M2));
    jobs = '{earlier[0], earlier[1], later[0], earlier[2], later[1], later[2]};
    e.submit(jobs);
    foreach (earlier[i]) check_dirty(earlier[i]);
    e.wait_done();
    foreach (later[i]) check_unseen(later[i]);
  endtask
endclass

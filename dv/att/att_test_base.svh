class att_test_base;
  att_env e;
  string name;
  memory_profile profile;

  function new(att_env e, string name);
    this.e = e;
    this.name = name;
  endfunction

  // every channel stalls and read data of different IDs come back in any
  // order, unless a test sets its own timing
  virtual function void configure();
    random_profile();
  endfunction

  virtual task body();
  endtask

  virtual task run();
    configure();
    e.start();
    e.reset_dut();
    e.expect_reg(REG_ID, ID_VALUE);
    e.expect_reg(REG_STATUS, 0);
    e.expect_reg(REG_RING_HEAD, 0);
    body();
    e.finish();
  endtask

  function void random_profile();
    profile = new();
    if (!profile.randomize()) tb_error("memory profile randomization failed");
    if (profile.arready_stall == 0) profile.arready_stall = $urandom_range(15, 2);
    if (profile.rvalid_stall == 0) profile.rvalid_stall = $urandom_range(15, 2);
    if (profile.awready_stall == 0) profile.awready_stall = $urandom_range(15, 2);
    if (profile.wready_stall == 0) profile.wready_stall = $urandom_range(15, 2);
    if (profile.bvalid_stall == 0) profile.bvalid_stall = $urandom_range(15, 2);
    profile.reorder = 1;
    profile.apply(e.memory);
    tb_info(profile.describe());
  endfunction

  // a job over the main path's fields, placed and filled
  function att_job random_job(int unsigned max_length, bit allow_special = 1,
                              att_sequence kv_sequence = null);
    att_job j;
    j = new();
    j.max_length = max_length;
    j.allow_special = allow_special;
    j.hold_fields();
    if (kv_sequence != null) begin
      j.format_dist_c.constraint_mode(0);
      j.page_dist_c.constraint_mode(0);
      j.heads_in_page_dist_c.constraint_mode(0);
      if (!j.randomize() with {
            kv_format == kv_sequence.cache.kv_format;
            d_code == kv_sequence.cache.d_code;
            p_code == kv_sequence.cache.p_code;
            heads_in_page == kv_sequence.cache.heads_in_page;
            head_index == kv_sequence.head;
          })
        tb_error("job randomization failed");
    end else if (!j.randomize()) tb_error("job randomization failed");
    e.builder.place_random(j, kv_sequence);
    return j;
  endfunction
endclass

class test_constrained extends test_base;
  bit [3:0] inputs;
  bit [4:0] outputs = 5'b11111;
  int unsigned max_dimension;
  longint unsigned max_macs;
  int rounds;
  bit inject_errors;
  longint cycle_limit;
  memory_profile profile;

  // switches that hold one field, for narrowing a failure by hand
  int hold_transpose = -1;
  int hold_epilogue = -1;
  int hold_fence = -1;
  int hold_a_stride = -1;
  int hold_b_stride = -1;
  int hold_c_stride = -1;
  int hold_placement = -1;
  int hold_values = -1;
  int jobs_per_round;

  // a case file replays fixed jobs, errors and memory profile
  typedef struct {
    int index;
    access_phase_e phase;
    bit [1:0] resp;
  } case_error_t;
  string case_file;
  job case_jobs[$][$];
  case_error_t case_errors[$];

  function new(env e, string name, bit [3:0] inputs, int unsigned max_dimension,
               longint unsigned max_macs, int rounds, bit inject_errors,
               longint cycle_limit = 2_000_000, string case_file = "");
    super.new(e, name);
    this.inputs = inputs;
    this.max_dimension = max_dimension;
    this.max_macs = max_macs;
    this.rounds = rounds;
    this.inject_errors = inject_errors;
    this.cycle_limit = cycle_limit;
    this.case_file = case_file;
  endfunction

  virtual function void configure();
    watchdog_limit = cycle_limit;
    profile = new();
    if (!profile.randomize()) tb_error("memory profile randomization failed");
    void'($value$plusargs("INPUTS=%d", inputs));
    void'($value$plusargs("OUTPUTS=%d", outputs));
    void'($value$plusargs("TRANSPOSE=%d", hold_transpose));
    void'($value$plusargs("EPILOGUE=%d", hold_epilogue));
    void'($value$plusargs("FENCE=%d", hold_fence));
    void'($value$plusargs("A_STRIDE=%d", hold_a_stride));
    void'($value$plusargs("B_STRIDE=%d", hold_b_stride));
    void'($value$plusargs("C_STRIDE=%d", hold_c_stride));
    void'($value$plusargs("PLACEMENT=%d", hold_placement));
    void'($value$plusargs("VALUES=%d", hold_values));
    void'($value$plusargs("MAX_DIMENSION=%d", max_dimension));
    void'($value$plusargs("ROUNDS=%d", rounds));
    jobs_per_round = 0;
    void'($value$plusargs("JOBS=%d", jobs_per_round));
    if (case_file != "") read_case();
    profile.apply(e.memory);
    tb_info(profile.describe());
    tb_info($sformatf(
            "profile %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
            profile.read_latency,
            profile.read_jitter,
            profile.write_latency,
            profile.write_jitter,
            profile.arready_stall,
            profile.rvalid_stall,
            profile.awready_stall,
            profile.wready_stall,
            profile.bvalid_stall,
            profile.reorder,
            profile.interleave
            ));
  endfunction

  function job draw(bit [3:0] allowed_inputs);
    job j;
    j = new();
    j.allowed_inputs = allowed_inputs;
    j.allowed_outputs = outputs;
    j.max_dimension = max_dimension;
    j.max_macs = max_macs;
    if (hold_transpose >= 0) begin
      j.transpose_c.constraint_mode(0);
      j.transpose_a.rand_mode(0);
      j.transpose_b.rand_mode(0);
      j.transpose_a = hold_transpose[0];
      j.transpose_b = hold_transpose[1];
    end
    if (hold_epilogue >= 0) begin
      j.epilogue_c.constraint_mode(0);
      j.relu.rand_mode(0);
      j.c_input.rand_mode(0);
      j.column_scale.rand_mode(0);
      j.bias.rand_mode(0);
      {j.bias, j.column_scale, j.c_input, j.relu} = hold_epilogue[3:0];
    end
    if (hold_fence >= 0) begin
      j.fence_c.constraint_mode(0);
      j.fence.rand_mode(0);
      j.fence = hold_fence[0];
    end
    if (hold_a_stride >= 0) begin
      j.a_stride_c.constraint_mode(0);
      j.a_stride_kind.rand_mode(0);
      j.a_stride_kind = stride_kind_e'(hold_a_stride);
    end
    if (hold_b_stride >= 0) begin
      j.b_stride_c.constraint_mode(0);
      j.b_stride_kind.rand_mode(0);
      j.b_stride_kind = stride_kind_e'(hold_b_stride);
    end
    if (hold_c_stride >= 0) begin
      j.c_stride_c.constraint_mode(0);
      j.c_stride_kind.rand_mode(0);
      j.c_stride_kind = stride_kind_e'(hold_c_stride);
    end
    if (hold_placement >= 0) begin
      j.placement_c.constraint_mode(0);
      j.a_placement.rand_mode(0);
      j.b_placement.rand_mode(0);
      j.c_placement.rand_mode(0);
      j.a_placement = placement_e'(hold_placement);
      j.b_placement = placement_e'(hold_placement);
      j.c_placement = placement_e'(hold_placement);
    end
    if (hold_values >= 0) begin
      j.value_c.constraint_mode(0);
      j.value_mix.rand_mode(0);
      j.value_mix = value_mix_e'(hold_values);
    end
    if (!j.randomize()) tb_error("job randomization failed");
    e.builder.place_random(j);
    return j;
  endfunction

  virtual task body();
    int start;
    e.setup_ring(case_file != "" ? 4 : $urandom_range(2, 4));
    start = $urandom_range(13);
    for (int round = 0; round < rounds; round++) begin
      job jobs[$];
      int count;
      int target;
      access_phase_e phase;
      bit [1:0] resp;
      int unsigned hits;
      int unsigned errors;

      // the error rounds walk through every access kind and both responses
      phase = access_phase_e'((start + round) % 7);
      resp  = ((start + round) / 7) % 2 ? 2'b11 : 2'b10;
      if (case_file != "") begin
        foreach (case_jobs[round][i]) begin
          e.builder.place_random(case_jobs[round][i]);
          jobs.push_back(case_jobs[round][i]);
        end
        target = case_errors[round].index;
        phase  = case_errors[round].phase;
        resp   = case_errors[round].resp;
      end else begin
        count = $urandom_range(1, e.ring_entries - 1);
        if (jobs_per_round > 0 && jobs_per_round < e.ring_entries) count = jobs_per_round;
        target = inject_errors ? $urandom_range(count - 1) : -1;
        for (int i = 0; i < count; i++) begin
          job j;
          if (i == target && phase == PHASE_SCALE_READ) j = draw(4'b1000);
          else j = draw(inputs);
          if (i == target && phase == PHASE_VECTOR_READ && !j.column_scale && !j.bias) begin
            j.column_scale = 1;
            e.builder.place(j);
          end
          if (i == target && phase == PHASE_C_INPUT_READ && !j.c_input) j.c_input = 1;
          jobs.push_back(j);
        end
      end
      if (target >= 0) inject(jobs[target], (e.tail + target) % e.ring_entries, phase, resp);
      hits   = e.memory.error_hits;
      errors = e.errors_seen;
      e.submit(jobs, 0);
      tb_info("round");
      foreach (jobs[i]) begin
        tb_info(case_line(jobs[i]));
        if (i == target) tb_info($sformatf("error %0d %0d", phase, resp));
        tb_info($sformatf("# %s values %s", jobs[i].describe(), jobs[i].value_mix.name()));
      end
      e.ring_doorbell();
      e.wait_done();
      if (target >= 0) begin
        if (e.memory.error_hits == hits)
          tb_error($sformatf("round %0d: the error was never hit", round));
        if (e.errors_seen != errors + 1)
          tb_error($sformatf(
                   "round %0d: %0d error records, expected 1", round, e.errors_seen - errors));
        else if (e.last_error_resp != resp)
          tb_error(
              $sformatf(
              "round %0d: ERROR_INFO response %0d, expected %0d", round, e.last_error_resp, resp));
        e.memory.clear_errors();
      end
    end
  endtask

  // one byte that the job must read or write, in the given stream
  function void inject(job j, int unsigned index, access_phase_e phase, bit [1:0] resp);
    longint unsigned addr;
    case (phase)
      PHASE_DESCRIPTOR_READ: begin
        addr = e.ring_base + 64 * longint'(index) + $urandom_range(63);
        j.expected_code = 8'h10;
      end
      PHASE_OPERAND_READ: begin
        if ($urandom_range(1))
          addr = j.a_base + $urandom_range(
              j.a_rows() - 1
          ) * j.a_stride + $urandom_range(
              j.a_row_bytes() - 1
          );
        else
          addr = j.b_base + $urandom_range(
              j.b_rows() - 1
          ) * j.b_stride + $urandom_range(
              j.b_row_bytes() - 1
          );
        j.expected_code = 8'h11;
      end
      PHASE_SCALE_READ: begin
        if ($urandom_range(1)) addr = j.a_scale_base + $urandom_range(j.groups() * j.m - 1);
        else addr = j.b_scale_base + $urandom_range(j.groups() * j.n - 1);
        j.expected_code = 8'h12;
      end
      PHASE_VECTOR_READ: begin
        if (j.column_scale) addr = j.column_scale_base + $urandom_range(4 * j.n - 1);
        else addr = j.bias_base + $urandom_range(4 * j.n - 1);
        j.expected_code = 8'h13;
      end
      PHASE_C_INPUT_READ: begin
        addr = j.c_address($urandom_range(j.m - 1), $urandom_range(j.n - 1));
        j.expected_code = 8'h14;
      end
      PHASE_C_WRITE: begin
        addr = j.c_address($urandom_range(j.m - 1), $urandom_range(j.n - 1));
        j.expected_code = 8'h15;
      end
      default: begin
        // a failed record leaves its slot as it was, so the record of the
        // previous pass around the ring is cleared first
        addr = e.comp_base + 32 * longint'(index) + $urandom_range(31);
        e.image.fill_value(e.comp_base + 32 * longint'(index), 32, 8'h00);
        j.expected_code = 8'hFF;
      end
    endcase
    e.memory.add_error(addr, addr, phase == PHASE_C_WRITE || phase == PHASE_RECORD_WRITE, resp);
    tb_info($sformatf("# error %0d on job %0d, %s at %h", resp, j.number, phase.name(), addr));
  endfunction

  // lines of a case file, as the log prints them:
  //   profile READ JITTER WRITE JITTER AR R AW W B REORDER INTERLEAVE
  //   round
  //   job M N K IN OUT TA TB RELU CIN CS BIAS FENCE SA SB SC OA OB OC VALUES
  //   error PHASE RESP (on the job above)
  // SA, SB and SC are strides in bytes, OA, OB and OC the offsets of the
  // bases in their 4 KiB pages (-1 leaves the base to the builder)
  function void read_case();
    int file;
    string line;
    string keyword;
    job round_jobs[$];
    case_error_t round_error;
    bit in_round;
    file = $fopen(case_file, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot read case file %s", case_file));
      return;
    end
    in_round = 0;
    round_error.index = -1;
    while ($fgets(
        line, file
    ) > 0) begin
      if ($sscanf(line, "%s", keyword) != 1 || keyword[0] == "#") continue;
      case (keyword)
        "profile": begin
          int values[$];
          if (!scan_numbers(line, 11, values)) begin
            tb_error($sformatf("bad profile line in %s: %s", case_file, line));
            continue;
          end
          profile.read_latency = values[0];
          profile.read_jitter = values[1];
          profile.write_latency = values[2];
          profile.write_jitter = values[3];
          profile.arready_stall = values[4];
          profile.rvalid_stall = values[5];
          profile.awready_stall = values[6];
          profile.wready_stall = values[7];
          profile.bvalid_stall = values[8];
          profile.reorder = values[9][0];
          profile.interleave = values[10][0];
        end
        "round": begin
          if (in_round) push_round(round_jobs, round_error);
          round_jobs.delete();
          round_error.index = -1;
          in_round = 1;
        end
        "job": begin
          job j;
          if (!in_round) tb_error($sformatf("job before the first round in %s", case_file));
          j = case_job(line);
          if (j != null) round_jobs.push_back(j);
        end
        "error": begin
          int values[$];
          bit good;

          // at most one error a round, of a known access kind and response
          good = scan_numbers(line, 2, values) && round_jobs.size() > 0 && round_error.index < 0;
          if (good) good = values[0] inside {[0 : 6]} && values[1] inside {2, 3};
          if (!good) begin
            tb_error($sformatf("bad error line in %s: %s", case_file, line));
            continue;
          end
          round_error.index = round_jobs.size() - 1;
          round_error.phase = access_phase_e'(values[0]);
          round_error.resp  = 2'(values[1]);
        end
        default: tb_error($sformatf("unknown line in %s: %s", case_file, line));
      endcase
    end
    if (in_round) push_round(round_jobs, round_error);
    $fclose(file);
    if (case_jobs.size() == 0) tb_error($sformatf("no round in %s", case_file));
    rounds = case_jobs.size();
  endfunction

  function void push_round(job round_jobs[$], case_error_t round_error);
    if (round_jobs.size() == 0) tb_error($sformatf("round without jobs in %s", case_file));
    case_jobs.push_back(round_jobs);
    case_errors.push_back(round_error);
  endfunction

  // the numbers after the keyword, which must be exactly count
  function bit scan_numbers(string line, int count, output int values[$]);
    int start;
    int value;
    string word;
    bit first_word;
    values = {};
    start = -1;
    first_word = 1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i < line.len() && !(line[i] inside {" ", "\t", "\n", "\r"})) begin
        if (start < 0) start = i;
      end else if (start >= 0) begin
        if (!first_word) begin
          word = line.substr(start, i - 1);
          if ($sscanf(word, "%d", value) != 1 || $sformatf("%0d", value) != word) return 0;
          values.push_back(value);
        end
        first_word = 0;
        start = -1;
      end
    end
    return values.size() == count;
  endfunction

  function job case_job(string line);
    job j;
    int values[$];
    if (!scan_numbers(line, 19, values)) begin
      tb_error($sformatf("bad job line in %s: %s", case_file, line));
      return null;
    end
    j = new();
    j.m = values[0];
    j.n = values[1];
    j.k = values[2];
    j.in_format = 3'(values[3]);
    j.out_format = 3'(values[4]);
    j.transpose_a = values[5][0];
    j.transpose_b = values[6][0];
    j.relu = values[7][0];
    j.c_input = values[8][0];
    j.column_scale = values[9][0];
    j.bias = values[10][0];
    j.fence = values[11][0];
    j.a_stride = values[12];
    j.b_stride = values[13];
    j.c_stride = values[14];
    j.a_page_offset = values[15];
    j.b_page_offset = values[16];
    j.c_page_offset = values[17];
    j.value_mix = value_mix_e'(values[18]);
    j.replay = 1;

    // the builder sizes each region from its stride before placing it
    if (j.a_stride == 0 || j.b_stride == 0 || j.c_stride == 0)
      tb_error($sformatf("zero stride in %s: %s", case_file, line));
    return j;
  endfunction

  function string case_line(job j);
    return $sformatf(
        "job %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        j.m,
        j.n,
        j.k,
        j.in_format,
        j.out_format,
        j.transpose_a,
        j.transpose_b,
        j.relu,
        j.c_input,
        j.column_scale,
        j.bias,
        j.fence,
        j.a_stride,
        j.b_stride,
        j.c_stride,
        j.a_base % 4096,
        j.b_base % 4096,
        j.c_base % 4096,
        j.value_mix
    );
  endfunction
endclass

class random_tests;
  static function test_base create(string name, env e);
    test_constrained t;
    string folder;
    case (name)
      "random_int8": t = new(e, name, 4'b0001, 160, 800_000, 4, 0);
      "random_fp8": t = new(e, name, 4'b0110, 160, 800_000, 4, 0);
      "random_mxfp4": t = new(e, name, 4'b1000, 160, 800_000, 4, 0);
      "random_mixed": t = new(e, name, 4'b1111, 160, 800_000, 4, 0);
      "random_errors": t = new(e, name, 4'b1111, 96, 200_000, 7, 1);
      "random_long": t = new(e, name, 4'b1111, 400, 12_000_000, 8, 0, 20_000_000);
      "random_errors_long": t = new(e, name, 4'b1111, 200, 2_000_000, 14, 1, 20_000_000);
      default: begin
        // case_NAME replays CASES/NAME.case
        if (name.len() < 6 || name.substr(0, 4) != "case_") return null;
        folder = "dv/tests/cases";
        void'($value$plusargs("CASES=%s", folder));
        t = new(
            e,
            name,
            4'b1111,
            0,
            0,
            0,
            0,
            20_000_000,
            {
              folder, "/", name.substr(5, name.len() - 1), ".case"
            }
        );
      end
    endcase
    return t;
  endfunction
endclass

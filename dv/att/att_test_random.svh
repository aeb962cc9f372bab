// constrained-random jobs over the main path's fields, in batches
class att_test_random extends att_test_base;
  int rounds;
  int jobs_per_round;
  int unsigned max_length;
  bit allow_append;

  function new(att_env e, string name, int rounds, int jobs_per_round, int unsigned max_length,
               bit allow_append = 0);
    super.new(e, name);
    this.rounds = rounds;
    this.jobs_per_round = jobs_per_round;
    this.max_length = max_length;
    this.allow_append = allow_append;
  endfunction

  virtual function void configure();
    super.configure();
    void'($value$plusargs("ROUNDS=%d", rounds));
    void'($value$plusargs("MAX_LENGTH=%d", max_length));
    watchdog_limit = 20_000_000;
  endfunction

  virtual task body();
    e.setup_ring(4);
    for (int round = 0; round < rounds; round++) begin
      att_job jobs[$];
      for (int i = 0; i < jobs_per_round; i++) begin
        att_job j;
        j = new();
        j.max_length = max_length;
        j.allow_append = allow_append;
        j.hold_fields();
        if (!j.randomize()) tb_error("job randomization failed");
        e.builder.place_random(j);
        tb_info(j.describe());
        jobs.push_back(j);
      end
      e.submit(jobs);
      e.wait_done();
      if (e.head != e.tail) break;
    end
  endtask
endclass

// every descriptor field at random: slices far into a sequence of up to
// 2^20 - 1 positions, unused bases and strides left at random, and append
// when the test allows it
class att_field_job extends att_job;
  rand bit far_position;

  constraint far_dist_c {
    far_position dist {
      0 := 5,
      1 := 1
    };
  }

  // positions move as a whole, so causal masks and appended rows keep their
  // place relative to Lseq
  function void post_randomize();
    int unsigned room;
    super.post_randomize();
    if (!far_position) return;
    room = (32'hF_FFFF - lseq) / 16;
    if (page_size() < 64) room = room < 4096 ? room : 4096;
    shift(16 * $urandom_range(room));
  endfunction

  function void shift(int unsigned positions);
    start += positions;
    lseq  += positions;
  endfunction
endclass

class att_test_random_fields extends att_test_random;
  function new(att_env e, string name, int rounds, int jobs_per_round, int unsigned max_length,
               bit allow_append);
    super.new(e, name, rounds, jobs_per_round, max_length, allow_append);
  endfunction

  virtual task body();
    e.setup_ring(4);
    for (int round = 0; round < rounds; round++) begin
      att_job jobs[$];
      for (int i = 0; i < jobs_per_round; i++) begin
        att_field_job j;
        j = new();
        j.max_length = max_length;
        j.allow_append = allow_append;
        j.hold_fields();
        if (!j.randomize()) tb_error("job randomization failed");
        e.builder.place_random(j);
        tb_info(j.describe());
        jobs.push_back(j);
      end
      e.submit(jobs);
      e.wait_done();
      if (e.head != e.tail) break;
    end
  endtask
endclass

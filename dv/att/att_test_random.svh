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

class test_chain extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  virtual function void configure();
    e.memory.read_latency  = 60;
    e.memory.read_jitter   = 30;
    e.memory.write_latency = 80;
    e.memory.write_jitter  = 60;
  endfunction

  // rows of C fill whole beats, so the first burst that writes a beat for
  // the second time belongs to the second job
  function void check_gate(job producer);
    int unsigned writes[longint unsigned];
    longint unsigned low;
    longint unsigned high;
    longint record_done;
    longint unsigned record;
    record = e.comp_base + 32 * longint'(producer.ring_index);
    record_done = -1;
    foreach (e.memory.write_log[i])
    if (e.memory.write_log[i].addr == record) record_done = e.memory.write_log[i].done_cycle;
    low  = producer.c_base & ~64'd31;
    high = producer.c_address(producer.m - 1, producer.n - 1);
    foreach (e.memory.write_log[i]) begin
      bit again;
      if (e.memory.write_log[i].addr > high ||
          e.memory.write_log[i].addr + 32 * e.memory.write_log[i].beats <= low)
        continue;
      again = 0;
      for (int b = 0; b < e.memory.write_log[i].beats; b++) begin
        longint unsigned beat;
        beat = e.memory.write_log[i].addr + 32 * b;
        if (writes.exists(beat)) again = 1;
        else writes[beat] = 1;
      end
      if (again) begin
        if (record_done < 0 || e.memory.write_log[i].accept_cycle <= record_done)
          tb_error($sformatf(
                   "second job wrote C at cycle %0d, before the first record's response at %0d",
                   e.memory.write_log[i].accept_cycle,
                   record_done
                   ));
        return;
      end
    end
    tb_error("second job's C writes not found");
  endfunction

  virtual task body();
    job producer;
    job consumer;
    e.setup_ring(3);

    // C of one job is A of the next, which is fenced
    producer = e.builder.create_placed(64, 96, 128, IN_INT8, OUT_INT8);
    consumer = e.builder.create(64, 48, 96, IN_INT8, OUT_INT32);
    consumer.a_base = producer.c_base;
    consumer.a_stride = producer.c_stride;
    consumer.fence = 1;
    e.builder.place(consumer);
    e.queue_chained(producer, consumer);
    e.ring_doorbell();
    e.wait_done();

    // two jobs on one C target, the second behind the C gate
    producer = e.builder.create_placed(96, 64, 256);
    producer.check_result = 0;
    consumer = e.builder.create(96, 64, 32, IN_INT8, OUT_INT32);
    consumer.c_base = producer.c_base;
    consumer.c_stride = producer.c_stride;
    consumer.follows_record = 0;
    e.builder.place(consumer);
    e.queue_job(producer);
    e.queue_job(consumer);
    e.ring_doorbell();
    e.wait_done();
    check_gate(producer);
  endtask
endclass

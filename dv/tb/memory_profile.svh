class memory_profile;
  rand int unsigned read_latency;
  rand int unsigned read_jitter;
  rand int unsigned write_latency;
  rand int unsigned write_jitter;
  rand int unsigned arready_stall;
  rand int unsigned rvalid_stall;
  rand int unsigned awready_stall;
  rand int unsigned wready_stall;
  rand int unsigned bvalid_stall;
  rand bit reorder;
  rand bit interleave;

  // one draw in five takes the 200-cycle reads of the targets
  constraint latency_c {
    read_latency dist {
      [1 : 10] :/ 2,
      [11 : 80] :/ 4,
      [81 : 199] :/ 2,
      200 := 2
    };
    read_jitter dist {
      0 := 2,
      [1 : 60] :/ 3
    };
    write_latency dist {
      [ 1 :  10] :/ 3,
      [11 :  60] :/ 4,
      [61 : 200] :/ 2
    };
    write_jitter dist {
      0 := 2,
      [1 : 40] :/ 3
    };
  }

  constraint stall_c {
    arready_stall dist {
      0 := 4,
      [1 : 20] :/ 4,
      [21 : 50] :/ 1
    };
    rvalid_stall dist {
      0 := 4,
      [1 : 20] :/ 4,
      [21 : 50] :/ 1
    };
    awready_stall dist {
      0 := 4,
      [1 : 20] :/ 4,
      [21 : 50] :/ 1
    };
    wready_stall dist {
      0 := 4,
      [1 : 20] :/ 4,
      [21 : 50] :/ 1
    };
    bvalid_stall dist {
      0 := 4,
      [1 : 20] :/ 4,
      [21 : 50] :/ 1
    };
  }

  constraint order_c {
    reorder dist {
      1 := 3,
      0 := 1
    };
    interleave dist {
      1 := 3,
      0 := 1
    };
  }

  function void apply(axi_memory memory);
    memory.read_latency = read_latency;
    memory.read_jitter = read_jitter;
    memory.write_latency = write_latency;
    memory.write_jitter = write_jitter;
    memory.arready_stall_percent = arready_stall;
    memory.rvalid_stall_percent = rvalid_stall;
    memory.awready_stall_percent = awready_stall;
    memory.wready_stall_percent = wready_stall;
    memory.bvalid_stall_percent = bvalid_stall;
    memory.reorder = reorder;
    memory.interleave = interleave;
  endfunction

  function string describe();
    return $sformatf(
        "memory profile: read %0d+%0d, write response %0d+%0d, stalls ar %0d r %0d aw %0d w %0d b %0d percent, reorder %0d, interleave %0d",
        read_latency,
        read_jitter,
        write_latency,
        write_jitter,
        arready_stall,
        rvalid_stall,
        awready_stall,
        wready_stall,
        bvalid_stall,
        reorder,
        interleave
    );
  endfunction
endclass

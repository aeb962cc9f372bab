class test_job_file extends test_base;
  string path;

  function new(env e, string name);
    super.new(e, name);
    if (!$value$plusargs("JOB_FILE=%s", path)) path = "";
  endfunction

  // one job, memory setting, read error or doorbell per line:
  //   job M N K IN OUT TA TB RELU CIN SCALE BIAS [A_STRIDE B_STRIDE C_STRIDE]
  //   memory READ_LATENCY WRITE_LATENCY STALL_PERCENT
  //   error a|b|c|bias|scale ROW COLUMN RESP
  //   doorbell
  virtual task body();
    int file;
    string line;
    job jobs[$];
    job last;
    if (path == "") begin
      tb_error("job_file needs +JOB_FILE=path");
      return;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      tb_error($sformatf("cannot read %s", path));
      return;
    end
    e.setup_ring(4);
    while ($fgets(
        line, file
    )) begin
      string word;
      string region;
      int values[14];
      int count;
      // a line that ends before every conversion is done scans as -1
      if ($sscanf(line, "%s", word) != 1 || word.substr(0, 0) == "#") continue;
      count = 0;
      case (word)
        "job": begin
          count = $sscanf(
              line,
              "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              word,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7],
              values[8],
              values[9],
              values[10],
              values[11],
              values[12],
              values[13]
          );
          if (count != 15) begin
            values[11] = 0;
            values[12] = 0;
            values[13] = 0;
            count = $sscanf(
                line,
                "%s %d %d %d %d %d %d %d %d %d %d %d",
                word,
                values[0],
                values[1],
                values[2],
                values[3],
                values[4],
                values[5],
                values[6],
                values[7],
                values[8],
                values[9],
                values[10]
            );
          end
        end
        "memory": count = $sscanf(line, "%s %d %d %d", word, values[0], values[1], values[2]);
        "error": count = 5;
        "doorbell": count = 1;
        default: ;
      endcase
      if (count <= 0) begin
        tb_error($sformatf("cannot read line of %s: %s", path, line));
        continue;
      end
      case (word)
        "job": begin
          last = e.builder.create(values[0], values[1], values[2], 3'(values[3]), 3'(values[4]));
          last.transpose_a = values[5];
          last.transpose_b = values[6];
          last.relu = values[7];
          last.c_input = values[8];
          last.column_scale = values[9];
          last.bias = values[10];
          last.a_stride = values[11];
          last.b_stride = values[12];
          last.c_stride = values[13];
          e.builder.place(last);
          jobs.push_back(last);
        end
        "memory": begin
          e.memory.read_latency  = values[0];
          e.memory.write_latency = values[1];
          e.memory.set_ready_stall(values[2]);
        end
        "error": begin
          longint unsigned addr;
          if ($sscanf(
                  line, "%s %s %d %d %d", word, region, values[0], values[1], values[2]
              ) != 5) begin
            tb_error($sformatf("cannot read line of %s: %s", path, line));
            continue;
          end
          case (region)
            "a": begin
              addr = last.a_base + longint'(values[0]) * last.a_stride + values[1];
              last.expected_code = 8'h11;
            end
            "b": begin
              addr = last.b_base + longint'(values[0]) * last.b_stride + values[1];
              last.expected_code = 8'h11;
            end
            "c": begin
              addr = last.c_address(values[0], values[1]);
              last.expected_code = 8'h14;
            end
            "scale": begin
              addr = last.column_scale_base + 4 * values[1];
              last.expected_code = 8'h13;
            end
            "bias": begin
              addr = last.bias_base + 4 * values[1];
              last.expected_code = 8'h13;
            end
            default: begin
              tb_error($sformatf("unknown error region %s", region));
              continue;
            end
          endcase
          e.memory.add_error(addr, addr, 0, 2'(values[2]));
        end
        "doorbell": begin
          e.submit(jobs);
          e.wait_done();
          e.memory.clear_errors();
          jobs.delete();
        end
        default: tb_error($sformatf("unknown line in %s: %s", path, line));
      endcase
    end
    $fclose(file);
    if (jobs.size() > 0) begin
      e.submit(jobs);
      e.wait_done();
    end
  endtask
endclass

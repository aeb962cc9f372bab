class test_model_check extends test_base;
  function new(env e, string name);
    super.new(e, name);
  endfunction

  function bit [31:0] random_operand();
    case ($urandom_range(
        9
    ))
      0: return {1'($urandom), 8'h00, 23'($urandom)};
      1: return {1'($urandom), 8'hFF, 23'($urandom_range(1)) << 22};
      2: return {1'($urandom), 8'($urandom_range(250, 254)), 23'($urandom)};
      3: return {1'($urandom), 8'($urandom_range(1, 4)), 23'($urandom)};
      4: return {1'($urandom), 31'h0};
      default: return {1'($urandom), 8'($urandom_range(100, 160)), 23'($urandom)};
    endcase
  endfunction

  // arithmetic primitives of the model, recomputed by the float64 script
  virtual task body();
    int file;
    if (e.dump_dir == "") return;
    file = $fopen({e.dump_dir, "/model_vectors.txt"}, "w");
    for (int i = 0; i < 20000; i++) begin
      bit [31:0] a;
      bit [31:0] b;
      longint unsigned magnitude;
      int exponent;
      bit sign;
      a = random_operand();
      b = (i % 3 == 0) ? a ^ 32'h8000_0000 ^ 32'($urandom_range(3)) : random_operand();
      $fdisplay(file, "add %h %h %h", a, b, ref_model::fp32_add(a, b));
      $fdisplay(file, "mul %h %h %h", a, b, ref_model::fp32_mul(a, b));
      $fdisplay(file, "int32 %h %h", a, ref_model::fp32_to_int(a, -64'sh8000_0000, 64'sh7FFF_FFFF));
      $fdisplay(file, "int8 %h %h", a, ref_model::fp32_to_int(a, -128, 127));
      $fdisplay(file, "bf16 %h %h", a, ref_model::fp32_to_bf16(a));
      $fdisplay(file, "e4m3 %h %h", a, ref_model::fp32_to_e4m3(a));
      $fdisplay(file, "from_int %h %h", b, ref_model::int_to_fp32(int'(b)));
      magnitude = {$urandom, $urandom} >> $urandom_range(11, 63);
      exponent = $urandom_range(0, 300) - 200;
      sign = $urandom_range(1);
      $fdisplay(file, "round %0d %h %0d %h", sign, magnitude, exponent, ref_model::fp32_round(
                sign, magnitude, exponent));
    end
    $fclose(file);
  endtask
endclass

// AMO ALU unit testbench

module bb_amo_alu_tb;

  import bb_fabric_pkg::*;
  import bb_l1d_pkg::*;

  localparam int unsigned SEED = 32'h0a10_a100;
  localparam int unsigned RANDOM_VECTORS = 200_000;
  localparam int unsigned CORNERS = 10;

  amo_fn_e amo_fn;
  strb_t strb;
  data_t old_value;
  data_t operand;
  data_t new_value;

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;

  amo_fn_e functions[9] = '{
      AMO_SWAP,
      AMO_ADD,
      AMO_AND,
      AMO_OR,
      AMO_XOR,
      AMO_MIN,
      AMO_MAX,
      AMO_MINU,
      AMO_MAXU
  };
  strb_t sizes[3] = '{8'h0F, 8'hF0, 8'hFF};

  // Extremes of both widths, placed in either half by the tests
  data_t corners[CORNERS] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_8000_0000,
      64'h8000_0000_7FFF_FFFF,
      64'h7FFF_FFFF_8000_0000,
      64'hFFFF_FFFF_0000_0000
  };

  bb_amo_alu u_dut (
      .amo_fn_i (amo_fn),
      .strb_i   (strb),
      .old_i    (old_value),
      .operand_i(operand),
      .new_o    (new_value)
  );

  // Reference results, written with the language's own arithmetic
  function automatic longint unsigned reference_dword(amo_fn_e fn, longint unsigned a,
                                                      longint unsigned b);
    longint signed signed_a = a;
    longint signed signed_b = b;
    case (fn)
      AMO_SWAP: return b;
      AMO_ADD:  return a + b;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      AMO_XOR:  return a ^ b;
      AMO_MIN:  return (signed_a < signed_b) ? a : b;
      AMO_MAX:  return (signed_a > signed_b) ? a : b;
      AMO_MINU: return (a < b) ? a : b;
      AMO_MAXU: return (a > b) ? a : b;
      default:  return a;
    endcase
  endfunction

  function automatic int unsigned reference_word(amo_fn_e fn, int unsigned a, int unsigned b);
    int signed signed_a = a;
    int signed signed_b = b;
    case (fn)
      AMO_SWAP: return b;
      AMO_ADD:  return a + b;
      AMO_AND:  return a & b;
      AMO_OR:   return a | b;
      AMO_XOR:  return a ^ b;
      AMO_MIN:  return (signed_a < signed_b) ? a : b;
      AMO_MAX:  return (signed_a > signed_b) ? a : b;
      AMO_MINU: return (a < b) ? a : b;
      AMO_MAXU: return (a > b) ? a : b;
      default:  return a;
    endcase
  endfunction

  function automatic data_t reference(amo_fn_e fn, strb_t size, data_t a, data_t b);
    data_t result;
    result = a;
    case (size)
      8'hFF:   result = reference_dword(fn, a, b);
      8'h0F:   result[31:0] = reference_word(fn, a[31:0], b[31:0]);
      8'hF0:   result[63:32] = reference_word(fn, a[63:32], b[63:32]);
      default: result = a;
    endcase
    return result;
  endfunction

  task automatic apply(amo_fn_e fn, strb_t size, data_t a, data_t b);
    data_t expected;
    amo_fn    = fn;
    strb      = size;
    old_value = a;
    operand   = b;
    #1;
    expected = reference(fn, size, a, b);
    if (new_value === expected) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s strb %h old %h operand %h: got %h, expected %h", fn.name(), size, a, b,
               new_value, expected);
    end
  endtask

  // Word corners go to the chosen half, the other half holds a marker
  function automatic data_t place(strb_t size, data_t value, data_t other);
    case (size)
      8'h0F:   return {other[63:32], value[31:0]};
      8'hF0:   return {value[31:0], other[31:0]};
      default: return value;
    endcase
  endfunction

  task automatic test_corners();
    $display("test corners");
    foreach (functions[f]) begin
      foreach (sizes[s]) begin
        foreach (corners[i]) begin
          foreach (corners[j]) begin
            apply(functions[f], sizes[s], place(sizes[s], corners[i], 64'hDEAD_BEEF_CAFE_F00D),
                  place(sizes[s], corners[j], 64'h0123_4567_89AB_CDEF));
          end
        end
        // A 64-bit corner in the other half must not leak into a word result
        foreach (corners[i]) begin
          apply(functions[f], sizes[s], corners[i], corners[CORNERS-1-i]);
        end
      end
    end
  endtask

  task automatic test_directed();
    $display("test directed values");
    apply(AMO_ADD, 8'h0F, 64'h1111_1111_FFFF_FFFF, 64'h0000_0000_0000_0001);
    apply(AMO_ADD, 8'hF0, 64'hFFFF_FFFF_2222_2222, 64'h0000_0001_0000_0000);
    apply(AMO_ADD, 8'hFF, 64'h0000_0000_FFFF_FFFF, 64'h0000_0000_0000_0001);
    apply(AMO_MIN, 8'h0F, 64'h0000_0000_8000_0000, 64'h0000_0000_7FFF_FFFF);
    apply(AMO_MINU, 8'h0F, 64'h0000_0000_8000_0000, 64'h0000_0000_7FFF_FFFF);
    apply(AMO_MAX, 8'hF0, 64'h8000_0000_0000_0000, 64'hFFFF_FFFF_0000_0000);
    apply(AMO_MAXU, 8'hF0, 64'h8000_0000_0000_0000, 64'h7FFF_FFFF_0000_0000);
    apply(AMO_MIN, 8'hFF, 64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF);
    apply(AMO_MAXU, 8'hFF, 64'h8000_0000_0000_0000, 64'h7FFF_FFFF_FFFF_FFFF);
    apply(AMO_SWAP, 8'hF0, 64'h1234_5678_9ABC_DEF0, 64'hAAAA_BBBB_CCCC_DDDD);
  endtask

  task automatic test_random();
    data_t a;
    data_t b;
    $display("test random, %0d vectors", RANDOM_VECTORS);
    for (int unsigned n = 0; n < RANDOM_VECTORS; n++) begin
      a = {$urandom(), $urandom()};
      b = {$urandom(), $urandom()};
      // Push half of the operands close together to exercise equality and carries
      if ($urandom_range(1) == 1) begin
        b = a ^ (data_t'(1) << $urandom_range(63));
      end
      apply(functions[$urandom_range(8)], sizes[$urandom_range(2)], a, b);
      if (n % 50_000 == 49_999) begin
        $display("  %0d vectors, %0d passed, %0d failed", n + 1, passed, failed);
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    seed   = SEED;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d from the command line", seed);
    end
    void'($urandom(seed));

    test_directed();
    test_corners();
    test_random();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bb_amo_alu_tb failed");
    end
    $finish;
  end

endmodule

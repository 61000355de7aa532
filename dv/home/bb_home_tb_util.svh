// Testbench utilities

// Cycle counter and check tally
class tb_log;
  static longint unsigned cycle;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned fail_prints = 40;
  static longint unsigned last_progress;
  static bit trace_on;

  static function void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= fail_prints) $display("[%0d] FAIL %s", cycle, what);
      if (failed == fail_prints) $display("[%0d] further failures are counted only", cycle);
    end
  endfunction

  static function void fail(string what);
    check(1'b0, what);
  endfunction

  static function void info(string what);
    $display("[%0d] %s", cycle, what);
    $fflush();
  endfunction

  static function void trace(string what);
    if (trace_on) $display("[%0d] %s", cycle, what);
  endfunction

  static function void progress();
    last_progress = cycle;
  endfunction

  // Print a measured figure against its target and count it as a check
  static function void measure(string name, real value, string relation, real target,
                               bit measured = 1'b1);
    bit met;
    if (!measured) begin
      $display("measure: %s none (target %s %0.2f) not measured", name, relation, target);
      fail($sformatf("%s could not be measured", name));
      return;
    end
    met = relation == "<=" ? value <= target : value >= target;
    $display("measure: %s %0.2f (target %s %0.2f)%s", name, value, relation, target,
             met ? "" : " MISSED");
    check(met, $sformatf("%s missed its target", name));
  endfunction

  static function void finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "test failed");
    $finish;
  endfunction
endclass

// xorshift64* generator, so that a seed gives the same stimulus under every simulator
class tb_rng;
  bit [63:0] state;

  function new(bit [63:0] seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned count);
    bit [63:0] value;
    if (count == 0) return 0;
    value = next();
    return int'(value[62:31] % count);
  endfunction

  function int unsigned range(int unsigned low, int unsigned high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction
endclass

// Line contents
class line_values;
  static function bit [63:0] mix(bit [63:0] x);
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  static function bit [511:0] initial_line(line_addr_t line);
    bit [511:0] data;
    for (int i = 0; i < 8; i++) data[i*64+:64] = mix({27'h0, line, 3'(i)});
    return data;
  endfunction

  // Every store writes a value that no other store writes
  static bit [63:0] serial;

  static function bit [63:0] fresh();
    serial++;
    return mix(serial ^ 64'h5151_0000_0000_0000);
  endfunction
endclass

// Reference AMO results, computed on the bytes the strobes select
class amo_reference;
  static function bit [63:0] apply(amo_fn_e fn, bit [63:0] old_value, bit [63:0] operand,
                                   bit [7:0] strb);
    bit [63:0] result;
    bit [31:0] word;
    bit        high;
    result = old_value;
    if (strb == 8'hFF) return compute64(fn, old_value, operand);
    high = strb == 8'hF0;
    word = compute32(fn, high ? old_value[63:32] : old_value[31:0],
                     high ? operand[63:32] : operand[31:0]);
    if (high) result[63:32] = word;
    else result[31:0] = word;
    return result;
  endfunction

  static function bit [63:0] compute64(amo_fn_e fn, bit [63:0] a, bit [63:0] b);
    case (fn)
      AMO_SWAP: return b;
      AMO_ADD: return a + b;
      AMO_AND: return a & b;
      AMO_OR: return a | b;
      AMO_XOR: return a ^ b;
      AMO_MIN: return $signed(a) < $signed(b) ? a : b;
      AMO_MAX: return $signed(a) > $signed(b) ? a : b;
      AMO_MINU: return a < b ? a : b;
      AMO_MAXU: return a > b ? a : b;
      default: return a;
    endcase
  endfunction

  static function bit [31:0] compute32(amo_fn_e fn, bit [31:0] a, bit [31:0] b);
    case (fn)
      AMO_SWAP: return b;
      AMO_ADD: return a + b;
      AMO_AND: return a & b;
      AMO_OR: return a | b;
      AMO_XOR: return a ^ b;
      AMO_MIN: return $signed(a) < $signed(b) ? a : b;
      AMO_MAX: return $signed(a) > $signed(b) ? a : b;
      AMO_MINU: return a < b ? a : b;
      AMO_MAXU: return a > b ? a : b;
      default: return a;
    endcase
  endfunction
endclass

function automatic bit [511:0] byte_mask(bit [63:0] strb);
  bit [511:0] mask;
  for (int i = 0; i < 64; i++) mask[i*8+:8] = {8{strb[i]}};
  return mask;
endfunction

function automatic string state_name(moesi_e state);
  case (state)
    ST_I: return "I";
    ST_S: return "S";
    ST_E: return "E";
    ST_O: return "O";
    ST_M: return "M";
    default: return "?";
  endcase
endfunction

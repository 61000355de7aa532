// Testbench utilities

typedef enum int {
  AGENT_CORE  = 0,
  AGENT_PEER1 = 1,
  AGENT_PEER2 = 2,
  AGENT_PEER3 = 3
} agent_e;

localparam int AGENTS = 4;

// Cycle counter and check tally
class tb_log;
  static longint unsigned cycle;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned fail_prints = 40;
  static longint unsigned last_progress;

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

  // Channel trace, enabled with +trace and limited with +trace_from and +trace_to
  static bit              trace_on;
  static longint unsigned trace_from;
  static longint unsigned trace_to = '1;

  static function void trace_setup();
    trace_on = $test$plusargs("trace");
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  endfunction

  static function void trace(string what);
    if (trace_on && cycle >= trace_from && cycle <= trace_to) begin
      $display("[%0d] %s", cycle, what);
      $fflush();
    end
  endfunction

  static function void progress();
    last_progress = cycle;
  endfunction

  // Print a measured figure against its target and count it as a check
  static function void figure(string name, real value, string unit, string relation, real target,
                              bit measured = 1'b1);
    bit met;
    if (!measured) begin
      $display("[%0d] MEASURE %s not measured, target %s %0.3f: MISSED", cycle, name, relation, target);
      check(1'b0, $sformatf("%s could not be measured", name));
      return;
    end
    case (relation)
      "<=": met = value <= target;
      ">=": met = value >= target;
      default: met = 1'b1;
    endcase
    if (relation == "report") begin
      $display("[%0d] MEASURE %s = %0.3f %s (reported, no target)", cycle, name, value, unit);
    end else begin
      $display("[%0d] MEASURE %s = %0.3f %s, target %s %0.3f: %s", cycle, name, value, unit,
               relation, target, met ? "met" : "MISSED");
      check(met, $sformatf("%s missed its target", name));
    end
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

// Byte values that name the write that produced them
//
// Byte b written for the k-th time holds base(b) + k * stride(b) (mod 256), with k = 0 the
// initial memory content, so a load names the write it saw. The stride is odd, which makes
// the map from k to value a permutation, and a wrong byte rarely decodes to an existing write.
class value_names;
  static function bit [63:0] mix(bit [63:0] x);
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  static function bit [7:0] base(bit [39:0] byte_addr);
    bit [63:0] hash;
    hash = mix({24'h0, byte_addr});
    return hash[7:0];
  endfunction

  static function bit [7:0] stride(bit [39:0] byte_addr);
    bit [63:0] hash;
    hash = mix({24'h0, byte_addr});
    return hash[15:8] | 8'h01;
  endfunction

  static function bit [7:0] inverse(bit [7:0] odd);
    bit [7:0] x;
    x = odd;
    x = x * (8'd2 - odd * x);
    x = x * (8'd2 - odd * x);
    x = x * (8'd2 - odd * x);
    return x;
  endfunction

  static function bit [7:0] value(bit [39:0] byte_addr, int unsigned name);
    bit [7:0] k;
    k = name[7:0];
    return base(byte_addr) + k * stride(byte_addr);
  endfunction

  static function int unsigned name(bit [39:0] byte_addr, bit [7:0] byte_value);
    bit [7:0] k;
    k = (byte_value - base(byte_addr)) * inverse(stride(byte_addr));
    return int'(k);
  endfunction

  static function bit [511:0] initial_line(bit [33:0] line);
    bit [511:0] data;
    for (int i = 0; i < 64; i++) data[i*8+:8] = value({line, 6'(i)}, 0);
    return data;
  endfunction
endclass

// Reference AMO results, computed on the bytes the strobes select
class amo_reference;
  static function bit [63:0] apply(bb_fabric_pkg::amo_fn_e fn, bit [63:0] old_value,
                                   bit [63:0] operand, bit [7:0] strb);
    bit [63:0] result;
    bit [31:0] old_word;
    bit [31:0] operand_word;
    bit [31:0] word;
    bit        high;
    result = old_value;
    if (strb == 8'hFF) begin
      result = compute64(fn, old_value, operand);
    end else begin
      high = strb == 8'hF0;
      old_word = high ? old_value[63:32] : old_value[31:0];
      operand_word = high ? operand[63:32] : operand[31:0];
      word = compute32(fn, old_word, operand_word);
      if (high) result[63:32] = word;
      else result[31:0] = word;
    end
    return result;
  endfunction

  static function bit [63:0] compute64(bb_fabric_pkg::amo_fn_e fn, bit [63:0] a, bit [63:0] b);
    case (fn)
      bb_fabric_pkg::AMO_SWAP: return b;
      bb_fabric_pkg::AMO_ADD: return a + b;
      bb_fabric_pkg::AMO_AND: return a & b;
      bb_fabric_pkg::AMO_OR: return a | b;
      bb_fabric_pkg::AMO_XOR: return a ^ b;
      bb_fabric_pkg::AMO_MIN: return $signed(a) < $signed(b) ? a : b;
      bb_fabric_pkg::AMO_MAX: return $signed(a) > $signed(b) ? a : b;
      bb_fabric_pkg::AMO_MINU: return a < b ? a : b;
      bb_fabric_pkg::AMO_MAXU: return a > b ? a : b;
      default: return a;
    endcase
  endfunction

  static function bit [31:0] compute32(bb_fabric_pkg::amo_fn_e fn, bit [31:0] a, bit [31:0] b);
    case (fn)
      bb_fabric_pkg::AMO_SWAP: return b;
      bb_fabric_pkg::AMO_ADD: return a + b;
      bb_fabric_pkg::AMO_AND: return a & b;
      bb_fabric_pkg::AMO_OR: return a | b;
      bb_fabric_pkg::AMO_XOR: return a ^ b;
      bb_fabric_pkg::AMO_MIN: return $signed(a) < $signed(b) ? a : b;
      bb_fabric_pkg::AMO_MAX: return $signed(a) > $signed(b) ? a : b;
      bb_fabric_pkg::AMO_MINU: return a < b ? a : b;
      bb_fabric_pkg::AMO_MAXU: return a > b ? a : b;
      default: return a;
    endcase
  endfunction
endclass

// Byte-lane helpers
function automatic bit [63:0] strobe_mask(bit [7:0] strb);
  bit [63:0] mask;
  for (int i = 0; i < 8; i++) mask[i*8+:8] = {8{strb[i]}};
  return mask;
endfunction

function automatic bit [63:0] merge_lanes(bit [63:0] old_value, bit [63:0] new_value, bit [7:0] strb);
  bit [63:0] mask;
  mask = strobe_mask(strb);
  return (old_value & ~mask) | (new_value & mask);
endfunction

function automatic string agent_name(int agent);
  return agent == AGENT_CORE ? "core" : $sformatf("peer%0d", agent);
endfunction

// System testbench utilities

localparam int CORES = 4;
localparam int AGENT_IO = 4;
localparam int AGENTS = 5;

function automatic string agent_name(int agent);
  return agent == AGENT_IO ? "I/O agent" : $sformatf("core %0d", agent);
endfunction

// Cycle counter and check tally
class tb_log;
  static longint unsigned cycle;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned fail_prints = 40;
  static longint unsigned last_progress;
  static longint unsigned first_failure;
  static bit trace_on;

  static function void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed == 1) first_failure = cycle;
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
// the map from k to value a permutation.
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

#!/usr/bin/env bash
# Clock-gating port trace comparison
set -uo pipefail
cd "$(dirname "$0")/../.."

build_dir="${1:-build}"
dir="$build_dir/gating"
jobs="${JOBS:-4}"
seed=1
vflags=(--binary --timing --assert -Wall -Wno-fatal -j "$jobs" -O2 --timescale 1ns/1ps
        --x-assign unique --x-initial unique -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM)
passed=0
failed=0

# Count one result
result() {
  if (($1 == 0)); then
    echo "gating: $2 passed"
    ((passed++))
  else
    echo "gating: $2 FAILED${3:+, $3}"
    ((failed++))
  fi
}

# Give up with the counts so far
stop() {
  echo "$passed passed, $((failed + 1)) failed"
  exit 1
}

rm -rf "$dir"
mkdir -p "$dir/passthrough"

# Make the pass-through copy of the RTL file list
cat >"$dir/passthrough/bb_clock_gate.sv" <<'EOF'
// Clock gate wrapper that passes the clock straight through

module bb_clock_gate (
  input  logic clk_i,
  input  logic en_i,
  input  logic test_en_i,
  output logic clk_o
);

  assign clk_o = clk_i;

endmodule
EOF
if ! grep -qx 'rtl/bb_clock_gate.sv' rtl/bb_l1d.f; then
  echo "gating: rtl/bb_l1d.f does not list rtl/bb_clock_gate.sv"
  stop
fi
sed "s#^rtl/bb_clock_gate.sv\$#$dir/passthrough/bb_clock_gate.sv#" rtl/bb_l1d.f \
  >"$dir/passthrough/bb_l1d.f"

# Build the gated and the pass-through testbench
for build in gated passthrough; do
  rtl_f=rtl/bb_l1d.f
  [[ "$build" == passthrough ]] && rtl_f="$dir/passthrough/bb_l1d.f"
  echo "gating: building $build"
  if ! verilator "${vflags[@]}" --top-module bb_l1d_tb --Mdir "$dir/$build" -o sim -f "$rtl_f" \
      -f rtl/bb_l1d_checkers.f -f dv/tb/bb_l1d_tb.f >"$dir/$build.build.log" 2>&1; then
    echo "gating: build of $build failed, see $dir/$build.build.log"
    tail -20 "$dir/$build.build.log"
    stop
  fi
done

# Run the same traffic three times
runs=(gated override passthrough)
for run in "${runs[@]}"; do
  binary="$dir/gated/sim"
  extra=()
  [[ "$run" == override ]] && extra=(+clock_override)
  [[ "$run" == passthrough ]] && binary="$dir/passthrough/sim"
  echo "gating: running $run"
  rm -f "$dir/$run.trace"
  "$binary" +test=clock_gating +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +port_trace="$dir/$run.trace" "${extra[@]}" >"$dir/$run.log" 2>&1
  status=$?
  lines=$(wc -l <"$dir/$run.trace" 2>/dev/null || echo 0)
  if ((status != 0)) || ! grep -q "^[0-9]* passed, 0 failed" "$dir/$run.log"; then
    result 1 "run $run" "see $dir/$run.log"
    tail -5 "$dir/$run.log"
  elif ! grep -q " REQ " "$dir/$run.trace" || (($(grep -c " levels reset_n 0" "$dir/$run.trace") < 2)); then
    result 1 "run $run" "trace $dir/$run.trace lacks REQ flits or the reset in mid-traffic"
  else
    result 0 "run $run ($lines trace lines)"
  fi
done

# Compare the traces with the gated run
for run in override passthrough; do
  if [[ ! -s "$dir/gated.trace" || ! -s "$dir/$run.trace" ]]; then
    result 1 "gated against $run" "a trace is missing"
  elif cmp -s "$dir/gated.trace" "$dir/$run.trace"; then
    result 0 "gated against $run"
  else
    result 1 "gated against $run" "first differences:"
    diff "$dir/gated.trace" "$dir/$run.trace" | head -10
  fi
done

echo "$passed passed, $failed failed"
((failed == 0))

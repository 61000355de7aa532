#!/usr/bin/env bash
# Gate-level smoke test and reset check
set -uo pipefail
cd "$(dirname "$0")/../.."

build_dir="${1:-build}/gates"
netlist="${GATES_NETLIST:-}"
jobs="${JOBS:-2}"
stdcell="${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell"
liberty="$stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
sim_netlist="$build_dir/bb_l1d_netlist.v"
smoke_seed=1

fail() {
  echo "gates: FAIL: $*"
  exit 1
}

# Check the tools and inputs
for tool in yosys verilator iverilog vvp timeout; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
[[ -n "$netlist" ]] || fail "no netlist given (GATES_NETLIST)"
[[ -s "$netlist" ]] || fail "netlist $netlist is missing or empty"
for file in "$liberty" "$stdcell/verilog/sg13g2_stdcell.v" "$stdcell/verilog/sg13g2_udp.v"; do
  [[ -s "$file" ]] || fail "PDK file $file is missing"
done
mkdir -p "$build_dir"
echo "gates: netlist $netlist"

# Flatten the cells into the netlist for Verilator
# The Liberty gives every cell but the clock gate its function, so Yosys inlines the cells and
# leaves the clock gate and the SRAM macros to the models in dv/gates.
echo "gates: preparing the Verilator netlist, log in $build_dir/prepare.log"
timeout 30m yosys -q -l "$build_dir/prepare.log" -p "
  read_liberty -ignore_miss_func $liberty;
  read_verilog -lib dv/gates/sram_models.v dv/gates/sg13g2_lgcp_1.v;
  read_verilog $netlist;
  hierarchy -check -top bb_l1d;
  flatten;
  hierarchy -top bb_l1d;
  rename bb_l1d bb_l1d_netlist;
  write_verilog -noattr $sim_netlist" \
  || fail "netlist preparation failed, see $build_dir/prepare.log"
echo "gates: $(grep -c '^ *\(sg13g2_lgcp_1\|RM_IHPSG13_[A-Za-z0-9_]*\) ' "$sim_netlist") clock gate and macro instances"

# Build the top-level testbench on the netlist
echo "gates: building the testbench in Verilator, log in $build_dir/smoke/build.log"
mkdir -p "$build_dir/smoke"
timeout 90m verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" -O2 \
  --x-assign unique --x-initial unique --top-module bb_l1d_tb --Mdir "$build_dir/smoke" -o sim \
  -f dv/gates/bb_l1d_gates_tb.f "$sim_netlist" >"$build_dir/smoke/build.log" 2>&1 \
  || { tail -20 "$build_dir/smoke/build.log"; fail "Verilator build failed"; }

# Run the smoke test
echo "gates: running smoke, seed $smoke_seed, log in $build_dir/smoke.log"
timeout 30m "$build_dir/smoke/sim" +test=smoke +seed=$smoke_seed +verilator+seed+$smoke_seed \
  +verilator+rand+reset+2 >"$build_dir/smoke.log" 2>&1
status=$?
if ((status != 0)) || ! grep -q "^[1-9][0-9]* passed, 0 failed$" "$build_dir/smoke.log"; then
  tail -20 "$build_dir/smoke.log"
  fail "smoke test failed (exit status $status)"
fi
echo "gates: smoke passed: $(grep -o '[0-9]* passed, 0 failed' "$build_dir/smoke.log" | tail -1)"

# Build the reset check in Icarus with the PDK's cell models
echo "gates: building the reset check in Icarus, log in $build_dir/reset_build.log"
timeout 60m iverilog -g2012 -gno-specify -o "$build_dir/reset.vvp" -s bb_l1d_reset_tb \
  rtl/bb_fabric_pkg.sv rtl/bb_l1d_pkg.sv dv/gates/bb_l1d_reset_tb.sv dv/gates/sram_models.v \
  "$stdcell/verilog/sg13g2_stdcell.v" "$stdcell/verilog/sg13g2_udp.v" "$netlist" \
  >"$build_dir/reset_build.log" 2>&1 \
  || { grep -v "sorry: ifnone" "$build_dir/reset_build.log" | tail -20; fail "Icarus build failed"; }

# Start from X and check the control outputs
echo "gates: running the reset check, log in $build_dir/reset.log"
timeout 30m vvp -n "$build_dir/reset.vvp" 2>&1 | tee "$build_dir/reset.log" | grep "^reset check\|passed,"
status=$?
if ((status != 0)) || ! grep -q "^[1-9][0-9]* passed, 0 failed$" "$build_dir/reset.log"; then
  fail "reset check failed (exit status $status)"
fi

echo "gates: smoke test and reset check passed"

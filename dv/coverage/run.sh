#!/usr/bin/env bash
# Code coverage over the test list
set -uo pipefail
cd "$(dirname "$0")/../.."

out="${1:-build/coverage}"
jobs="${COVERAGE_JOBS:-${JOBS:-$(nproc)}}"
list=dv/tests/list
vflags=(--binary --timing --assert -Wall -Wno-fatal -O2 --timescale 1ns/1ps
        --x-assign unique --x-initial unique -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM
        --output-split 20000 --output-split-cfuncs 20000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"
        --coverage-line --coverage-user)
build_jobs=$((jobs < 2 ? 1 : 2))
build_parallel=$((jobs / build_jobs))

fail() {
  echo "coverage: $*"
  exit 1
}

# Check the tools
for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done

# Clear the results of the last run, and keep the builds for make to update
rm -rf "$out/runs" "$out/annotated" "$out/merged.dat"
mkdir -p "$out/obj" "$out/runs" "$out/annotated"
: >"$out/jobs"

# Map each list entry to its build and run command
declare -A build_args
while read -r kind name config seed flag; do
  [[ -z "$kind" || "$kind" == \#* ]] && continue
  [[ -n "$seed" ]] || fail "no seed in list entry '$kind $name $config'"
  if [[ "$kind" == unit ]]; then
    tag="unit_${name}_${config//=/_}"
    params=""
    [[ "$config" == *=* ]] && params="-G$config"
    build_args[$tag]="--top-module $name -f dv/unit/$name.f $params"
    # Testbenches that end through the C library exit() write their coverage from a handler
    if grep -q 'import "DPI-C" function void exit' "dv/unit/$name.sv"; then
      build_args[$tag]+=" $PWD/dv/coverage/exit_write.cpp"
    fi
    plusargs="+seed=$seed"
  elif [[ "$kind" == top ]]; then
    case "$config" in
      default) params="" ;;
      noamo) params="-GAMO_EN=0" ;;
      nofilter) params="-GSNOOP_FILTER_EN=0" ;;
      *) fail "unknown build $config in $list" ;;
    esac
    tag="top_$config"
    build_args[$tag]="--top-module bb_l1d_tb -f rtl/bb_l1d.f -f rtl/bb_l1d_checkers.f -f dv/tb/bb_l1d_tb.f $params"
    plusargs="+test=$name +seed=$seed"
  elif [[ "$kind" == system ]]; then
    # The system tests run the same RTL as the L1D and home testbenches, four times over, so
    # they are left out of coverage to keep its run time.
    echo "coverage: $name $config is a system test and is not run for coverage"
    continue
  elif [[ "$kind" == home ]]; then
    [[ "$config" == home ]] || fail "unknown home build $config in $list"
    tag="home"
    build_args[$tag]="--top-module bb_home_tb -f rtl/bb_home.f -f rtl/bb_home_checkers.f -f dv/home/bb_home_tb.f"
    plusargs="+test=$name +seed=$seed"
  else
    fail "unknown kind $kind in $list"
  fi
  echo "$tag $name.$config.$seed ${flag:-none} $plusargs +verilator+seed+$seed +verilator+rand+reset+2" \
    >>"$out/jobs"
done <"$list"

# Build one testbench and record ok or failed
build() {
  local tag=$1 result=failed
  # shellcheck disable=SC2086
  verilator "${vflags[@]}" -j "$build_jobs" ${build_args[$tag]} --Mdir "$out/obj/$tag" -o sim \
    >"$out/obj/$tag.log" 2>&1 && result=ok
  echo "$result" >"$out/obj/$tag.result"
}

# Build every testbench once, side by side
tags=$(printf '%s\n' "${!build_args[@]}" | sort)
for tag in $tags; do
  rm -f "$out/obj/$tag.result"
  echo "coverage: building $tag"
  build "$tag" &
  while (($(jobs -rp | wc -l) >= build_parallel)); do wait -n; done
done
wait
for tag in $tags; do
  if [[ "$(cat "$out/obj/$tag.result" 2>/dev/null)" != ok ]]; then
    tail -20 "$out/obj/$tag.log"
    fail "build of $tag failed, see $out/obj/$tag.log"
  fi
done

# Run one test and record its result
run_one() {
  local out=$1 tag=$2 run=$3 flag=$4
  shift 4
  local log="$out/runs/$run.log" dat="$out/runs/$run.dat" result
  "$out/obj/$tag/sim" "$@" "+verilator+coverage+file+$dat" >"$log" 2>&1
  local status=$?
  if ((status == 0)) && grep -q "[0-9]* passed, 0 failed" "$log" && [[ -s "$dat" ]]; then
    result=passed
  elif [[ "$flag" == known ]]; then
    result=known
  else
    result=FAILED
  fi
  echo "$result $run" >"$out/runs/$run.result"
  echo "coverage: $run $result"
}
export -f run_one

# Run the list, side by side
total=$(wc -l <"$out/jobs")
echo "coverage: running $total tests, $jobs at a time"
xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$@"' "$out" <"$out/jobs"

# Collect the results
failed=0
dats=()
while read -r tag run flag rest; do
  result=$(awk '{ print $1 }' "$out/runs/$run.result" 2>/dev/null)
  case "$result" in
    passed) dats+=("$out/runs/$run.dat") ;;
    known) echo "coverage: $run is a known failure, its coverage is left out" ;;
    *) echo "coverage: $run failed or crashed, see $out/runs/$run.log"; tail -5 "$out/runs/$run.log"
       ((failed++)) ;;
  esac
done <"$out/jobs"
((failed == 0)) || fail "$failed of $total runs failed"

# Merge and annotate
echo "coverage: merging ${#dats[@]} coverage files"
verilator_coverage --write "$out/merged.dat" "${dats[@]}" >"$out/merge.log" 2>&1 ||
  fail "merge failed, see $out/merge.log"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  >"$out/annotate.log" 2>&1 || fail "annotation failed, see $out/annotate.log"

# Report against the target
python3 dv/coverage/report.py --data "$out/merged.dat" --exclusions dv/coverage/exclusions.txt \
  --uncovered "$out/uncovered.txt" --user "$out/user_points.txt"

#!/usr/bin/env bash
# Soak run of the random top-level tests
set -uo pipefail
cd "$(dirname "$0")/../.."

build_dir="${1:-build}/soak"
parallel="${SOAK_JOBS:-$(nproc)}"
jobs="${JOBS:-2}"
stream_length="${SOAK_STREAM_LENGTH:-20000}"
run_limit="${SOAK_RUN_LIMIT:-7200}"
list=dv/tests/list
tests=(random peers lrsc flush power_down)
builds=(default noamo nofilter)
seeds=(1001 1002 1003 1004 1005 1006 1007 1008 1009 1010
       1011 1012 1013 1014 1015 1016 1017 1018 1019 1020
       1021 1022 1023 1024 1025 1026 1027 1028 1029 1030
       1031 1032 1033 1034 1035 1036 1037 1038 1039 1040
       1041 1042 1043 1044 1045 1046 1047 1048 1049 1050)
vflags=(--binary --timing --assert -Wall -Wno-fatal -j "$jobs" -O2 --timescale 1ns/1ps
        --x-assign unique --x-initial unique -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM)

results="$build_dir/results"
mkdir -p "$build_dir/logs"
: >"$results"
declare -A built

# Build each configuration once
for build in "${builds[@]}"; do
  case "$build" in
    default) params=() ;;
    noamo) params=(-GAMO_EN=0) ;;
    nofilter) params=(-GSNOOP_FILTER_EN=0) ;;
  esac
  sim="$build_dir/top_$build/sim"
  if [[ -x "$sim" && -z "$(find rtl dv/tb -newer "$sim" -type f | head -1)" ]]; then
    echo "soak: reusing the $build build"
    built[$build]=ok
    continue
  fi
  echo "soak: building $build"
  if verilator "${vflags[@]}" --top-module bb_l1d_tb --Mdir "$build_dir/top_$build" -o sim \
      -f rtl/bb_l1d.f -f rtl/bb_l1d_checkers.f -f dv/tb/bb_l1d_tb.f "${params[@]}" \
      >"$build_dir/build_$build.log" 2>&1; then
    built[$build]=ok
  else
    echo "soak: build of $build failed, see $build_dir/build_$build.log"
    built[$build]=failed
  fi
done

# Run one seed of one test and record the outcome
run_one() {
  local test=$1 build=$2 seed=$3
  local log="$build_dir/logs/$test.$build.$seed.log"
  local start=$SECONDS status verdict sim note=""
  if [[ "${built[$build]}" != ok ]]; then
    echo "FAIL $test $build $seed 0 build failed" >>"$results"
    echo "soak: $test ($build, seed $seed) FAILED, no build"
    return
  fi
  timeout "$run_limit" "$build_dir/top_$build/sim" +test="$test" +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 +stream_length="$stream_length" >"$log" 2>&1 &
  sim=$!

  # Drop a run that the soak stops, so that it is neither passed nor failed
  trap 'kill "$sim" 2>/dev/null; exit 143' TERM
  wait "$sim"
  status=$?
  if ((status == 0)) && grep -q "^[0-9]* passed, 0 failed" "$log"; then
    verdict=PASS
  else
    verdict=FAIL
    ((status == 124)) && note="timed out after $run_limit s"
    awk -v t="$test" -v b="$build" -v s="$seed" \
      '$1 == "top" && $2 == t && $3 == b && $4 == s && $5 == "known" { found = 1 } END { exit !found }' \
      "$list" && note="$note listed as known"
  fi
  echo "$verdict $test $build $seed $((SECONDS - start)) $note" >>"$results"
  if [[ $verdict == PASS ]]; then
    echo "soak: $test ($build, seed $seed) passed in $((SECONDS - start)) s"
  else
    echo "soak: $test ($build, seed $seed) FAILED in $((SECONDS - start)) s $note, see $log"
    grep -m 3 "FAIL\|Assertion\|%Error" "$log" | sed 's/^/soak:   /'
  fi
}

# Print the tally and the time per test and build
summarize() {
  local total=$1
  local passed failed
  passed=$(grep -c "^PASS" "$results")
  failed=$(grep -c "^FAIL" "$results")
  echo "soak: $((passed + failed)) of $total runs done"
  awk '$1 == "PASS" { t[$2 " " $3] += $5; n[$2 " " $3]++ }
       END { for (k in t) printf "soak: %-22s %4d passed, %6.1f s per run\n", k, n[k], t[k] / n[k] }' \
    "$results" | sort
  grep "^FAIL" "$results" | awk '{ printf "soak: failed %s %s seed %s\n", $2, $3, $4 }'
  echo "$passed passed, $failed failed"
}

# Stop the running simulations on an interrupt and report what was done
total=$((${#seeds[@]} * ${#builds[@]} * ${#tests[@]}))
stop() {
  echo "soak: stopped"
  for pid in $(jobs -rp); do kill "$pid" 2>/dev/null; done
  wait
  summarize "$total"
  exit 1
}
trap stop INT TERM

# Run every seed on every build and test, a few side by side, seed by seed
echo "soak: $total runs, $parallel at once, $stream_length accesses per stream"
for seed in "${seeds[@]}"; do
  for build in "${builds[@]}"; do
    for test in "${tests[@]}"; do
      while (($(jobs -rp | wc -l) >= parallel)); do wait -n; done
      run_one "$test" "$build" "$seed" &
    done
  done
done
wait

summarize "$total"
failed=$(grep -c "^FAIL" "$results")
((failed == 0 && $(wc -l <"$results") == total))

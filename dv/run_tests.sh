#!/usr/bin/env bash
# Build and run the unit and top-level tests listed in dv/tests/list
set -uo pipefail
cd "$(dirname "$0")/.."

build_dir="${1:-build}"
jobs="${JOBS:-4}"
list=dv/tests/list
vflags=(--binary --timing --assert -Wall -Wno-fatal -j "$jobs" -O2 --timescale 1ns/1ps
        --x-assign unique --x-initial unique -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM)

passed=0
failed=0
known=0
fixed=0
declare -A built

# Build one testbench binary; the name of the binary is printed
build() {
  local tag=$1 top=$2
  shift 2
  local dir="$build_dir/test/$tag"
  if [[ -z "${built[$tag]:-}" ]]; then
    echo "test: building $tag"
    mkdir -p "$dir"
    if ! verilator "${vflags[@]}" --top-module "$top" --Mdir "$dir" -o sim "$@" \
        >"$dir/build.log" 2>&1; then
      echo "test: build of $tag failed, see $dir/build.log"
      tail -20 "$dir/build.log"
      built[$tag]=failed
      return 1
    fi
    built[$tag]=ok
  fi
  [[ "${built[$tag]}" == ok ]]
}

# Run the list
while read -r kind name config seed flag; do
  [[ -z "$kind" || "$kind" == \#* ]] && continue
  log="$build_dir/test/$name.$config.$seed.log"
  mkdir -p "$build_dir/test"
  if [[ "$kind" == unit ]]; then
    params=()
    [[ "$config" == *=* ]] && params=(-G"$config")
    build "unit_${name}_$config" "$name" -f "dv/unit/$name.f" "${params[@]}" && \
      "$build_dir/test/unit_${name}_$config/sim" +seed="$seed" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 >"$log" 2>&1
  else
    case "$config" in
      default) params=() ;;
      noamo) params=(-GAMO_EN=0) ;;
      nofilter) params=(-GSNOOP_FILTER_EN=0) ;;
      *) echo "test: unknown build $config"; params=(--unknown-build) ;;
    esac
    build "top_$config" bb_l1d_tb -f rtl/bb_l1d.f -f rtl/bb_l1d_checkers.f -f dv/tb/bb_l1d_tb.f \
        "${params[@]}" && \
      "$build_dir/test/top_$config/sim" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 >"$log" 2>&1
  fi
  status=$?
  if ((status == 0)) && grep -q "^.*[0-9]* passed, 0 failed" "$log"; then
    if [[ "$flag" == known ]]; then
      echo "test: $name ($config, seed $seed) passes but is listed as a known failure"
      ((fixed++))
    else
      echo "test: $name ($config, seed $seed) passed"
    fi
    ((passed++))
  elif [[ "$flag" == known ]]; then
    echo "test: $name ($config, seed $seed) failed, listed as a known issue"
    ((known++))
  else
    echo "test: $name ($config, seed $seed) FAILED, see $log"
    tail -5 "$log"
    ((failed++))
  fi
done <"$list"

echo "test: $known known failures, $fixed known failures now passing"
echo "$passed passed, $failed failed"
((failed == 0))

#!/usr/bin/env bash
# Run mutants against their tests
set -uo pipefail
cd "$(dirname "$0")/../.."

root=$(pwd)
table=dv/mutants/mutants.tsv
work=build/mutants
total=${JOBS:-$(nproc)}
jobs=${MUTANT_JOBS:-2}
parallel=${MUTANT_PARALLEL:-$((total > jobs ? total / jobs : 1))}
limit=${MUTANT_TIMEOUT:-1200}
max_waived=2

usage() {
  echo "usage: dv/mutants/run.sh [--ci | --all | UNIT...]"
  echo "  --ci   mutants of the units listed in dv/mutants/ci_units (the default)"
  echo "  --all  every mutant in the table"
  exit 2
}

# Pick the units to run
mapfile -t ci_units < <(grep -v '^\s*\(#\|$\)' dv/mutants/ci_units 2>/dev/null | awk '{ print $1 }')
units=()
case "${1:-}" in
  "" | --ci) units=("${ci_units[@]}") ;;
  --all) units=(all) ;;
  -*) usage ;;
  *) units=("$@") ;;
esac
in_list() {
  local item=$1 entry
  shift
  for entry in "$@"; do [[ "$entry" == "$item" || "$entry" == all ]] && return 0; done
  return 1
}

# Check the waivers
waived=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && $13 ~ /^waived/' "$table" | wc -l)
if ((waived > max_waived)); then
  echo "mutants: $waived rows are waived, at most $max_waived are allowed"
  exit 1
fi
if awk -F'\t' '$1 ~ /^m[0-9]+$/ && $13 ~ /^waived/ && $13 !~ /^waived: ./' "$table" | grep -q .; then
  echo "mutants: a waived row gives no reason"
  exit 1
fi

# Select the rows
rows=()
while IFS= read -r row; do
  unit=$(cut -f2 <<<"$row")
  in_list "$unit" "${units[@]}" && rows+=("$row")
done < <(awk -F'\t' '$1 ~ /^m[0-9]+$/' "$table")
if ((${#rows[@]} == 0)); then
  echo "mutants: no rows for ${units[*]:-the CI units}, dv/mutants/ci_units lists: ${ci_units[*]:-none}"
  [[ ${#units[@]} -eq 0 ]] && echo "0 passed, 0 failed" && exit 0
  exit 1
fi
echo "mutants: ${#rows[@]} rows for ${units[*]}, $parallel at a time, -j $jobs each"

# Copy the sources and write a one-line test list
make_copy() {
  local dir=$1 test_line=$2
  rm -rf "$dir"
  mkdir -p "$dir/dv/tests"
  cp -r rtl "$dir/rtl"
  cp -r dv/. "$dir/dv/"
  rm -rf "$dir/dv/mutants"
  cp Makefile "$dir/Makefile"
  echo "$test_line" >"$dir/dv/tests/list"
}

# Build and run the copy, then print pass, fail, build or timeout
run_copy() {
  local dir=$1 status
  (cd "$dir" && JOBS=$jobs timeout --kill-after=30 "$limit" bash dv/run_tests.sh build) >"$dir/run.log" 2>&1
  status=$?
  if ((status == 124 || status == 137)); then
    echo timeout
  elif grep -q '^test: build of .* failed' "$dir/run.log"; then
    echo build
  elif ((status == 0)) && grep -q '^1 passed, 0 failed$' "$dir/run.log"; then
    echo pass
  elif grep -q '^0 passed, 1 failed$' "$dir/run.log"; then
    echo fail
  else
    echo error
  fi
}

# Apply one mutant to its own copy and run its test
run_mutant() {
  local row=$1 id unit file number class fault old new kind test build seed status dir result
  IFS=$'\t' read -r id unit file number class fault old new kind test build seed status <<<"$row"
  dir=$work/$id
  echo "mutants: starting $id on $file:$number"
  make_copy "$dir" "$kind $test $build $seed"

  # Follow the line when edits above it have moved it: take the nearest line with the same text
  number=$(OLD="$old" awk -v n="$number" '
      {
        text = $0
        sub(/^[ \t]+/, "", text)
        sub(/[ \t]+$/, "", text)
        if (text == ENVIRON["OLD"]) {
          distance = (NR > n) ? NR - n : n - NR
          if (best == "" || distance < best_distance) { best = NR; best_distance = distance }
        }
      }
      END { print (best == "") ? n : best }' "$file")
  if ! OLD="$old" NEW="$new" awk -v n="$number" '
      NR == n {
        text = $0
        sub(/^[ \t]+/, "", text)
        sub(/[ \t]+$/, "", text)
        if (text != ENVIRON["OLD"]) exit 1
        indent = $0
        sub(/[^ \t].*$/, "", indent)
        $0 = indent ENVIRON["NEW"]
        found = 1
      }
      { print }
      END { if (!found) exit 1 }' "$file" >"$dir/$file.new"; then
    result="line gone"
  else
    mv "$dir/$file.new" "$dir/$file"
    if cmp -s "$file" "$dir/$file"; then
      result="no kill, unchanged"
    else
      case $(run_copy "$dir") in
        fail) result=killed ;;
        pass) result=survived ;;
        build) result="no kill, build error" ;;
        timeout) result="no kill, wall-clock time-out" ;;
        *) result="no kill, test did not report" ;;
      esac
    fi
  fi
  echo "$result" >"$dir/result"
  echo "mutants: $id $unit $file:$number $fault, $test $build: $result"
}

mkdir -p "$work"

# Check that each test passes without a mutant, all in one copy
declare -A baseline
echo "mutants: running each test once without a mutant"
base_list=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r _ _ _ _ _ _ _ _ kind test build seed _ <<<"$row"
  key="$kind $test $build $seed"
  [[ -n "${baseline[$key]:-}" ]] && continue
  if ! awk -v k="$key" '{ $1 = $1 } $0 == k' dv/tests/list | grep -q .; then
    baseline[$key]="missing"
    echo "mutants: $test $build is not in dv/tests/list, its mutants are not run"
    continue
  fi
  baseline[$key]=fail
  base_list+=("$key")
done
if ((${#base_list[@]})); then
  echo "mutants: running ${#base_list[@]} tests in $work/base"
  make_copy "$work/base" "$(printf '%s\n' "${base_list[@]}")"
  (cd "$work/base" && JOBS=$total timeout --kill-after=30 "$limit" \
    bash dv/run_tests.sh build) >"$work/base/run.log" 2>&1
fi
for key in "${base_list[@]}"; do
  read -r _ test build seed <<<"$key"
  grep -qxF "test: $test ($build, seed $seed) passed" "$work/base/run.log" && baseline[$key]=pass
  echo "mutants: $key without a mutant: ${baseline[$key]}"
done

# Run the mutants
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id _ _ _ _ _ _ _ kind test build seed _ <<<"$row"
  key="$kind $test $build $seed"
  rm -f "$work/$id/result"
  case "${baseline[$key]}" in
    pass) ;;
    missing) mkdir -p "$work/$id" && echo "not run, test not in list" >"$work/$id/result"; continue ;;
    *) mkdir -p "$work/$id" && echo "no kill, test fails without the mutant" >"$work/$id/result"; continue ;;
  esac
  run_mutant "$row" &
  while (($(jobs -rp | wc -l) >= parallel)); do wait -n; done
done
wait

# Summarize in table order
killed=0
survived=0
other=0
accepted=0
ci_failed=0
printf '%-6s %-18s %-30s %-12s %s\n' id unit line fault result
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file number _ fault _ _ _ _ _ _ status <<<"$row"
  result=$(cat "$work/$id/result" 2>/dev/null || echo "no kill, no result")
  case "$result" in
    killed) ((killed++)) ;;
    survived)
      if [[ "$status" =~ ^(equivalent|waived) ]]; then
        ((accepted++))
        result="survived, $status"
      else
        ((survived++))
        in_list "$unit" "${ci_units[@]}" && ((ci_failed++))
      fi
      ;;
    *)
      ((other++))
      in_list "$unit" "${ci_units[@]}" && ((ci_failed++))
      ;;
  esac
  printf '%-6s %-18s %-30s %-12s %s\n' "$id" "$unit" "$file:$number" "$fault" "$result"
done
echo "mutants: $killed killed, $survived survived, $accepted equivalent or waived, $other not killed for another reason"
echo "$killed passed, $survived failed"
((ci_failed == 0))

#!/usr/bin/env bash
# Formal proof runner

set -u

build=${1:-build/formal}
jobs=${FORMAL_JOBS:-${JOBS:-$(nproc)}}
here=$(cd "$(dirname "$0")" && pwd)
export TMPDIR=/tmp

mkdir -p "$build"
build=$(cd "$build" && pwd)

# Run one proof and report its result
prove() {
  local sby=$1
  local name
  name=$(basename "$sby" .sby)
  echo "formal: $name started"
  (cd "$here" && sby -f -d "$build/$name" "$name.sby" > "$build/$name.log" 2>&1)
  local result
  result=$(awk '{print $1; exit}' "$build/$name/status" 2>/dev/null)
  result=${result:-ERROR}
  local depth
  depth=$(awk '$1 == "depth" {print $2}' "$sby")
  local mode
  mode=$(awk '$1 == "mode" {print $2}' "$sby")
  local engine
  engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$sby")
  local scope="unbounded, $engine"
  if [ "$mode" = "cover" ]; then
    scope="cover, depth ${depth:-20}, $engine"
  elif [ "$mode" = "bmc" ]; then
    scope="bounded, depth ${depth:-20}, $engine"
  elif [ "${engine%% *}" = "smtbmc" ]; then
    scope="unbounded, k-induction depth ${depth:-20}, $engine"
  fi
  echo "$name $result $scope" > "$build/$name.result"
  echo "formal: $name $result ($scope)"
}

export -f prove
export build here

# Run the proofs side by side, the longest time-outs first
rm -f "$build"/*.result
for sby in "$here"/*.sby; do
  echo "$(awk '$1 == "timeout" {print $2}' "$sby") $sby"
done | sort -k1,1nr -k2 | cut -d' ' -f2 | xargs -P "$jobs" -I{} bash -c 'prove {}'

# Summarize, counting an undecided proof as a failure
echo "formal: summary"
status=0
for sby in "$here"/*.sby; do
  name=$(basename "$sby" .sby)
  line=$(cat "$build/$name.result" 2>/dev/null || echo "$name ERROR unknown")
  echo "  $line"
  case $line in
    *" PASS "*) ;;
    *) status=1 ;;
  esac
done

if [ $status -ne 0 ]; then
  echo "formal: FAILED, see the logs in $build"
else
  echo "formal: every proof passed"
fi
exit $status

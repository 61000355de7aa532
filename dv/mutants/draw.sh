#!/usr/bin/env bash
# Draw mutant lines into dv/mutants/mutants.tsv
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
lines="python3 dv/mutants/lines.py"

usage() {
  echo "usage: dv/mutants/draw.sh [--block B]               first draw, 15 control and 15 data lines"
  echo "       dv/mutants/draw.sh [--block B] --add C D     append C control and D data lines"
  echo "       B is l1d (the default) or home; the first draw of home appends to the table"
  exit 2
}

block=l1d
if [[ $# -ge 2 && "$1" == --block ]]; then
  block=$2
  shift 2
fi
[[ "$block" == l1d || "$block" == home ]] || usage

control=15
data=15
if [[ "$block" == home && $# -eq 0 ]]; then
  [[ -f "$table" ]] || { echo "draw: draw the l1d block first"; exit 1; }
  if awk -F'\t' '$3 ~ /^rtl\/bb_home_/ { found = 1 } END { exit !found }' "$table"; then
    echo "draw: $table has home rows already, use --add to append a draw"
    exit 1
  fi
elif [[ $# -gt 0 ]]; then
  [[ $# -eq 3 && "$1" == --add ]] || usage
  [[ -f "$table" ]] || { echo "draw: no table to add to, run without --add first"; exit 1; }
  control=$2
  data=$3
elif [[ -f "$table" ]]; then
  echo "draw: $table exists and its rows are never redrawn, use --add to append a draw"
  exit 1
fi

# Fixed byte stream for shuf, so a draw repeats exactly
random_bytes() {
  local i
  for ((i = 0; i < 1024; i++)); do
    printf '%s %d' "$1" "$i" | sha256sum | cut -c1-64
  done | xxd -r -p
}

# Test most likely to kill a mutant on one line
test_for() {
  local file=$1 number=$2 text=${3,,}
  case "$file" in
    rtl/bb_store_buffer.sv) echo "unit bb_store_buffer_tb unit 1" ;;
    rtl/bb_amo_alu.sv) echo "unit bb_amo_alu_tb unit 1" ;;
    rtl/bb_fabric_port.sv | rtl/bb_credit_counter.sv) echo "unit bb_fabric_port_tb unit 1" ;;
    rtl/bb_mshr_*.sv) echo "unit bb_mshr_file_tb unit 1" ;;
    rtl/bb_snoop_ctrl.sv)
      if $lines blocks "$file" "$number" | grep -q '^else .*SNOOP_FILTER_EN'; then
        echo "unit bb_snoop_ctrl_tb SNOOP_FILTER_EN=0 1"
      else
        echo "unit bb_snoop_ctrl_tb SNOOP_FILTER_EN=1 1"
      fi
      ;;
    rtl/bb_lr_reservation.sv) echo "top lrsc default 1" ;;
    rtl/bb_victim_buffer.sv)
      if [[ "$text" =~ snp|snoop ]]; then echo "top snoop_victim default 1"; else echo "top evictions default 1"; fi
      ;;
    rtl/bb_arrays.sv)
      if [[ "$text" =~ bank|phase|_en ]]; then echo "top bank_enables default 1"; else echo "top hits_misses default 1"; fi
      ;;
    rtl/bb_power_ctrl.sv | rtl/bb_apb_regs.sv | rtl/bb_event_counters.sv) echo "top smoke default 1" ;;
    rtl/bb_home_regs.sv) echo "home registers home 1" ;;
    rtl/bb_home_io_port.sv) echo "home random_io home 2" ;;
    rtl/bb_home_*.sv)
      if [[ "$text" =~ amo|atomic ]]; then echo "home random_atomic home 2"
      elif [[ "$text" =~ io_|read_once|write_unique|comp ]]; then echo "home random_io home 2"
      else echo "home random home 2"
      fi
      ;;
    *)
      if [[ "$text" =~ amo ]]; then echo "top amo default 1"
      elif [[ "$text" =~ (^|[^a-z])(lr|sc|resv)([^a-z]|$)|reserv ]]; then echo "top lrsc default 1"
      elif [[ "$text" =~ fence ]]; then echo "top fence default 1"
      elif [[ "$text" =~ sb_|store|drain ]]; then echo "top store_buffer default 1"
      elif [[ "$text" =~ snp|snoop ]]; then echo "top snoop_states default 1"
      elif [[ "$text" =~ replay|rq_|miss|mshr ]]; then echo "top hits_misses default 1"
      else echo "top random default 1"
      fi
      ;;
  esac
}

# Start the table with its header
if [[ ! -f "$table" ]]; then
  {
    echo "# Mutant table. Every row is a deliberate test bug. run.sh applies it to a copy of the"
    echo "# repository under build/mutants and never to rtl/. Rows are only appended by draw.sh."
    printf 'id\tunit\tfile\tline\tclass\tfault\told\tnew\tkind\ttest\tbuild\tseed\tstatus\n'
  } >"$table"
fi

# List candidates that are not in the table yet
last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0 } END { print n + 0 }' "$table")
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
echo "draw: listing candidate lines"
$lines list "$block" | awk -F'\t' 'NR == FNR { if ($1 ~ /^m[0-9]+$/) taken[$3 ":" $4] = 1; next }
                         !(($2 ":" $3) in taken)' "$table" - >"$candidates"
for class in control data; do
  echo "draw: $(awk -F'\t' -v c=$class '$4 == c' "$candidates" | wc -l) $class lines"
done

# Name the byte stream of a block; the l1d name keeps its earlier draws repeatable
seed_name() {
  if [[ "$block" == l1d ]]; then echo "bushbaby-l1d"; else echo "bushbaby-$block"; fi
}

# Draw each class and pick its fault
id=$last
for class in control data; do
  count=$control
  [[ $class == data ]] && count=$data
  ((count > 0)) || continue
  while IFS=$'\t' read -r unit file number _ _; do
    id=$((id + 1))
    IFS=$'\t' read -r fault old new < <($lines fault "$file" "$number")
    read -r kind test build seed < <(test_for "$file" "$number" "$old")
    printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\topen\n' "$id" "$unit" "$file" "$number" \
      "$class" "$fault" "$old" "$new" "$kind" "$test" "$build" "$seed" >>"$table"
    printf 'draw: m%03d %s:%s %s %s\n' "$id" "$file" "$number" "$class" "$fault"
  done < <(awk -F'\t' -v c=$class '$4 == c' "$candidates" |
           shuf -n "$count" --random-source=<(random_bytes "$(seed_name) $class after m$last"))
done

echo "draw: $((id - last)) rows added to $table"

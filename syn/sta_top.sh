#!/bin/bash
# usage: LIB_FILES=<libs> syn/sta_top.sh <gate dir> <block array model> <work dir>
# STA_JOBS parts are timed at once (2)
set -o pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
gate=$1
array=$2
work=$3
jobs=${STA_JOBS:-2}
glue="irz_gate_top irz_spmv_path"
export root gate work
export SDC_FILE=$root/syn/constraint.sdc

# largest part first
parts=$(awk '$1 == "done" { sub("cells=", "", $3); print $3, $2 }' "$gate/parts.txt" | sort -k2,2 -u |
  sort -rn | awk '{ print $2 }' | grep -vxF "${glue// /$'\n'}")
if [ -z "$parts" ]; then
  echo "no parts in $gate/parts.txt"
  exit 1
fi

# opensta takes no parameter list on an instance, and yosys keeps them on black boxes
strip() {
  perl -0777 -pe 's/ #\((?:[^()]|\([^()]*\))*\)(\s+\\?\S+\s+\()/$1/g' \
    "$gate/$1/results/asap7/$1/base/1_2_yosys.v" > "$work/$1.v"
}
export -f strip

# each part alone, then written as its model
rm -f "$work"/*.rpt "$work"/*.lib
echo "$parts" | xargs -P "$jobs" -I{} bash -c '
  strip {} && NETLIST=$work/{}.v DESIGN_NAME={} MODEL=$work/{}.lib \
    sta -no_splash -exit "$root/syn/sta_part.tcl" > "$work/{}.rpt" 2>&1'

# the gates of the modules that hold parts, with every part as its model
models=""
for part in $parts; do
  models="$models $work/$part.lib"
done
if [ -z "$(for part in $parts; do [ -s "$work/$part.lib" ] || echo "$part"; done)" ]; then
  netlists=""
  for module in $glue; do
    strip "$module"
    netlists="$netlists $work/$module.v"
  done
  LIB_FILES="$LIB_FILES$models $array" NETLISTS="$netlists" DESIGN_NAME=irz_gate_top \
    MODELS="$(echo $parts) irz_block_array" GLUE="$glue" \
    sta -no_splash -exit "$root/syn/sta_top.tcl" > "$work/top.rpt" 2>&1
fi

# one line per run; a run without its figures fails
failed=0
worst=""
worst_run=""
figure() {
  local run=$1 slack=$2 detail=$3
  if ! [[ $slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
    echo "$run: no figure ($detail)"
    failed=1
    return
  fi
  echo "$run: worst slack $slack ps $detail"
  if [ -z "$worst" ] || awk -v a="$slack" -v b="$worst" 'BEGIN { exit !(a < b) }'; then
    worst=$slack
    worst_run=$run
  fi
}

for part in $parts; do
  report=$work/$part.rpt
  if [ ! -s "$work/$part.lib" ] || ! grep -q "^model written" "$report"; then
    figure "part $part" "" "$report"
    continue
  fi
  figure "part $part" "$(sed -n 's/^worst slack max //p' "$report")" \
    "$(sed -n 's/^worst path: slack [^ ]* ps //p' "$report")"
done

# the block array levels as its own script timed them
for level in irz_fma_fp32 irz_fma_fp64 irz_mac_int8 irz_block_unit irz_block_array; do
  figure "block array level $level" \
    "$(sed -n "/^$level:\$/{n;s/^worst slack max //p}" "$work/array.log")" "$work/array.log"
done

report=$work/top.rpt
between=$(sed -n 's/^worst path between units: slack \([^ ]*\) ps /\1 /p' "$report" 2> /dev/null)
figure "top with part models" "$(sed -n 's/^worst slack max //p' "$report" 2> /dev/null)" \
  "$(sed -n 's/^worst path: slack [^ ]* ps //p' "$report" 2> /dev/null)"
if [ -n "$between" ]; then
  figure "between units" "${between%% *}" "${between#* }"
else
  figure "between units" "" "$report"
fi

grep -h "^slowest edge at a model input" "$report" 2> /dev/null
for part in $parts; do
  echo "part $part $(grep -h "^run time" "$work/$part.rpt")"
done
echo "top $(grep -h "^run time" "$report")"

if [ $failed -ne 0 ]; then
  echo "incomplete"
  exit 1
fi
echo "worst slack $worst ps ($worst_run)"
awk -v s="$worst" 'BEGIN { exit (s < 0) }'

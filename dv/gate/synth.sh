#!/bin/bash
# usage: dv/gate/synth.sh <work dir> <netlist> <verilog files>
# GATE_SYNTH_JOBS runs at once (3), each stopped after GATE_SYNTH_SECONDS (7200)
set -e -o pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$1
netlist=$2
shift 2
export IRZ_FILES="$*" IRZ_WORK=$work IRZ_ROOT=$root
export TMPDIR=/tmp TERM=${TERM:-dumb}
jobs=${GATE_SYNTH_JOBS:-3}
export IRZ_SECONDS=${GATE_SYNTH_SECONDS:-7200}

# instance under irz_spgemm_top and module name of each part, longest run first; a part
# instantiates the parts below it as black boxes
parts="u_vec_unit irz_vec_unit
u_spmv_path.u_scale irz_scale
u_rd_engine irz_rd_engine
u_accum irz_accum
u_convert irz_convert
u_meta_fetch irz_meta_fetch
u_bcache irz_bcache
u_spmv_path.u_gather irz_spmv_gather
u_cmd_proc irz_cmd_proc
u_spmv_path.gen_unit[0].u_unit irz_spmv_unit_0
u_spmv_path.gen_unit[1].u_unit irz_spmv_unit_1
u_spmv_path.gen_unit[2].u_unit irz_spmv_unit_2
u_spmv_path.gen_unit[3].u_unit irz_spmv_unit_3
u_spmm_gather irz_spmm_gather
u_gemm_feed irz_gemm_feed
u_wr_engine irz_wr_engine
u_out_asm irz_out_asm
u_spmm_src irz_spmm_src
u_spmv_path irz_spmv_path
- irz_gate_top"
names=$(echo "$parts" | awk '{ print $2 }')
export IRZ_NAMES=$(echo $names)

rtlil() {
  echo "$IRZ_WORK/$1/results/asap7/$1/base/1_1_yosys_canonicalize.rtlil"
}

flow() {
  part=$1
  shift
  make -C "$FLOW_HOME" WORK_HOME="$IRZ_WORK/$part" DESIGN_CONFIG="$IRZ_ROOT/syn/config.mk" \
    IRZ_ROOT="$IRZ_ROOT" IRZ_TOP="$part" IRZ_VERILOG_FILES="$IRZ_FILES" SYNTH_MEMORY_MAX_BITS=8192 "$@"
}
export -f flow rtlil

# one elaboration of the whole top
flow irz_gate_top SYNTH_BLACKBOXES=irz_block_array \
  SYNTH_CANONICALIZE_TCL="$root/dv/gate/irz_gate_synth.tcl" "$(rtlil irz_gate_top)" \
  > "$work/canonicalize.log" 2>&1

# every part renamed, with its instances retyped
echo "read_rtlil $(rtlil irz_gate_top)" > "$work/rename.ys"
echo "$parts" | while read -r path name; do
  [ "$path" = - ] && continue
  module=$(awk -v suffix="\$irz_gate_top.u_top.$path" '/^module / {
    name = substr($2, 2)
    if (substr(name, length(name) - length(suffix) + 1) == suffix) { print name; exit }
  }' "$(rtlil irz_gate_top)")
  printf 'rename %s %s\nchtype -map %s %s\n' "$module" "$name" "$module" "$name"
done >> "$work/rename.ys"
echo "write_rtlil $work/whole.rtlil" >> "$work/rename.ys"
yosys -q -s "$work/rename.ys" > "$work/rename.log" 2>&1

# each part from its own copy, the others as black boxes that keep_hierarchy gives a nominal cost
echo "$names" | xargs -P "$jobs" -I{} bash -c '
  start=$(date +%s)
  others=$(printf " %s" $IRZ_NAMES | sed "s/ {}\b//")
  mkdir -p "$(dirname "$(rtlil {})")"
  if yosys -q -p "read_rtlil $IRZ_WORK/whole.rtlil; blackbox$others;
       setattr -mod -set gate_cost_equivalent 1 $(printf " =%s" $others); hierarchy -top {};
       write_rtlil $(rtlil {})" > "$IRZ_WORK/{}.log" 2>&1 &&
     timeout "$IRZ_SECONDS" bash -c "flow {} do-yosys" >> "$IRZ_WORK/{}.log" 2>&1; then
    result=done
  else
    result=FAIL
  fi
  stat=$IRZ_WORK/{}/reports/asap7/{}/base/synth_stat.txt
  cells=$(grep -E "^ +[0-9]+ +[0-9.E+]+ +cells$" "$stat" 2> /dev/null | tail -1 | awk "{ print \$1 }")
  echo "$result {} cells=${cells:-none} seconds=$(($(date +%s) - start))" | tee -a "$IRZ_WORK/parts.txt"
  [ $result = done ]'

# black box instances keep their part names, so the parts join by concatenation
for name in $names; do
  cat "$work/$name/results/asap7/$name/base/1_2_yosys.v"
done > "$netlist"

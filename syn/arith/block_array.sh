#!/bin/sh
# usage: [REUSE=1] syn/arith/block_array.sh
# REUSE keeps the netlists already built and only times them again
set -e
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
build=$(mkdir -p "$build" && cd "$build" && pwd)/arith-synth
lanes="irz_fma_fp32 irz_fma_fp64 irz_mac_int8"
sdc=$root/syn/constraint.sdc
export TMPDIR=/tmp TERM=${TERM:-dumb}

netlist() {
  echo "$build/$1/results/asap7/$1/base/1_2_yosys.v"
}

synth() {
  module=$1
  shift
  if [ -n "$REUSE" ] && [ -f "$(netlist "$module")" ]; then
    return
  fi
  rm -rf "${build:?}/$module"
  mkdir -p "$build/$module"
  make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/arith/config.mk" DESIGN_NAME="$module" \
    WORK_HOME="$build/$module" "$@" "$(netlist "$module")" > "$build/$module/flow.log" 2>&1
}

# cell count and area of one level, without its black boxes
stat() {
  grep -E "^ +[0-9]+ +[0-9.E+]+ +cells$|Chip area" \
    "$build/$1/reports/asap7/$1/base/synth_stat.txt" | tail -2
}

model() {
  LIB_FILES="$libs $2" NETLIST=$build/$1/sta.v DESIGN_NAME=$1 MODEL=$build/$1.lib \
    sta -no_splash -exit "$root/syn/arith/model.tcl" > "$build/$1/model.log" 2>&1
}

libs=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/arith/config.mk" print-LIB_FILES 2>/dev/null |
  sed -n 's/^LIB_FILES: //p')

# lanes alone
lane_models=""
for lane in $lanes; do
  synth "$lane"
  echo "$lane:"
  BUILD=$(dirname "$build") "$root/syn/arith/sta.sh" "$lane"
  stat "$lane"
  model "$lane"
  lane_models="$lane_models $build/$lane.lib"
done

# block unit around the lane models
synth irz_block_unit SYNTH_BLACKBOXES="$lanes" SDC_FILE="$sdc"
echo "irz_block_unit:"
BUILD=$(dirname "$build") "$root/syn/arith/sta.sh" irz_block_unit "$sdc" "$lane_models"
stat irz_block_unit
model irz_block_unit "$lane_models"

# array around the block unit model, flat because hierarchical mapping needs an area for the black
# box, and with the area script because its operand buffers and multiplexers make one large module
synth irz_block_array SYNTH_BLACKBOXES=irz_block_unit SDC_FILE="$sdc" ABC_AREA=1
echo "irz_block_array:"
BUILD=$(dirname "$build") "$root/syn/arith/sta.sh" irz_block_array "$sdc" "$build/irz_block_unit.lib"
stat irz_block_array
model irz_block_array "$build/irz_block_unit.lib"

#!/bin/sh
# usage: syn/arith/sta.sh <module> [sdc [extra libs]] ; times <build>/arith-synth/<module> at the slow corner
set -e
module=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
sdc=${2:-$root/syn/arith/constraint.sdc}
work=${BUILD:-$root/build}/arith-synth/$module
libs=$(make -s -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/arith/config.mk" DESIGN_NAME="$module" \
  print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: //p')
# opensta takes no parameter list on an instance, and yosys keeps them on black boxes
perl -0777 -pe 's/ #\((?:[^()]|\([^()]*\))*\)(\s+\\?\S+\s+\()/$1/g' \
  "$work/results/asap7/$module/base/1_2_yosys.v" > "$work/sta.v"
LIB_FILES="$libs $3" NETLIST=$work/sta.v DESIGN_NAME=$module \
  SDC_FILE=$sdc sta -no_splash -exit "$root/syn/arith/sta.tcl" > "$work/sta.log" 2>&1
grep -E "^worst slack|^tns" "$work/sta.log"

#!/bin/sh
# usage: syn/arith/sta.sh <module> ; times build/arith-synth/<module> at the slow corner
set -e
module=$1
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/arith-synth/$module
libs=$(make -s -C /opt/orfs/flow DESIGN_CONFIG=$root/syn/arith/config.mk DESIGN_NAME=$module \
  print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: //p')
LIB_FILES="$libs" NETLIST=$work/results/asap7/$module/base/1_2_yosys.v DESIGN_NAME=$module \
  SDC_FILE=$root/syn/arith/constraint.sdc sta -no_splash -exit $root/syn/arith/sta.tcl \
  > "$work/sta.log" 2>&1
grep -E "^worst slack|^tns" "$work/sta.log"

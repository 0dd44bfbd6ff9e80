#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration check for latches, loops and drivers
# =============================================================================
# Usage: syn/elab.sh <file list> <log>
set -euo pipefail
flist=$1
log=$2
mkdir -p "$(dirname "$log")"

yosys -l "$log" -q -p "
  read_slang -D SYNTHESIS -f $flist --top saw_top
  hierarchy -check -top saw_top
  proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
" > /dev/null
echo "elab: $flist clean (no latch, loop, undriven or multiply driven net)"

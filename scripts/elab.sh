#!/usr/bin/env bash
# Yosys elaboration of the whole design: no latch, loop, undriven or multiply driven net.
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab

for name in default smallest; do
  params=""
  if [ "$name" = smallest ]; then
    params="-G BtbEntries=1024 -G FtqDepth=8 -G MshrCount=4 -G PbLines=4"
  fi
  log=build/elab/$name.log
  echo "elab: yosys read_slang ($name)"
  yosys -q -l "$log" -p "
    read_slang -f rtl/sav.f -f rtl/macros.f --top sav_top $params
    hierarchy -check -top sav_top
    proc
    select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
    check -assert
  "
done
echo "elab: PASS"

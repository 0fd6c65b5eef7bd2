#!/usr/bin/env bash
# Yosys elaboration of the whole design (gshare and TAGE builds) and of sav_tage: no latch,
# loop, undriven or multiply driven net.
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab

smallest="-G BtbEntries=1024 -G FtqDepth=8 -G MshrCount=4 -G PbLines=4"
declare -A builds=(
  [default]=""
  [smallest]="$smallest"
  [default-tage]="-G UseTage=1"
  [smallest-tage]="$smallest -G UseTage=1 -G TageTaggedEntries=256"
)

for name in default smallest default-tage smallest-tage; do
  params=${builds[$name]}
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

for name in default smallest; do
  params=""
  if [ "$name" = smallest ]; then
    params="-G IdCount=8 -G TaggedEntries=256"
  fi
  log=build/elab/tage-$name.log
  echo "elab: yosys read_slang sav_tage ($name)"
  yosys -q -l "$log" -p "
    read_slang -f rtl/tage.f -f rtl/tage_macros.f --top sav_tage $params
    hierarchy -check -top sav_tage
    proc
    select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
    check -assert
  "
done
echo "elab: PASS"

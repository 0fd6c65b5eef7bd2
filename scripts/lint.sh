#!/usr/bin/env bash
# Verilator -Wall and slang on the default and smallest builds of sav_top (gshare and TAGE)
# and of sav_tage, and Verible formatting.
set -euo pipefail
cd "$(dirname "$0")/.."

smallest="-GBtbEntries=1024 -GFtqDepth=8 -GMshrCount=4 -GPbLines=4"
declare -A builds=(
  [default]=""
  [smallest]="$smallest"
  [default-tage]="-GUseTage=1"
  [smallest-tage]="$smallest -GUseTage=1 -GTageTaggedEntries=256"
)

for name in default smallest default-tage smallest-tage; do
  params=${builds[$name]}
  echo "lint: verilator -Wall ($name)"
  # shellcheck disable=SC2086
  verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/sav.f -f rtl/macros.f \
    --top-module sav_top $params
  echo "lint: slang ($name)"
  # shellcheck disable=SC2086
  slang --quiet -f rtl/sav.f -f rtl/macros.f -f rtl/sim.f --top sav_top $params
done

declare -A tage_builds=(
  [default]=""
  [smallest]="-GIdCount=8 -GTaggedEntries=256"
)

for name in default smallest; do
  params=${tage_builds[$name]}
  echo "lint: verilator -Wall sav_tage ($name)"
  # shellcheck disable=SC2086
  verilator --lint-only -Wall rtl/lint_waivers.vlt -f rtl/tage.f -f rtl/tage_macros.f \
    --top-module sav_tage $params
  echo "lint: slang sav_tage ($name)"
  # shellcheck disable=SC2086
  slang --quiet -f rtl/tage.f -f rtl/tage_macros.f -f rtl/tage_sim.f --top sav_tage $params
done

echo "lint: verible format"
mapfile -t sources < <(find rtl dv -name '*.sv' | sort)
unformatted=0
for source in "${sources[@]}"; do
  if ! verible-verilog-format --verify "$source" >/dev/null 2>&1; then
    echo "lint: not formatted with Verible: $source"
    unformatted=1
  fi
done
[ "$unformatted" -eq 0 ]
echo "lint: PASS"

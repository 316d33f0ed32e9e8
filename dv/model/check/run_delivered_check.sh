#!/usr/bin/env bash
# Runs ds_uncorrectable on the xgspon_w64 build with its codeword dump, then
# checks every delivered codeword against reedsolo.
set -euo pipefail

out=${1:?usage: run_delivered_check.sh OUTDIR}
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../.." && pwd)
root=${HARNESS_ROOT:-$out/top}
mkdir -p "$out"

cd "$repo"
env -u MAKEFLAGS -u MAKELEVEL make -f dv/top/top.mk BUILD=xgspon_w64 TEST=ds_uncorrectable \
  SEED=1 SIM=verilator TOP_BUILD_ROOT="$root" PLUSARGS=+dump run

dump="$root/xgspon_w64_verilator/ds_uncorrectable_64_1.txt"
[ -s "$dump" ] || { echo "FAIL delivered_reedsolo: no dump at $dump"; exit 1; }
if python3 "$here/check_delivered.py" "$dump"; then
  echo "PASS delivered_reedsolo"
else
  echo "FAIL delivered_reedsolo"
  exit 1
fi

#!/usr/bin/env bash
# Checks every codeword that ds_uncorrectable delivers on the xgspon_w64
# build against reedsolo, from the run's codeword dump.
set -euo pipefail

out=${1:?usage: run_delivered_check.sh OUTDIR}
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../.." && pwd)
root=${HARNESS_ROOT:-$out/top}
mkdir -p "$out"

cd "$repo"
binary="$root/xgspon_w64_verilator/Vtb_top"
dump="$root/xgspon_w64_verilator/ds_uncorrectable_64_1.txt"
record="$(dirname "$out")/ds_uncorrectable.verilator.result"

# The test list runs ds_uncorrectable with the dump, and make starts this
# check after it. Its dump is read where the record beside this one passed
# after the dump was written, and the dump is newer than the harness.
# Otherwise the test runs here with the dump.
if [[ -s $dump && -f $record && $binary -ot $dump && $dump -ot $record ]] &&
  grep -q '^PASS' "$record"; then
  echo "reading the dump of the passing run in $record"
else
  env -u MAKEFLAGS -u MAKELEVEL make -f dv/top/top.mk BUILD=xgspon_w64 TEST=ds_uncorrectable \
    SEED=1 SIM=verilator TOP_BUILD_ROOT="$root" PLUSARGS=+dump run
fi

[ -s "$dump" ] || { echo "FAIL delivered_reedsolo: no dump at $dump"; exit 1; }
if python3 "$here/check_delivered.py" "$dump"; then
  echo "PASS delivered_reedsolo"
else
  echo "FAIL delivered_reedsolo"
  exit 1
fi

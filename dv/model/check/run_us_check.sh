#!/usr/bin/env bash
# Runs us_random on the xgspon_w64 and xgpon_w32 builds with the burst dump,
# then checks every sent codeword against reedsolo and the keystream of a
# few seeds against NumPy. The simulation result counts too.
set -uo pipefail

out=${1:?usage: run_us_check.sh OUTDIR}
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../.." && pwd)
root=${HARNESS_ROOT:-$out/top}
plusargs="+dump +grants=${US_CHECK_GRANTS:-1200} +segments=2"
mkdir -p "$out"

cd "$repo" || exit 1
status=0
for build in xgspon_w64 xgpon_w32; do
  width=${build##*_w}
  if ! env -u MAKEFLAGS -u MAKELEVEL make -f dv/top/top.mk BUILD=$build TEST=us_random SEED=1 SIM=verilator \
    TOP_BUILD_ROOT="$root" PLUSARGS="$plusargs" run; then
    status=1
  fi
  dump="$root/${build}_verilator/us_dump_us_random_${width}_1.txt"
  if [ ! -s "$dump" ]; then
    echo "no dump at $dump"
    status=1
    continue
  fi
  python3 "$here/check_us.py" "$dump" || status=1
done

if [ $status -eq 0 ]; then
  echo "PASS us_reedsolo"
else
  echo "FAIL us_reedsolo"
fi
exit $status

#!/usr/bin/env bash
# Decrypts every frame that onu_decrypt_random delivers on the onu_xgspon_w64
# build with cryptography's AES-CTR, from the run's frame dump, and compares
# it with the payload delivered. The dump must hold as many frames as the
# run's cover-point record counts decrypted at the port.
set -euo pipefail

out=${1:?usage: run_decrypt_check.sh OUTDIR}
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../.." && pwd)
root=${HARNESS_ROOT:-$out/top}
list=${TEST_LIST:-dv/tests.list}
mkdir -p "$out"

cd "$repo"
id=onu_decrypt_random_xgspon_w64
build=onu_xgspon_w64
binary="$root/${build}_verilator/Vtb_top"
dump="$root/${build}_verilator/decrypt_frames.txt"
record="$(dirname "$out")/$id.verilator.result"
bins="$(dirname "$out")/$id.verilator.bins"

# the run made here takes the seed and plusargs of the test's line in the list
read -r -a line < <(awk -v n="$id" '$1 == n && !/^[[:space:]]*#/' "$list") || true
if [[ ${#line[@]} -lt 4 || ${line[1]} != top || ${line[2]} != "$build" ]]; then
  echo "FAIL decrypted_cryptography: no top-level test $id on $build in $list"
  exit 1
fi
test=${line[3]}
seed=1
plusargs=()
for field in "${line[@]:4}"; do
  case $field in
    seed=*) seed=${field#*=} ;;
    +*) plusargs+=("$field") ;;
  esac
done

# The test list runs the test, and make starts this check after it. Its dump
# is read where the record beside this one passed after the dump was written,
# and the dump is newer than the harness. Otherwise the test runs here.
if [[ -s $dump && -f $record && $binary -ot $dump && $dump -ot $record ]] &&
  grep -q '^PASS' "$record"; then
  echo "reading the dump of the passing run in $record"
else
  rm -f "$dump"
  bins="$out/$id.bins"
  rm -f "$bins"
  env -u MAKEFLAGS -u MAKELEVEL make -f dv/top/top.mk BUILD="$build" TEST="$test" \
    SEED="$seed" SIM=verilator TOP_BUILD_ROOT="$root" PLUSARGS="${plusargs[*]}" \
    COVERAGE_FILE="$out/$id.dat" run
fi

[ -s "$dump" ] || { echo "FAIL decrypted_cryptography: no dump at $dump"; exit 1; }
[ -s "$bins" ] || { echo "FAIL decrypted_cryptography: no cover-point record at $bins"; exit 1; }
frames=$(awk '$1 ~ /^xgtc\.decrypt_slot_[0-3]$/ { sum += $2 } END { print sum + 0 }' "$bins")
echo "$frames frames decrypted at the port in $bins"
if python3 "$here/check_decrypt.py" "$dump" "$frames"; then
  echo "PASS decrypted_cryptography"
else
  echo "FAIL decrypted_cryptography"
  exit 1
fi

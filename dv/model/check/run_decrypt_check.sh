#!/usr/bin/env bash
# Decrypts with cryptography's AES-CTR every frame that the runs below
# deliver decrypted, from each run's frame dump, and compares it with the
# payload delivered. Each dump must hold as many frames as its run's
# cover-point record counts decrypted at the port.
set -euo pipefail

out=${1:?usage: run_decrypt_check.sh OUTDIR}
here=$(cd "$(dirname "$0")" && pwd)
repo=$(cd "$here/../../.." && pwd)
root=${HARNESS_ROOT:-$out/top}
list=${TEST_LIST:-dv/tests.list}
mkdir -p "$out"

# test id and the dump its run writes in the harness folder: random keys,
# slots and ports at XGS-PON W = 64, the longest frames and the largest IFC
# there, and at XG-PON W = 32 the run with the most keys and IFCs
runs=(
  onu_decrypt_random_xgspon_w64:decrypt_frames.txt
  onu_decrypt_long_xgspon_w64:decrypt_long_frames.txt
  onu_decrypt_line_rate_xgpon_w32:decrypt_line_rate_frames.txt
)

# check ID DUMPNAME
check() {
  local id=$1 name=$2
  local -a line=() plusargs=()
  local test build binary dump record bins field frames seed=1

  # the run made here takes the seed and plusargs of the test's line in the list
  read -r -a line < <(awk -v n="$id" '$1 == n && !/^[[:space:]]*#/' "$list") || true
  if [[ ${#line[@]} -lt 4 || ${line[1]} != top ]]; then
    echo "FAIL decrypted_cryptography: no top-level test $id in $list"
    return 1
  fi
  build=${line[2]}
  test=${line[3]}
  for field in "${line[@]:4}"; do
    case $field in
      seed=*) seed=${field#*=} ;;
      +*) plusargs+=("$field") ;;
    esac
  done
  binary="$root/${build}_verilator/Vtb_top"
  dump="$root/${build}_verilator/$name"
  record="$(dirname "$out")/$id.verilator.result"
  bins="$(dirname "$out")/$id.verilator.bins"

  # The test list runs the test, and make starts this check after it. Its
  # dump is read where the record beside this one passed after the dump was
  # written, the dump is newer than the harness and the cover-point record
  # lies beside the result. Otherwise the test runs here.
  if [[ -s $dump && -f $record && -s $bins && $binary -ot $dump && $dump -ot $record ]] &&
    grep -q '^PASS' "$record"; then
    echo "$id: reading the dump of the passing run in $record"
  else
    rm -f "$dump"
    bins="$out/$id.bins"
    rm -f "$bins"
    if ! env -u MAKEFLAGS -u MAKELEVEL make -f dv/top/top.mk BUILD="$build" TEST="$test" \
      SEED="$seed" SIM=verilator TOP_BUILD_ROOT="$root" PLUSARGS="${plusargs[*]}" \
      COVERAGE_FILE="$out/$id.dat" run; then
      echo "FAIL decrypted_cryptography: the run of $id failed"
      return 1
    fi
  fi

  [ -s "$dump" ] || { echo "FAIL decrypted_cryptography: no dump at $dump"; return 1; }
  [ -s "$bins" ] || { echo "FAIL decrypted_cryptography: no cover-point record at $bins"; return 1; }
  frames=$(awk '$1 ~ /^xgtc\.decrypt_slot_[0-3]$/ { sum += $2 } END { print sum + 0 }' "$bins")
  echo "$id: $frames frames decrypted at the port in $bins"
  python3 "$here/check_decrypt.py" "$dump" "$frames"
}

cd "$repo"
failed=0
for run in "${runs[@]}"; do
  check "${run%%:*}" "${run#*:}" || failed=1
done
if [[ $failed -eq 0 ]]; then
  echo "PASS decrypted_cryptography"
else
  echo "FAIL decrypted_cryptography"
  exit 1
fi

#!/usr/bin/env bash
# Builds the model self-tests into BUILD_DIR, runs their own checks, then
# checks their RS, HEC, keystream, framing sublayer field and DBRu CRC outputs
# against reedsolo, galois and NumPy, and their AES counter mode against
# cryptography.
set -euo pipefail

build_dir=${1:?usage: run_model_checks.sh BUILD_DIR}
here=$(cd "$(dirname "$0")" && pwd)
model=$(dirname "$here")
mkdir -p "$build_dir"

# built once and run for a second, so -O1 takes half the time of -O2 in all
mapfile -t library < <(grep -L 'int main' "$model"/*.cpp)
g++ -O1 -std=c++17 -Wall -Wextra -I"$model" "${library[@]}" "$model/model_selftest.cpp" -o "$build_dir/model_selftest"
g++ -O1 -std=c++17 -Wall -Wextra -I"$model" "${library[@]}" "$model/xgtc_selftest.cpp" -o "$build_dir/xgtc_selftest"
g++ -O1 -std=c++17 -Wall -Wextra -I"$model" "${library[@]}" "$model/aes_selftest.cpp" -o "$build_dir/aes_selftest"

status=0
"$build_dir/model_selftest" check 1 || status=1
"$build_dir/model_selftest" dump 7 "$build_dir"
python3 "$here/check_rs.py" "$build_dir/rs_vectors.txt" || status=1
python3 "$here/check_hec.py" "$build_dir/hec_vectors.txt" || status=1
python3 "$here/check_keystream.py" "$build_dir/keystream_vectors.txt" || status=1
"$build_dir/xgtc_selftest" check 1 || status=1
"$build_dir/xgtc_selftest" dump 7 "$build_dir" || status=1
python3 "$here/check_xgtc_hec.py" "$build_dir/xgtc_hec_vectors.txt" || status=1
python3 "$here/check_xgtc_crc.py" "$build_dir/xgtc_crc_vectors.txt" || status=1
(cd "$build_dir" && ./aes_selftest check 1) || status=1
"$build_dir/aes_selftest" dump 7 "$build_dir" || status=1
python3 "$here/check_aes.py" "$build_dir/aes_vectors.txt" || status=1
if [ $status -eq 0 ]; then
  echo "PASS model_selftest"
else
  echo "FAIL model_selftest"
fi
exit $status

#!/usr/bin/env bash
# usage: dv/mutants/run_mutant.sh ID [OUTDIR]
#        dv/mutants/run_mutant.sh --summary OUTDIR ID..
# run from the repository root; reads MUTANT_TABLE, MUTANT_WAIVERS,
# MUTANT_TIMEOUT, MUTANT_BASELINE_FROM and the variables of dv/run_test.sh

# The record OUTDIR/ID.result is one line starting with killed, survived,
# no-build, line-gone, removed or error. The script exits 0 once it is
# written, so the other mutants still run.
set -uo pipefail

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
waiver_limit=2
export PYTHONDONTWRITEBYTECODE=1

# chain testbenches that the test list does not name yet
fallback_tests=(
  "psbd_w32 sv dv/psbd tb_psbd_chain WIDTH=32"
  "psbd_w64 sv dv/psbd tb_psbd_chain WIDTH=64"
)

# summary: every record, the counts, and a failure for an unwaived survivor
if [[ ${1:-} == --summary ]]; then
  out=$2
  shift 2
  killed=0
  equivalent=0
  survived=0
  waived=0
  other=0
  for id in "$@"; do
    result=$out/$id.result
    if [[ ! -f $result ]]; then
      echo "error $id (no record)"
      other=$((other + 1))
      continue
    fi
    cat "$result"
    case $(cut -d' ' -f1 "$result") in
      killed) killed=$((killed + 1)) ;;
      equivalent) equivalent=$((equivalent + 1)) ;;
      survived)
        if [[ -f $waivers ]] &&
          awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$waivers"; then
          waived=$((waived + 1))
        else
          survived=$((survived + 1))
        fi
        ;;
      *) other=$((other + 1)) ;;
    esac
  done
  echo "$killed killed, $equivalent proved equivalent, $((survived + waived)) survived ($waived waived), $other not run"
  [[ $survived -eq 0 && $other -eq 0 && $waived -le $waiver_limit ]]
  exit
fi

id=$1
out=$(realpath -m "${2:-build/mutants}")
root=$out/$id
tree=$root/tree
result=$out/$id.result
repo=$PWD

mkdir -p "$out"
rm -f "$result"

# the copy and its build are dropped once the verdict is known, and the
# test's log is kept
record() {
  rm -rf "$tree" "${work:-$root/run/none}"
  echo "$1 $id${2:+ $2}" | tee "$result"
  exit 0
}

IFS=$'\t' read -r _ unit file line class operator old new test status < <(
  awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n ${test:-} ]] || record error "(not in $table)"
[[ $status == drawn ]] || record removed "($status)"

# list LIST: the test list with the fallback entry for the row's test
with_fallback() {
  if ! awk -v n="$test" '$1 == n { found = 1 } END { exit !found }' "$1"; then
    for entry in "${fallback_tests[@]}"; do
      if [[ ${entry%% *} == "$test" ]]; then
        echo "$entry" >> "$1"
      fi
    done
  fi
}

# copy of the sources
rm -rf "$root"
mkdir -p "$tree"
cp -r "$repo/rtl" "$repo/dv" "$tree/"
with_fallback "$tree/dv/tests.list"

# the test must pass on the copy without the fault, once per test and sources
source_hash() {
  (cd "$1" && find rtl dv -path dv/mutants -prune -o -type f -print | LC_ALL=C sort |
    xargs cat | sha256sum)
}
sources=$(source_hash "$tree")
baseline=$out/baseline/${sources:0:16}
mkdir -p "$baseline"

# A passing record of the test that the caller's own run has just made in one
# of the folders MUTANT_BASELINE_FROM names serves as the baseline, when the
# copy holds exactly the repository's sources, so the test is not run twice.
reuse_baseline() {
  local folder
  [[ -n ${MUTANT_BASELINE_FROM:-} && $(source_hash "$repo") == "$sources" ]] || return 1
  for folder in $MUTANT_BASELINE_FROM; do
    if grep -q '^PASS' "$folder/$test.verilator.result" 2> /dev/null; then
      cp "$folder/$test.verilator.result" "$baseline/$test.verilator.result"
      echo "baseline from $folder/$test.verilator.result" > "$baseline/$test.verilator.log"
      return 0
    fi
  done
  return 1
}

(
  flock 9
  if [[ ! -f $baseline/$test.verilator.result ]] && ! reuse_baseline; then
    rm -rf "$baseline/$test.tree"
    cp -r "$tree" "$baseline/$test.tree"
    cd "$baseline/$test.tree" || exit 1
    TEST_LIST=dv/tests.list HARNESS_ROOT=$PWD/build/top \
      bash dv/run_test.sh "$baseline" "$test.verilator" > /dev/null
    rm -rf "$baseline/$test.tree"
  fi
) 9> "$baseline/$test.lock"
grep -q '^PASS' "$baseline/$test.verilator.result" 2> /dev/null ||
  record error "$test (fails without the fault, see $baseline/$test.verilator.log)"

# the fault
applied=$(python3 - "$tree/$file" "$line" "$old" "$new" <<'EOF'
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as handle:
    lines = handle.read().split("\n")

# the line may have moved since the draw, but only to a unique match
if number > len(lines) or lines[number - 1].strip() != old:
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        print("gone")
        sys.exit(0)
    number = matches[0]

text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
with open(path, "w") as handle:
    handle.write("\n".join(lines))
print(number)
EOF
)
[[ $applied == gone ]] && record line-gone "$test ($file:$line no longer reads '$old')"
[[ $applied =~ ^[0-9]+$ ]] || record error "$test (fault not applied)"
cmp -s "$repo/$file" "$tree/$file" && record error "$test (fault left $file unchanged)"

# The test runs from the copy, with a harness build of its own. The folders
# lie in the copy as they do in the repository, so the compiler cache finds
# the unchanged harness files under the same relative paths.
start=$SECONDS
(
  cd "$tree" || exit 1
  TEST_LIST=dv/tests.list HARNESS_ROOT=$tree/build/top \
    TEST_TIMEOUT=${MUTANT_TIMEOUT:-${TEST_TIMEOUT:-300}} \
    bash dv/run_test.sh "$root/run" "$test.verilator"
)
elapsed="$((SECONDS - start)) s"

run_result=$root/run/$test.verilator.result
work=$root/run/$test.verilator
log=$root/run/$test.verilator.log
[[ -f $run_result ]] || record error "$test (no test record)"
verdict=$(cut -d' ' -f1 "$run_result")
reason=$(cut -d' ' -f3- "$run_result" | sed -e 's/, see .*//' -e 's/^(//' -e 's/)$//')
where="$test, $file:$applied, $elapsed"

# a survivor with an equivalence proof of its own is proved against the design
proof=$repo/dv/mutants/equivalent/$id.eqy
if [[ $verdict == PASS && -f $proof ]]; then
  rm -rf "$root/eqy"
  mkdir -p "$root/eqy"
  sed -e "s#GOLD/#$repo/rtl/#g" -e "s#GATE/#$tree/rtl/#g" \
    -e "s#WRAP/#$repo/dv/mutants/equivalent/#g" "$proof" > "$root/eqy/$id.eqy"
  if (cd "$root/eqy" && timeout 900 eqy -f "$id.eqy" > eqy.log 2>&1) &&
    [[ -f $root/eqy/$id/PASS ]]; then
    record equivalent "($where, proved by $proof)"
  fi
  record survived "($where, equivalence not proved, see $root/eqy)"
fi

if [[ $verdict == PASS ]]; then
  record survived "($where)"
elif grep -q 'timed out' "$run_result"; then
  record survived "($where, $reason, a time-out is no kill)"
elif [[ -n $(find "$work/obj" "$tree"/build/top/*_verilator -maxdepth 1 -name 'V*' -type f \
  -perm -u+x 2> /dev/null) ]]; then
  record killed "($where, $reason)"
elif grep -Eq "^%(Error|Warning)[^ ]*: $file:" "$log"; then
  record no-build "($where, $(grep -m1 -E "^%(Error|Warning)[^ ]*: $file:" "$log" | cut -c1-120))"
else
  record error "($where, $reason)"
fi

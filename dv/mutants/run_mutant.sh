#!/usr/bin/env bash
# usage: dv/mutants/run_mutant.sh ID [OUTDIR]
#        dv/mutants/run_mutant.sh --proof ID [OUTDIR]
#        dv/mutants/run_mutant.sh --summary OUTDIR ID..
#        dv/mutants/run_mutant.sh --tests ID..
# run from the repository root; reads MUTANT_TABLE, MUTANT_WAIVERS,
# MUTANT_TIMEOUT, MUTANT_BASELINE_FROM, MUTANT_RUNNER, MUTANT_SIM_RUN and the
# variables of dv/run_test.sh

# The record OUTDIR/ID.result is one line starting with killed, survived,
# no-build, line-gone, removed or error. The script exits 0 once it is
# written, so the other mutants still run.
set -uo pipefail

table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
waiver_limit=2
export PYTHONDONTWRITEBYTECODE=1

# Every row runs in the simulator, which compiles a testbench in seconds,
# except the rows below. Each was killed in Verilator but survives in the
# simulator, so it keeps its Verilator run and no kill is lost.
verilator_rows=(
)

# runner ID: the runner of a row, or MUTANT_RUNNER where it is set
runner_of() {
  local row
  if [[ -n ${MUTANT_RUNNER:-} ]]; then
    echo "$MUTANT_RUNNER"
    return
  fi
  for row in "${verilator_rows[@]}"; do
    if [[ ${row%% *} == "$1" ]]; then
      echo verilator
      return
    fi
  done
  echo "${SIM_TAG:-}"
}

# the test id of each row, as ID:NAME.RUNNER
if [[ ${1:-} == --tests ]]; then
  shift
  for id in "$@"; do
    test=$(awk -F'\t' -v id="$id" '$1 == id { print $9 }' "$table")
    echo "$id:$test.$(runner_of "$id")"
  done
  exit 0
fi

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

# With --proof only the equivalence proof of the row runs, on a copy of its
# own, and its record OUTDIR/proof/ID.proof serves the row's own run later
# in the goal. The proofs are the longest single jobs, so make starts them
# first instead of after the test that the row survives.
proof_only=0
if [[ ${1:-} == --proof ]]; then
  proof_only=1
  shift
fi

id=$1
out=$(realpath -m "${2:-build/mutants}")
root=$out/$id
result=$out/$id.result
proof_root=$out/proof/$id
proof_result=$out/proof/$id.proof
if ((proof_only)); then
  root=$proof_root
  result=$proof_result
fi
tree=$root/tree
repo=$PWD
proof=$repo/dv/mutants/equivalent/$id.eqy

mkdir -p "$(dirname "$result")"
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

# apply_fault: the row's line changed in the copy, with its line number in
# applied
apply_fault() {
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
}

# The proof compares the design's RTL with the copy's. Its record names the
# sources it was made on, so that a record left by an earlier goal or made
# on other sources is not taken.
proof_key() {
  (cd "$repo" && find rtl dv/mutants/equivalent -type f | LC_ALL=C sort | xargs cat
    cat "$tree/$file") | sha256sum | cut -c1-16
}

# prove FOLDER: the equivalence proof of the copy against the design, run in
# FOLDER, true once proved
prove() {
  rm -rf "$1"
  mkdir -p "$1"
  sed -e "s#GOLD/#$repo/rtl/#g" -e "s#GATE/#$tree/rtl/#g" \
    -e "s#WRAP/#$repo/dv/mutants/equivalent/#g" "$proof" > "$1/$id.eqy"
  (cd "$1" && timeout 900 eqy -f "$id.eqy" > eqy.log 2>&1) && [[ -f $1/$id/PASS ]]
}

if ((proof_only)); then
  [[ -f $proof ]] || record error "(no equivalence proof $proof)"
  rm -rf "$root"
  mkdir -p "$tree"
  cp -r "$repo/rtl" "$tree/"
  apply_fault
  key=$(proof_key)
  if prove "$root/eqy"; then
    record proved "$key"
  fi
  record not-proved "$key (see $root/eqy)"
fi

runner=$(runner_of "$id")
[[ -n $runner ]] || record error "$test (no simulator configured, SIM_TAG is empty)"
run_id=$test.$runner

# The mutant's simulator run goes through a hook that also tells refused
# sources from a failed run, in the file outcome of the run's folder.
sim_run=${SIM_RUN:-}
if [[ $runner != verilator ]]; then
  [[ -n $sim_run && -n ${MUTANT_SIM_RUN:-} ]] ||
    record error "$test (SIM_RUN or MUTANT_SIM_RUN not set, run it through make)"
  sim_run=$MUTANT_SIM_RUN
fi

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

# copy of the sources, with the register headers that the harness includes
rm -rf "$root"
mkdir -p "$tree"
cp -r "$repo/rtl" "$repo/dv" "$repo/tools" "$repo/sw" "$repo/syn" "$tree/"
with_fallback "$tree/dv/tests.list"

# the test must pass on the copy without the fault, once per test and sources
source_hash() {
  (cd "$1" && find rtl dv tools sw syn -path dv/mutants -prune -o -type f -print | LC_ALL=C sort |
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
    if grep -q '^PASS' "$folder/$run_id.result" 2> /dev/null; then
      cp "$folder/$run_id.result" "$baseline/$run_id.result"
      echo "baseline from $folder/$run_id.result" > "$baseline/$run_id.log"
      return 0
    fi
  done
  return 1
}

# A generated input depends on its generator and seed alone, so the copy's
# test list names the folder of the test runs' input in place of the
# generator, made here if those runs have not made it.
read -r -a entry < <(awk -v n="$test" '$1 == n && !/^[[:space:]]*#/' "$tree/dv/tests.list")
generator=
seed=1
for field in "${entry[@]:2}"; do
  case $field in
    gen=*) generator=${field#gen=} ;;
    seed=*) seed=${field#seed=} ;;
  esac
done
if [[ -n $generator ]]; then
  vectors=$(cd "$tree" && VECTOR_CACHE=${VECTOR_CACHE:-$out/vectors} \
    bash dv/run_test.sh --vectors "$generator" "$seed" 2> "$root/vectors.log") ||
    record error "$test (input generator failed, see $root/vectors.log)"
  awk -v n="$test" -v generated="gen=$generator" -v named="+vectors=$vectors" '
    $1 == n && !/^[[:space:]]*#/ { for (i = 3; i <= NF; i++) if ($i == generated) $i = named }
    { print }
  ' "$tree/dv/tests.list" > "$tree/dv/tests.list.new" && mv "$tree/dv/tests.list.new" "$tree/dv/tests.list"
fi

(
  flock 9
  if [[ ! -f $baseline/$run_id.result ]] && ! reuse_baseline; then
    rm -rf "$baseline/$run_id.tree"
    cp -r "$tree" "$baseline/$run_id.tree"
    cd "$baseline/$run_id.tree" || exit 1
    TEST_LIST=dv/tests.list HARNESS_ROOT=$PWD/build/top \
      bash dv/run_test.sh "$baseline" "$run_id" > /dev/null
    rm -rf "$baseline/$run_id.tree"
  fi
) 9> "$baseline/$run_id.lock"
grep -q '^PASS' "$baseline/$run_id.result" 2> /dev/null ||
  record error "$run_id (fails without the fault, see $baseline/$run_id.log)"

# the fault
apply_fault

# The test runs from the copy, with a harness build of its own. The folders
# lie in the copy as they do in the repository, so the compiler cache finds
# the unchanged harness files under the same relative paths.
start=$SECONDS
(
  cd "$tree" || exit 1
  TEST_LIST=dv/tests.list HARNESS_ROOT=$tree/build/top SIM_RUN=$sim_run \
    TEST_TIMEOUT=${MUTANT_TIMEOUT:-${TEST_TIMEOUT:-300}} \
    bash dv/run_test.sh "$root/run" "$run_id"
)
elapsed="$((SECONDS - start)) s"

run_result=$root/run/$run_id.result
work=$root/run/$run_id
log=$root/run/$run_id.log
[[ -f $run_result ]] || record error "$run_id (no test record)"
verdict=$(cut -d' ' -f1 "$run_result")
reason=$(cut -d' ' -f3- "$run_result" | sed -e 's/, see .*//' -e 's/^(//' -e 's/)$//')
where="$run_id, $file:$applied, $elapsed"

# A survivor with an equivalence proof of its own is proved against the
# design, or takes the record of the proof made earlier in the goal.
if [[ $verdict == PASS && -f $proof ]]; then
  key=$(proof_key)
  proof_verdict=
  if [[ $(cut -d' ' -f3 "$proof_result" 2> /dev/null) == "$key" ]]; then
    proof_verdict=$(cut -d' ' -f1 "$proof_result")
    proof_folder=$proof_root/eqy
  fi
  if [[ $proof_verdict != proved && $proof_verdict != not-proved ]]; then
    proof_verdict=not-proved
    proof_folder=$root/eqy
    prove "$proof_folder" && proof_verdict=proved
  fi
  if [[ $proof_verdict == proved ]]; then
    record equivalent "($where, proved by $proof)"
  fi
  record survived "($where, equivalence not proved, see $proof_folder)"
fi

if [[ $verdict == PASS ]]; then
  record survived "($where)"
elif grep -q 'timed out' "$run_result"; then
  record survived "($where, $reason, a time-out is no kill)"
elif [[ ${entry[1]:-} == top && $runner != verilator ]]; then
  # A harness test builds its harness with the simulator's front end before
  # the run, so a failed test on a built harness is a kill, and a harness
  # that the simulator refused is no build.
  harness=$tree/build/top/${entry[2]:-}_$runner
  refused=$(grep -m1 -E "(rror|refused).*$file:|$file:.*(rror|refused)" "$harness/build.log" 2> /dev/null |
    cut -c1-120)
  if [[ -x $harness/Vtb_top ]]; then
    record killed "($where, $reason)"
  elif [[ -n $refused ]]; then
    record no-build "($where, $refused)"
  else
    record error "($where, $reason)"
  fi
elif [[ $runner != verilator ]]; then
  # the testbench ran and failed, or the simulator refused the copy
  message=$(sed -n 2p "$work/outcome" 2> /dev/null)
  case $(head -n 1 "$work/outcome" 2> /dev/null) in
    ran) record killed "($where, $reason${message:+, $message})" ;;
    no-build) record no-build "($where${message:+, $message})" ;;
    *) record error "($where, $reason)" ;;
  esac
elif [[ -n $(find "$work/obj" "$tree"/build/top/*_verilator -maxdepth 1 -name 'V*' -type f \
  -perm -u+x 2> /dev/null) ]]; then
  record killed "($where, $reason)"
elif grep -Eq "^%(Error|Warning)[^ ]*: $file:" "$log"; then
  record no-build "($where, $(grep -m1 -E "^%(Error|Warning)[^ ]*: $file:" "$log" | cut -c1-120))"
else
  record error "($where, $reason)"
fi

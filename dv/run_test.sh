#!/usr/bin/env bash
# usage: dv/run_test.sh --ids LIST SIM_TAG [SIM_LIST]
#        dv/run_test.sh --harness LIST SIM_TAG
#        dv/run_test.sh --vectors GENERATOR SEED
#        dv/run_test.sh OUTDIR NAME.RUNNER
# reads TEST_LIST, PYTHON, VERILATOR, SIM_TAG, SIM_RUN, TEST_TIMEOUT,
# HARNESS_ROOT and VECTOR_CACHE, and for coverage runs VERILATOR_EXTRA and
# COVERAGE_DIR

# The record OUTDIR/NAME.RUNNER.result is one line starting with PASS or FAIL.
# The script exits 0 once it is written, so the other tests still run.
set -uo pipefail

list=${TEST_LIST:-dv/tests.list}
python=${PYTHON:-python3}
verilator=${VERILATOR:-verilator}
sim_tag=${SIM_TAG:-}
sim_run=${SIM_RUN:-}
timeout_default=${TEST_TIMEOUT:-300}
harness_root=${HARNESS_ROOT:-$PWD/build/top}
read -r -a verilator_extra <<< "${VERILATOR_EXTRA:-}"
coverage_dir=${COVERAGE_DIR:-}
vector_cache=${VECTOR_CACHE:-}

# vectors GENERATOR SEED: the folder of the generated input, made once per
# generator sources and seed in the folder VECTOR_CACHE and read by every run
# that names them. The runs of one testbench in both runners and at several
# builds then share one generation. A failed generation leaves no folder, so
# the next run tries again and fails in the same way.
vectors() {
  local key folder
  key=$(cat "$(dirname "$1")"/*.py | sha256sum | cut -c1-16)
  folder=$vector_cache/$(basename "$(dirname "$1")")_${key}_seed$2
  mkdir -p "$vector_cache"
  (
    flock 9
    if [[ ! -d $folder ]]; then
      rm -rf "$folder.new"
      "$python" "$1" "$folder.new" "$2" >&2 && mv "$folder.new" "$folder"
    fi
  ) 9> "$folder.lock"
  [[ -d $folder ]] || return 1
  echo "vectors: $folder" >&2
  echo "$folder"
}

# the folder of a generated input, made if missing
if [[ ${1:-} == --vectors ]]; then
  vector_cache=${vector_cache:-$PWD/build/vectors}
  vectors "$2" "$3"
  exit
fi

# test ids: one per script, and per testbench or harness test one for
# Verilator and one for the simulator. With SIM_LIST the simulator runs every
# unit testbench and only the harness tests named there. Tests that set the
# longest time limit come first, so that make starts them before the short
# ones.
if [[ ${1:-} == --ids ]]; then
  sim_list=${4:-}
  # a missing subset list, or a name in it that the test list lacks, gives
  # an id that fails
  if [[ -n $sim_list && ! -f $sim_list ]]; then
    echo "$(basename "$sim_list").$3"
    exit 0
  fi
  awk -v sim="$3" -v sim_list="$sim_list" '
    BEGIN {
      if (sim_list != "") {
        while ((getline line < sim_list) > 0) {
          if (line ~ /^[[:space:]]*(#|$)/) continue
          split(line, word)
          named[word[1]] = 1
        }
      }
    }
    /^[[:space:]]*(#|$)/ { next }
    {
      time = 0
      for (i = 3; i <= NF; i++) if ($i ~ /^timeout=/) time = substr($i, 9)
    }
    $2 == "py" { print time, $1 ".python"; next }
    $2 == "sh" { print time, $1 ".script"; next }
    {
      print time, $1 ".verilator"
      if (sim_list == "" || $2 == "sv" || $1 in named) print time, $1 "." sim
      delete named[$1]
    }
    END { for (name in named) print 0, name "." sim }
  ' "$2" | sort -s -k1,1nr | cut -d' ' -f2
  exit 0
fi

# harness build of each top-level test id, as ID:BUILD.RUNNER
if [[ ${1:-} == --harness ]]; then
  awk -v sim="$3" '$2 == "top" && !/^[[:space:]]*#/ {
    print $1 ".verilator:" $3 ".verilator"; print $1 "." sim ":" $3 "." sim
  }' "$2"
  exit 0
fi

out=$1
id=$2
name=${id%.*}
runner=${id##*.}
work=$out/$id
log=$out/$id.log
result=$out/$id.result

mkdir -p "$out"
out=$(cd "$out" && pwd)
vector_cache=${vector_cache:-$out/vectors}
[[ ${3:-} == --body ]] || rm -f "$result" "$out/$id.bins"

# A failure of a test listed in the known-failure list is recorded as KNOWN
# with the listed reason, so it is reported without failing the run.
known_list=${KNOWN_LIST:-dv/tests_known.list}

record() {
  local verdict=$1 detail=${2:-} reason=
  if [[ $verdict == FAIL && -f $known_list ]]; then
    reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ +/, ""); print; exit }' "$known_list")
    [[ -z $reason ]] || { verdict=KNOWN; detail="known failure: $reason; $detail"; }
  fi
  echo "$verdict $id${detail:+ ($detail)}" > "$result"
  exit 0
}

read -r -a line < <(awk -v n="$name" '$1 == n && !/^[[:space:]]*#/' "$list")
[[ ${#line[@]} -ge 2 ]] || record FAIL "not in $list"
kind=${line[1]}
fields=("${line[@]:2}")

# options
seed=1
limit=$timeout_default
expect=
generator=
optimize=-O0
params=()
plusargs=()
words=()
for field in "${fields[@]}"; do
  case $field in
    seed=*) seed=${field#*=} ;;
    timeout=*) limit=${field#*=} ;;
    pass=*) expect=${field#*=} ;;
    gen=*) generator=${field#*=} ;;
    opt=*) optimize=-O${field#*=} ;;
    +*) plusargs+=("$field") ;;
    [A-Z]*=*) params+=("-G$field") ;;
    *) words+=("$field") ;;
  esac
done

body() {
  set -e

  case $kind in
    sv)
      local dir=${words[0]} top=${words[1]}
      [[ -f $dir/files.f ]] || { echo "FAIL missing $dir/files.f"; return 2; }
      if [[ -n $generator ]]; then
        plusargs+=("+vectors=$(vectors "$generator" "$seed")")
      fi
      if [[ $runner == verilator ]]; then
        # A testbench is built for one run, so its model is compiled as one
        # file, unoptimized unless the list asks for more: most runs take a
        # second or two, and optimizing costs far more compile time than the
        # run saves.
        "$verilator" --binary --timing --assert --x-initial unique --x-assign unique \
          -j 1 -Mdir "$work/obj" -f "$dir/files.f" --top "$top" "${params[@]}" \
          -MAKEFLAGS VM_PARALLEL_BUILDS=0 -MAKEFLAGS OPT_FAST="$optimize" "${verilator_extra[@]}"
        [[ -z $coverage_dir ]] || plusargs+=("+verilator+coverage+file+$coverage_dir/$id.dat")
        "$work/obj/V$top" +verilator+rand+reset+2 "+verilator+seed+$seed" "${plusargs[@]}"
      else
        $sim_run "$work" "$seed" "$top" -f "$dir/files.f" "${params[@]}" "${plusargs[@]}"
      fi
      ;;
    top)
      local build=${words[0]} test=${words[1]}
      local stamp=$harness_root/$build.$runner.stamp
      [[ -f dv/top/top.mk ]] || { echo "FAIL missing dv/top/top.mk"; return 2; }
      if [[ -f $stamp ]] && ! grep -q ok "$stamp"; then
        echo "FAIL harness build, see $harness_root/$build.$runner.log"
        return 2
      fi
      # A Verilator run writes its cover-point counts to NAME.bins beside its
      # coverage data, or beside its record where it is built without coverage.
      local data=
      if [[ $runner == verilator ]]; then
        data=${coverage_dir:-$out}/$id.dat
      fi
      env -u MAKEFLAGS -u MAKELEVEL make -f dv/top/top.mk BUILD="$build" TEST="$test" \
        SEED="$seed" SIM="$runner" TOP_BUILD_ROOT="$harness_root" \
        PLUSARGS="${plusargs[*]}" ${data:+COVERAGE_FILE="$data"} run
      ;;
    py)
      "$python" "${words[0]}" "$work" "${words[@]:1}"
      ;;
    sh)
      bash "${words[0]}" "$work" "${words[@]:1}"
      ;;
    *)
      echo "FAIL unknown kind $kind"
      return 2
      ;;
  esac
}

case $kind in
  sv) expect=${expect:-${words[1]:-}} ;;
  top) expect=${expect:-${words[1]:-}} ;;
  py | sh) expect=${expect:-$(basename "${words[0]:-}" | sed 's/\.[a-z]*$//')} ;;
esac

if [[ ${3:-} == --body ]]; then
  body
  exit
fi

if [[ $runner == "$sim_tag" && -z $sim_run ]]; then
  record FAIL "no simulator configured"
fi

# the body runs again under a time limit
rm -rf "$work"
mkdir -p "$work"
start=$SECONDS
timeout --kill-after=10 "$limit" bash "$0" "$out" "$id" --body > "$log" 2>&1
status=$?
elapsed="$((SECONDS - start)) s"

# processor time of this script and of the run, user and system
times >> "$log"

if [[ $status -eq 124 || $status -eq 137 ]]; then
  record FAIL "timed out after $limit s"
elif [[ $status -ne 0 ]]; then
  reason=$(grep -m1 -E '^(FAIL|%Error|%Fatal)' "$log" | cut -c1-100)
  record FAIL "exit $status${reason:+: $reason}, see $log"
elif grep -Eq '^(FAIL|%Error|%Fatal)' "$log"; then
  record FAIL "failure reported, see $log"
elif ! grep -Eq "^PASS ${expect}([[:space:]].*)?$" "$log"; then
  record FAIL "no line 'PASS $expect', see $log"
fi

# a passing run's build and inputs are not kept, to bound the disk use
rm -rf "$work"
record PASS "$elapsed"

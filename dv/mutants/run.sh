#!/usr/bin/env bash
# Run the rows of mutants.tsv, each on its own copy of rtl/ and dv/
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
out=$root/build/mutants
parallel=1
limit=1800
only=""

usage() {
  echo "usage: run.sh [-j parallel] [-o folder] [-t seconds] [-r first-last] [unit...]" >&2
  exit 2
}

while getopts "j:o:t:r:" option; do
  case $option in
    j) parallel=$OPTARG ;;
    o) out=$OPTARG ;;
    t) limit=$OPTARG ;;
    r) only=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Rows of the chosen units, unit by unit in the order given
declare -A rows=()
declare -A unit_ids=()
ids=()
while IFS=$'\t' read -r id unit rest; do
  [[ $id == \#* || $id == id || -z $id ]] && continue
  if [[ $# -eq 0 || " $* " == *" $unit "* ]]; then
    rows[$id]="$id"$'\t'"$unit"$'\t'"$rest"
    unit_ids[$unit]+=" $id"
    if [[ $# -eq 0 ]]; then ids+=("$id"); fi
  fi
done < "$table"
for unit in "$@"; do
  # shellcheck disable=SC2206
  ids+=(${unit_ids[$unit]:-})
done

# A range of rows (m37-m76), for a new draw
if [[ -n $only ]]; then
  [[ $only =~ ^m([0-9]+)-m([0-9]+)$ ]] || usage
  first=$((10#${BASH_REMATCH[1]})) last=$((10#${BASH_REMATCH[2]}))
  chosen=()
  for id in "${ids[@]}"; do
    number=$((10#${id#m}))
    if [[ $number -ge $first && $number -le $last ]]; then chosen+=("$id"); fi
  done
  ids=("${chosen[@]}")
fi

# Rows held out of the run until their test is settled, each with its reason.
# They are reported, never counted as killed.
held=$root/dv/mutants/held.tsv
declare -A held_out=()
if [[ -f $held ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ $id == \#* || $id == id || -z $id ]] && continue
    if [[ -z $reason ]]; then
      echo "held row $id has no reason" >&2
      exit 1
    fi
    held_out[$id]=$reason
  done < "$held"
fi
if [[ ${#held_out[@]} -gt 0 ]]; then
  kept=()
  for id in "${ids[@]}"; do
    if [[ -n ${held_out[$id]:-} ]]; then
      echo "$id held out, not run: ${held_out[$id]}"
    else
      kept+=("$id")
    fi
  done
  ids=("${kept[@]}")
fi

declare -A waived=()
if [[ -f $waivers ]]; then
  while IFS=$'\t' read -r id reason; do
    [[ $id == \#* || $id == id || -z $id ]] && continue
    if [[ -z $reason ]]; then
      echo "waiver for $id has no reason" >&2
      exit 1
    fi
    waived[$id]=$reason
  done < "$waivers"
fi
if [[ ${#waived[@]} -gt 2 ]]; then
  echo "${#waived[@]} waivers, at most two are allowed" >&2
  exit 1
fi

fresh_copy() {
  local folder=$1
  [[ $folder == "$out"/* ]] || exit 1
  rm -rf "$folder"
  mkdir -p "$folder"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$folder/"
}

# Runs one test in a copy and writes "result<tab>detail" to its result file
run_test() {
  local folder=$1 test=$2 status=0 sim_seconds=0
  (cd "$folder" && timeout "$limit" make --no-print-directory "test-$test" BUILD_DIR=build) \
    > "$folder/make.log" 2>&1 || status=$?

  local log=$folder/build/$test/run.log
  local build_ok
  build_ok=$(find "$folder/build" -name build_ok 2> /dev/null | head -1)
  if [[ -n $build_ok ]]; then
    sim_seconds=$(($(date +%s) - $(stat -c %Y "$build_ok")))
  fi

  local result detail=""
  if [[ $status -eq 124 ]]; then
    result=time-out detail="make past $limit s"
  elif grep -q "^PASS $test" "$folder/make.log"; then
    result=survived
  elif grep -q "^FAIL $test (build" "$folder/make.log"; then
    result=no-build
  elif ! grep -q "^FAIL $test" "$folder/make.log" || [[ ! -f $log ]]; then
    result=error detail="make did not run the test"
  elif grep -qE "%Error: [^ ]*: Assertion failed in" "$log"; then
    result=killed
    detail="assertion $(grep -m1 -oE '%Error: [^ ]*: Assertion failed in [^: ]*' "$log" \
      | sed 's/.*[ .]//' || true)"
  elif grep -qiE "time-out|timed out|watchdog" "$log"; then
    result=killed detail="watchdog"
  elif grep -qE "^[0-9]+ passed, [1-9][0-9]* failed|%Error|%Fatal" "$log"; then
    result=killed
    detail="check: $(grep -m1 -E '^FAIL|%Error|%Fatal' "$log" | cut -c1-100 || true)"
  elif [[ $sim_seconds -ge 590 ]]; then
    # The test rule stops a simulation at 600 s and says no more than FAIL
    result=time-out detail="simulation past 600 s"
  else
    result=error detail="simulation stopped without a failure report"
  fi
  printf '%s\t%s\n' "$result" "$detail" > "$folder/result"

  # Logs stay, the simulator builds go
  rm -rf "$folder"/build/*/obj
}

# Source files of a file list, with nested lists expanded
list_files() {
  local entry
  while read -r entry; do
    case $entry in
      -f\ *) list_files "${entry#-f }" ;;
      "") ;;
      *) echo "$entry" ;;
    esac
  done < "$1"
}

# A row whose test is eqy is proved equivalent instead of simulated. The
# mutated module is compared with the original at its default parameters, and
# every module below it is a black box, because only the mutated file differs.
prove_equivalent() {
  local folder=$1 file=$2 top sources side base
  top=$(basename "$file" .sv)
  sources=$(cd "$root" && list_files rtl/dhn_full.f | tr '\n' ' ')
  {
    for side in gold gate; do
      base=$root
      [[ $side == gate ]] && base=$folder
      echo "[$side]"
      echo "read_slang $(for source in $sources; do printf '%s/%s ' "$base" "$source"; done)--top $top"
      echo "blackbox dhn_* $top %d"
      echo "prep -top $top"
      echo
    done
    printf '[collect %s]\ngroup *\n\n[strategy sat]\nuse sat\ndepth 2\n' "$top"
  } > "$folder/equivalence.eqy"
  if (cd "$folder" && timeout "$limit" eqy -f equivalence.eqy > eqy.log 2>&1); then
    printf 'equivalent\teqy\n' > "$folder/result"
  elif grep -q "DONE (FAIL" "$folder/eqy.log"; then
    printf 'survived\teqy found a difference\n' > "$folder/result"
  else
    printf 'error\teqy did not finish, see eqy.log\n' > "$folder/result"
  fi
}

result_of() {
  if [[ -f $1/result ]]; then cat "$1/result"; else printf 'error\tno result\n'; fi
}

baseline_one() {
  local test=$1 folder=$out/base-$1
  fresh_copy "$folder"
  run_test "$folder" "$test"
  if [[ $(result_of "$folder" | cut -f1) == survived ]]; then
    echo "baseline $test passes"
  else
    echo "baseline $test fails: $(result_of "$folder")"
  fi
}

mutant_one() {
  local id=$1 unit file line kind operator test old new result detail
  IFS=$'\t' read -r id unit file line kind operator test old new <<< "${rows[$id]}"
  local folder=$out/$id
  fresh_copy "$folder"

  # The old text must still be on its line, or on exactly one line of the file
  local where=$folder/line
  if ! OLD=$old NEW=$new LINE=$line WHERE=$where awk '
      function trim(s) { sub(/^[ ]+/, "", s); sub(/[ ]+$/, "", s); return s }
      { text[NR] = $0; if (trim($0) == ENVIRON["OLD"]) hits[++found] = NR }
      END {
        target = ENVIRON["LINE"] + 0
        if (trim(text[target]) != ENVIRON["OLD"]) {
          if (found != 1) exit 3
          target = hits[1]
        }
        print target > ENVIRON["WHERE"]
        for (i = 1; i <= NR; i++) {
          if (i != target) { print text[i]; continue }
          match(text[i], /^[ ]*/)
          print substr(text[i], 1, RLENGTH) ENVIRON["NEW"]
        }
      }' "$root/$file" > "$folder/$file"; then
    printf 'line gone\t\n' > "$folder/result"
  elif cmp -s "$root/$file" "$folder/$file"; then
    printf 'error\tthe change left the file as it was\n' > "$folder/result"
  else
    if [[ $test == eqy ]]; then
      prove_equivalent "$folder" "$file"
    else
      run_test "$folder" "$test"
    fi
    if [[ $(cat "$where") != "$line" ]]; then
      IFS=$'\t' read -r result detail < "$folder/result"
      printf '%s\t%s\n' "$result" "${detail:+$detail, }line moved to $(cat "$where")" \
        > "$folder/result"
    fi
  fi
  IFS=$'\t' read -r result detail < "$folder/result"
  echo "$id $result $test $file:$line${detail:+ ($detail)}"
}

run_one() {
  case $1 in
    base:*) baseline_one "${1#base:}" ;;
    *) mutant_one "$1" ;;
  esac
}

# Each item leaves its user, system and wall seconds in <item>.time
pool() {
  local TIMEFORMAT='%U %S %R'
  for item in "$@"; do
    while [[ $(jobs -rp | wc -l) -ge $parallel ]]; do
      wait -n || true
    done
    { time run_one "$item" 2>&3; } 3>&2 2> "$out/${item/:/-}.time" &
  done
  wait
}

if [[ ${#ids[@]} -eq 0 ]]; then
  echo "no mutants for: $*"
  echo "0 passed, 1 failed"
  exit 1
fi

# Unchanged copies first, because a test that fails as it is kills every
# mutant. A copy builds its test as make test does, so its build fills the
# compiler cache, and a mutant then recompiles only the files its line
# changes. The mutants wait for all of them for that reason.
tests=$(for id in "${ids[@]}"; do cut -f7 <<< "${rows[$id]}"; done | grep -vx eqy | awk '!seen[$0]++' || true)
# shellcheck disable=SC2046
pool $(for test in $tests; do echo "base:$test"; done)
pool "${ids[@]}"

# Summary in table order
killed=0 equivalent=0 survived=0 waived_count=0 failed=0 not_counted=0
printf 'id\tunit\ttest\tresult\tdetail\n' > "$out/results.tsv"
for id in $(printf '%s\n' "${ids[@]}" | sort); do
  IFS=$'\t' read -r _ unit _ _ _ _ test _ <<< "${rows[$id]}"
  IFS=$'\t' read -r result detail < <(result_of "$out/$id")
  if [[ $test != eqy && $(result_of "$out/base-$test" | cut -f1) != survived ]]; then
    result=error detail="$test fails without the mutant"
  fi
  case $result in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    survived)
      if [[ -n ${waived[$id]:-} ]]; then
        result=waived detail=${waived[$id]}
        waived_count=$((waived_count + 1))
      else
        survived=$((survived + 1))
        failed=$((failed + 1))
      fi
      ;;
    error) failed=$((failed + 1)) ;;
    *) not_counted=$((not_counted + 1)) ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$result" "$detail" >> "$out/results.tsv"
done

echo "killed $killed, equivalent $equivalent, survived $survived, waived $waived_count, not counted $not_counted, held out ${#held_out[@]}"
echo "results in $out/results.tsv"
echo "$((killed + equivalent)) passed, $failed failed"
[[ $failed -eq 0 && $((killed + equivalent)) -gt 0 ]]

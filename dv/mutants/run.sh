#!/usr/bin/env bash
# run each admitted mutant of the table on its own copy of the tree, several at
# once; a mutant is killed when its test reaches a failing verdict, while a
# build error or a wall-clock time-out is no kill and fails the run
set -uo pipefail
table=$1
units=$2
out=${3:-build/mutants}
limit=${MUTANT_TIME_LIMIT:-600}
parallel=${MUTANT_JOBS:-4}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
proofs=dv/mutants/equiv/proved.tsv

# a proof counts only while its recorded digest matches the current sources
proved() {
  local id=$1 recorded current
  recorded=$(grep "^$id"$'\t' "$proofs" 2>/dev/null | cut -f2)
  [[ -n $recorded && -d dv/mutants/equiv/$id ]] || return 1
  current=$(dv/mutants/equiv/digest.sh "$id" 2>/dev/null) || return 1
  [[ $current == "$recorded" ]]
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id
  rm -rf "$copy" && mkdir -p "$copy"
  cp -r rtl dv lint tools Makefile "$copy"/
  if ! python3 dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new"; then
    echo "$id ERROR: the drawn line is gone from $file"
    return
  fi
  local log=$copy/build/unit/${test#unit-}/run.log
  (cd "$copy" && timeout "$limit" make -s "$test" BUILD=build > mutant.log 2>&1)
  local status=$?
  if [[ $status -eq 0 ]]; then
    if proved "$id"; then
      echo "$id EQUIVALENT: proof dv/mutants/equiv/$id passed on $(grep "^$id"$'\t' "$proofs" | cut -f3)"
      rm -rf "$copy"
    elif grep -q "^$id"$'\t' "$waivers" 2>/dev/null; then
      echo "$id WAIVED $test: $(grep "^$id"$'\t' "$waivers" | cut -f2)"
    elif [[ -d dv/mutants/equiv/$id ]]; then
      echo "$id SURVIVED $test ($file:$line), no passing proof recorded for the current sources"
    else
      echo "$id SURVIVED $test ($file:$line)"
    fi
  elif [[ $status -eq 124 ]]; then
    echo "$id ERROR: $test hit the wall-clock limit"
  elif [[ -f $log ]] && grep -Eq ': error:|cannot read this file|syntax error' "$log"; then
    echo "$id ERROR: the mutant does not build"
  elif [[ -f $log ]] && grep -Eq 'FAIL|ERROR|Assertion|assert' "$log"; then
    echo "$id killed by $test"
    rm -rf "$copy"
  else
    echo "$id ERROR: $test gave no verdict (see $copy/mutant.log)"
  fi
}
export -f run_one proved
export out limit waivers proofs

mkdir -p "$out"
tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind old new test; do
  [[ " $units " == *" ${test#unit-} "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$parallel" bash -c 'run_one "$@"' _ | sort > "$out/results.txt"
cat "$out/results.txt"
ran=$(grep -c . "$out/results.txt")
bad=$(grep -Ec ' (SURVIVED|ERROR)' "$out/results.txt")
waived=$(grep -c ' WAIVED ' "$out/results.txt")
echo "mutants run: $ran, survived or in error: $bad, waived: $waived"
[[ $ran -gt 0 && $bad -eq 0 && $waived -le 2 ]]

#!/bin/bash
# Apply each row of mutants.tsv to a copy of the repository and run its tests.
# usage: dv/mutants/run.sh [rtl path prefix | row id]
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.tsv
known=$root/dv/mutants/known_survivors.tsv
select=${1:-}
limit=${MUTANT_TIMEOUT:-900}
out=$root/build/mutants
mkdir -p "$out"
results=$out/results.tsv
printf 'id\tfile\tline\tverdict\tdetail\n' >"$results"

copy_repo() {
  mkdir -p "$1"
  (cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | (cd "$1" && tar -xf -)
}

build() {
  local dir=$1 tb=$2
  (cd "$dir" && timeout "$limit" verilator --binary --timing --assert --x-initial unique -O2 \
    -CFLAGS -O2 -j 2 --top-module "$(awk 'NF { print $1; exit }' "dv/$tb/top.txt")" \
    -f "dv/$tb/tb.f" --Mdir obj -o sim) >"$dir/build.log" 2>&1
}

# one test; prints passed, failed or timeout
run_test() {
  local dir=$1 test=$2 seed=$3 rc
  (cd "$dir" && timeout "$limit" obj/sim +test="$test" +seed="$seed" +verilator+rand+reset+2 \
    +verilator+seed+"$seed") >"$dir/run_$test.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then echo timeout
  elif [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run_$test.log" &&
    ! grep -q '^%Error\|^%Fatal\|^FAIL' "$dir/run_$test.log"; then echo passed
  else echo failed; fi
}

declare -A baseline
check_baseline() {
  local tb=$1 tests=$2 seed=$3 key="$1 $2 $3" dir verdict
  if [ -z "${baseline[$key]:-}" ]; then
    dir=$(mktemp -d)
    copy_repo "$dir"
    baseline[$key]=ok
    if ! build "$dir" "$tb"; then
      baseline[$key]="does not build"
    else
      for test in ${tests//,/ }; do
        verdict=$(run_test "$dir" "$test" "$seed")
        [ "$verdict" = passed ] || baseline[$key]="$test $verdict"
      done
    fi
    rm -rf "$dir"
  fi
  echo "${baseline[$key]}"
}

record() {
  printf '%s\t%s\t%s\t%s\t%s\n' "$1" "$2" "$3" "$4" "$5" >>"$results"
  printf '%-4s %-10s %s:%s %s\n' "$1" "$4" "$2" "$3" "$5"
}

# baselines first, one per testbench and test set, in parallel, then the rows
jobs=${MUTANT_JOBS:-4}
selected() {
  local id=$1 file=$2
  [ -z "$select" ] || [ "$select" = "$id" ] || [[ $file == "$select"* ]]
}
basedir=$(mktemp -d)
declare -A basefile=()
nbase=0
while IFS=$'\t' read -r id file line old new tb tests seed; do
  [[ $id =~ ^[0-9]+$ ]] || continue
  selected "$id" "$file" || continue
  [ "$tb" = - ] && continue
  key="$tb $tests $seed"
  [ -n "${basefile[$key]:-}" ] && continue
  basefile[$key]=$basedir/$nbase
  nbase=$((nbase + 1))
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  check_baseline "$tb" "$tests" "$seed" >"${basefile[$key]}" &
done <"$table"
wait
for key in ${nbase:+"${!basefile[@]}"}; do
  baseline[$key]=$(cat "${basefile[$key]}")
  echo "baseline $key: ${baseline[$key]}"
done
rm -rf "$basedir"

one_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 tb=$6 tests=$7 seed=$8 dir target verdict detail
  if [ "$tb" = - ]; then record "$id" "$file" "$line" no_test "no test mapped"; return; fi
  base=${baseline["$tb $tests $seed"]:-missing}
  if [ "$base" != ok ]; then record "$id" "$file" "$line" baseline "unchanged RTL: $base"; return; fi

  dir=$(mktemp -d)
  copy_repo "$dir"
  target=$line
  if [ "$(sed -n "${line}p" "$dir/$file" 2>/dev/null)" != "$old" ]; then
    target=$(grep -nxF -- "$old" "$dir/$file" 2>/dev/null | cut -d: -f1)
    if [ "$(echo "$target" | grep -c .)" -ne 1 ]; then
      record "$id" "$file" "$line" gone "line not found"
      rm -rf "$dir"
      return
    fi
  fi
  NEW=$new awk -v n="$target" 'NR == n { print ENVIRON["NEW"]; next } { print }' \
    "$dir/$file" >"$dir/$file.mut" && mv "$dir/$file.mut" "$dir/$file"

  if ! build "$dir" "$tb"; then
    record "$id" "$file" "$target" build_error "see the build log of row $id"
    cp "$dir/build.log" "$out/build_$id.log"
    rm -rf "$dir"
    return
  fi
  verdict=survived
  detail=""
  for test in ${tests//,/ }; do
    case $(run_test "$dir" "$test" "$seed") in
      failed) verdict=killed; detail="by $test"; break ;;
      timeout) verdict=timeout; detail="$test ran past ${limit}s"; break ;;
    esac
  done
  if [ $verdict = survived ] && [ -f "$waivers" ] && grep -q "^$id"$'\t' "$waivers"; then
    verdict=waived
    detail=$(grep "^$id"$'\t' "$waivers" | cut -f2)
  elif [ $verdict = survived ] && [ -f "$known" ] && grep -q "^$id"$'\t' "$known"; then
    verdict=known_survivor
    detail=$(grep "^$id"$'\t' "$known" | cut -f2)
  fi
  record "$id" "$file" "$target" "$verdict" "$detail"
  rm -rf "$dir"
}

while IFS=$'\t' read -r id file line old new tb tests seed; do
  [[ $id =~ ^[0-9]+$ ]] || continue
  selected "$id" "$file" || continue
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  one_row "$id" "$file" "$line" "$old" "$new" "$tb" "$tests" "$seed" &
done <"$table"
wait

echo
cut -f4 "$results" | tail -n +2 | sort | uniq -c
waived=$(grep -c $'\twaived\t' "$results")
if [ "$waived" -gt 2 ]; then echo "more than two waived survivors"; exit 1; fi
# a known survivor is reported and listed in the known-issues list, and does not fail
if cut -f4 "$results" | tail -n +2 | grep -qv '^killed$\|^waived$\|^known_survivor$'; then exit 1; fi
[ "$(tail -n +2 "$results" | grep -c .)" -gt 0 ] || { echo "no rows selected"; exit 1; }

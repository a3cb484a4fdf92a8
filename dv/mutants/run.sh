#!/usr/bin/env bash
# usage: dv/mutants/run.sh [-u] [UNIT...]
# runs the mutants of the given units, by default those in dv/mutants/enabled.txt, each in its
# own copy of the tree under $BUILD_DIR/mutants, MUTANT_JOBS copies at once; -u writes the
# outcomes into the status column
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
units_file=dv/mutants/units.tsv
update=0
if [ "${1:-}" = -u ]; then
  update=1
  shift
fi
units=("$@")
[ ${#units[@]} -gt 0 ] || mapfile -t units < <(grep -v '^#' dv/mutants/enabled.txt | grep .)
build=$(realpath -m "${BUILD_DIR:-build}")/mutants
# Each mutant gets MUTANT_TIME_FACTOR times the wall-clock time of its own target's baseline, and
# at least MUTANT_TIME_FLOOR seconds. The baselines run beside the rest of CI, so their times
# already carry the machine's load, and their own ceiling is there only to stop a hang. A hung
# mutant is meant to be caught by the testbench's cycle watchdog, and a wall-clock time-out is
# no verdict and fails the stage.
baseline_limit=${MUTANT_BASELINE_LIMIT:-1800}
factor=${MUTANT_TIME_FACTOR:-4}
floor=${MUTANT_TIME_FLOOR:-120}
seed=${SEED:-1}
# each copy runs one simulation at a time, which takes up to two cores
jobs=${MUTANT_JOBS:-$(($(nproc) / 2))}
[ "$jobs" -ge 1 ] || jobs=1

# the files git holds or would add, so a copy is what a commit of this tree would carry
rm -rf "$build"
mkdir -p "$build/tree"
git ls-files -z -co --exclude-standard |
  tar --null --ignore-failed-read -T - -cf - 2>/dev/null | tar -xf - -C "$build/tree"

# lint of the mutated file alone, errors only, with the unit's packages ahead of it and the
# modules it instantiates found in rtl/; a -G entry among the unit's support files sets a top
# parameter, so that the four-block rows elaborate their own branches
lint() {
  local unit=$1 dir=$2 file=$3 log=$4 packages
  packages=$(awk -F'\t' -v u="$unit" '$1 == u { print $4 }' "$root/$units_file" | tr ' ' '\n' |
    grep -E '_pkg\.sv$|^-G' | awk '!seen[$0]++')
  (cd "$dir" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl -y rtl $packages \
    "$file" --top-module "$(basename "$file" .sv)") >"$log" 2>&1
}

# at most $jobs background jobs
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# the line that holds the old text: the recorded one, else the only match in the file, else the
# only match within 40 lines of it
locate() {
  local file=$1 line=$2
  awk -v n="$line" -v span=40 '{
      text = $0
      sub(/^[ \t]+/, "", text)
      sub(/[ \t]+$/, "", text)
    }
    text == ENVIRON["OLD"] {
      all++
      at = NR
      if (NR >= n - span && NR <= n + span) { near++; near_at = NR }
      if (NR == n) same = 1
    }
    END {
      if (same) print n
      else if (all == 1) print at
      else if (near == 1) print near_at
    }' "$file"
}

# A mutant can flood the log with failed assertions, so only its head and tail are kept. The
# run's wall-clock seconds are written to $dir/seconds.
test_run() {
  local target=$1 dir=$2 limit=$3 start rc
  start=$(date +%s)
  (cd "$dir" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout -k 10 "$limit" \
    make --no-print-directory "$target" BUILD_DIR="$dir/out" SEED="$seed") 2>&1 |
    { head -n 2000; tail -n 200; } >"$dir/test.log"
  rc=$?
  echo $(($(date +%s) - start)) >"$dir/seconds"
  return $rc
}

first_fault() {
  grep -h -E 'MISMATCH|FAIL|ERROR|Error|assert|FATAL|fatal|timed out' "$@" |
    grep -v -i -E 'warning|passed, [0-9]+ failed' | head -n 1 | tr -s ' \t' ' ' | cut -c1-90
}

# every target first passes on the unchanged tree, and every drawn file lints, or its mutants
# cannot be judged; the checks run side by side and their verdicts are read back in order
declare -A baseline
declare -A limit
declare -A clean
rows=$(grep -v '^#' "$table" | awk -F'\t' 'NR > 1')
targets=()
files=()
for unit in "${units[@]}"; do
  if ! awk -F'\t' -v u="$unit" '$1 == u { found = 1 } END { exit !found }' "$units_file"; then
    echo "unit $unit is not in $units_file"
    exit 2
  fi
  live=$(awk -F'\t' -v u="$unit" '$2 == u && $9 !~ /^(no-build|line-gone)/' <<<"$rows")
  for target in $(cut -f8 <<<"$live" | grep . | sort -u); do
    [[ " ${targets[*]} " == *" $target "* ]] || targets+=("$target")
  done
  for file in $(cut -f3 <<<"$live" | grep . | sort -u); do
    files+=("$unit:$file")
  done
done

mkdir -p "$build/lint"
for target in "${targets[@]}"; do
  throttle
  (
    dir=$build/baseline-$target
    cp -a "$build/tree" "$dir"
    test_run "$target" "$dir" "$baseline_limit"
    echo $? >"$dir/rc"
  ) &
done
for entry in "${files[@]}"; do
  throttle
  (
    log=$build/lint/${entry//[:\/]/_}.log
    lint "${entry%%:*}" "$build/tree" "${entry#*:}" "$log"
    echo $? >"$log.rc"
  ) &
done
wait

for target in "${targets[@]}"; do
  dir=$build/baseline-$target
  rc=$(cat "$dir/rc" 2>/dev/null)
  seconds=$(cat "$dir/seconds" 2>/dev/null || echo 0)
  if [ "$rc" = 0 ]; then
    baseline[$target]=pass
    limit[$target]=$((factor * seconds > floor ? factor * seconds : floor))
    echo "baseline $target passes in ${seconds}s, its mutants get ${limit[$target]}s"
  elif [ "$rc" = 124 ] || [ "$rc" = 137 ]; then
    baseline[$target]=fail
    echo "baseline $target gives no verdict within ${baseline_limit}s"
  else
    baseline[$target]=fail
    echo "baseline $target fails: $(first_fault "$dir/test.log")"
  fi
done
for entry in "${files[@]}"; do
  log=$build/lint/${entry//[:\/]/_}.log
  if [ "$(cat "$log.rc" 2>/dev/null)" = 0 ]; then
    clean[$entry]=pass
  else
    clean[$entry]=fail
    echo "baseline lint of ${entry#*:} fails: $(grep -m1 -i error "$log" | cut -c1-90)"
  fi
done

# one mutant in its own copy; the verdict goes to $dir/verdict as outcome, line and note
judge() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 status=$7 target=$8
  local dir=$build/$id note="" at=$line outcome rc
  if [[ $status == no-build* ]]; then
    outcome=no-build
    note="kept from an earlier run"
  elif [[ $status == line-gone* ]]; then
    outcome=line-gone
    note="kept from an earlier run"
  elif [ "${baseline[$target]}" != pass ]; then
    outcome=not-run
    note="$target does not pass on the unchanged tree"
  elif [ "${clean[$unit:$file]}" != pass ]; then
    outcome=not-run
    note="$file fails lint on the unchanged tree"
  else
    cp -a "$build/tree" "$dir"
    at=$(OLD=$old locate "$dir/$file" "$line")
    if [ -z "$at" ]; then
      outcome=line-gone
      at=$line
    else
      [ "$at" = "$line" ] || note="found at line $at"
      NEW=$new awk -v n="$at" 'NR == n {
        match($0, /^[ \t]*/)
        $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
      } 1' "$dir/$file" >"$dir/mutant.sv" && mv "$dir/mutant.sv" "$dir/$file"
      if ! lint "$unit" "$dir" "$file" "$dir/lint.log"; then
        outcome=no-build
        note=$(grep -m1 -i error "$dir/lint.log" | cut -c1-90)
      else
        test_run "$target" "$dir" "${limit[$target]}"
        rc=$?
        if [ $rc -eq 0 ]; then
          outcome=survived
          if [[ $status == waived* ]]; then
            outcome=waived
            note=${status#waived}
            note=${note#: }
          fi
        elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
          outcome=timeout
          note="no verdict within ${limit[$target]}s"
        else
          outcome=killed
          note=$(first_fault "$dir/test.log")
        fi
      fi
    fi
  fi
  mkdir -p "$dir"
  printf '%s\t%s\t%s\n' "$outcome" "$at" "${note//$'\t'/ }" >"$dir/verdict.tmp"
  mv "$dir/verdict.tmp" "$dir/verdict"
}

# the mutants of the slowest targets start first, so that they do not stretch the end of the run
selected=()
while IFS=$'\t' read -r id unit file line old new class target status; do
  [[ " ${units[*]} " == *" $unit "* ]] || continue
  selected+=("$id")
done <<<"$rows"
order=$(while IFS=$'\t' read -r id unit file line old new class target status; do
  [[ " ${selected[*]} " == *" $id "* ]] || continue
  printf '%s\t%s\n' "$(cat "$build/baseline-$target/seconds" 2>/dev/null || echo 0)" "$id"
done <<<"$rows" | sort -t $'\t' -k1,1nr -s | cut -f2)
for next_id in $order; do
  while IFS=$'\t' read -r id unit file line old new class target status; do
    [ "$id" = "$next_id" ] || continue
    rm -rf "${build:?}/$id"
    throttle
    judge "$id" "$unit" "$file" "$line" "$old" "$new" "$status" "$target" &
  done <<<"$rows"
done
wait

passed=0
failed=0
left=0
results=$build/results.tsv
: >"$results"
printf '%-4s %-9s %-28s %-8s %-10s %s\n' id unit line class outcome note
while IFS=$'\t' read -r id unit file line old new class target status; do
  [[ " ${selected[*]} " == *" $id "* ]] || continue
  if [ -f "$build/$id/verdict" ]; then
    IFS=$'\t' read -r outcome at note <"$build/$id/verdict"
  else
    outcome=not-run
    at=$line
    note="no verdict recorded"
  fi
  case $outcome in
    killed | waived) passed=$((passed + 1)) ;;
    no-build | line-gone) left=$((left + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  recorded=$outcome
  [[ $outcome == waived || $status == no-build* || $status == line-gone* ]] && recorded=$status
  printf '%s\t%s\n' "$id" "$recorded" >>"$results"
  printf '%-4s %-9s %-28s %-8s %-10s %s\n' "$id" "$unit" "${file#rtl/}:$at" "$class" "$outcome" \
    "$note"
done <<<"$rows"

if [ $update -eq 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { outcome[$1] = $2; next }
    /^#/ || !($1 in outcome) { print; next } { $9 = outcome[$1]; print }' \
    "$results" "$table" >"$build/table.tsv" && cp "$build/table.tsv" "$table"
fi

if [ $left -ne 0 ]; then
  echo "$left rows do not build or lost their line and are left out of the count"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

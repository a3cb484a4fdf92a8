#!/usr/bin/env bash
# usage: dv/mutants/run.sh [-u] [UNIT...]
# runs the mutants of the given units, by default those in dv/mutants/enabled.txt, each in its
# own copy of the tree under $BUILD_DIR/mutants; -u writes the outcomes into the status column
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
limit=${MUTANT_TIMEOUT:-60}
seed=${SEED:-1}

# the files git holds or would add, so a copy is what a commit of this tree would carry
rm -rf "$build"
mkdir -p "$build/tree"
git ls-files -z -co --exclude-standard |
  tar --null --ignore-failed-read -T - -cf - 2>/dev/null | tar -xf - -C "$build/tree"

# lint of the unit's own files, errors only; a pattern in units.tsv expands in the copy
lint() {
  local unit=$1 dir=$2 files
  files=$(cd "$dir" && for word in $(awk -F'\t' -v u="$unit" '$1 == u { print $4, $5 }' \
    "$root/$units_file"); do printf '%s\n' $word; done | awk '!seen[$0]++')
  (cd "$dir" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl $files) \
    >"$dir/lint.log" 2>&1
}

# a mutant can flood the log with failed assertions, so only its head and tail are kept
test_run() {
  local target=$1 dir=$2
  (cd "$dir" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout -k 10 "$limit" \
    make --no-print-directory "$target" BUILD_DIR="$dir/out" SEED="$seed") 2>&1 |
    { head -n 2000; tail -n 200; } >"$dir/test.log"
}

first_fault() {
  grep -h -E 'MISMATCH|FAIL|ERROR|Error|assert|FATAL|fatal|timed out' "$@" |
    grep -v -i -E 'warning|passed, [0-9]+ failed' | head -n 1 | tr -s ' \t' ' ' | cut -c1-90
}

# every target first passes on the unchanged tree, or its mutants cannot be judged
declare -A baseline
rows=$(grep -v '^#' "$table" | awk -F'\t' 'NR > 1')
for unit in "${units[@]}"; do
  if ! awk -F'\t' -v u="$unit" '$1 == u { found = 1 } END { exit !found }' "$units_file"; then
    echo "unit $unit is not in $units_file"
    exit 2
  fi
  for target in $(awk -F'\t' -v u="$unit" '$2 == u { print $8 }' <<<"$rows" | sort -u); do
    dir=$build/baseline-$target
    cp -a "$build/tree" "$dir"
    if lint "$unit" "$dir" && test_run "$target" "$dir"; then
      baseline[$target]=pass
    else
      baseline[$target]=fail
      echo "baseline $target fails: $(first_fault "$dir/test.log" "$dir/lint.log")"
    fi
  done
done

passed=0
failed=0
left=0
results=$build/results.tsv
: >"$results"
printf '%-4s %-9s %-28s %-8s %-10s %s\n' id unit line class outcome note
while IFS=$'\t' read -r id unit file line old new class target status; do
  [[ " ${units[*]} " == *" $unit "* ]] || continue
  dir=$build/$id
  note=""
  if [ "${baseline[$target]}" != pass ]; then
    outcome=not-run
    note="$target fails on the unchanged tree"
  else
    cp -a "$build/tree" "$dir"
    current=$(sed -n "${line}p" "$dir/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
    if [ "$current" != "$old" ]; then
      outcome=line-gone
    else
      NEW=$new awk -v n="$line" 'NR == n {
        match($0, /^[ \t]*/)
        $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
      } 1' "$dir/$file" >"$dir/mutant.sv" && mv "$dir/mutant.sv" "$dir/$file"
      if ! lint "$unit" "$dir"; then
        outcome=no-build
        note=$(grep -m1 -i error "$dir/lint.log" | cut -c1-90)
      else
        test_run "$target" "$dir"
        rc=$?
        if [ $rc -eq 0 ]; then
          outcome=survived
          [[ $status == waived* ]] && outcome=waived && note=${status#waived}
        elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
          outcome=timeout
          note="no verdict within ${limit}s"
        else
          outcome=killed
          note=$(first_fault "$dir/test.log")
        fi
      fi
    fi
  fi
  case $outcome in
    killed | waived) passed=$((passed + 1)) ;;
    no-build | line-gone) left=$((left + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  recorded=$outcome
  [ "$outcome" = waived ] && recorded=$status
  printf '%s\t%s\n' "$id" "$recorded" >>"$results"
  printf '%-4s %-9s %-28s %-8s %-10s %s\n' "$id" "$unit" "${file#rtl/}:$line" "$class" "$outcome" \
    "$note"
done <<<"$rows"

if [ $update -eq 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { outcome[$1] = $2; next }
    /^#/ || !($1 in outcome) { print; next } { $9 = outcome[$1]; print }' \
    "$results" "$table" >"$build/table.tsv" && cp "$build/table.tsv" "$table"
fi

if [ $left -ne 0 ]; then
  echo "$left rows do not build or lost their line, and draw.sh adds their replacements"
fi
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

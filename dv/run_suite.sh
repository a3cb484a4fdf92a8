#!/usr/bin/env bash
# runs each make target given, logs it, and prints the plain summary line
# TEST_JOBS targets run at once; the results are printed in the order given
set -u
log_dir=$1
shift
mkdir -p "$log_dir"
known_file=$(dirname "$0")/known_failures.txt
jobs=${TEST_JOBS:-1}
targets=("$@")
passed=0
failed=0
unexpected=0

for target in "${targets[@]}"; do
  rm -f "$log_dir/$target.status"
done

run() {
  local target=$1 start rc
  start=$(date +%s)
  make --no-print-directory "$target" >"$log_dir/$target.log" 2>&1
  rc=$?
  echo "$rc $(($(date +%s) - start))" >"$log_dir/$target.status.tmp"
  mv "$log_dir/$target.status.tmp" "$log_dir/$target.status"
}

report() {
  local target=$1 rc seconds status
  read -r rc seconds <"$log_dir/$target.status"
  if [ "$rc" -eq 0 ]; then
    status=PASS
    passed=$((passed + 1))
    # a listed failure that passes is a stale entry of the known issues
    if grep -qx "$target" "$known_file" 2>/dev/null; then
      status="PASS (listed as failing)"
      unexpected=$((unexpected + 1))
    fi
  else
    status=FAIL
    failed=$((failed + 1))
    if grep -qx "$target" "$known_file" 2>/dev/null; then
      status="FAIL (known issue)"
    else
      unexpected=$((unexpected + 1))
    fi
  fi
  printf '%-40s %-20s %4ss\n' "$target" "$status" "$seconds"
  if [ "$status" = FAIL ]; then
    tail -n 20 "$log_dir/$target.log" | sed 's/^/    /'
  fi
}

# print every finished target whose predecessors have all been printed
next=0
flush() {
  while [ "$next" -lt ${#targets[@]} ] && [ -f "$log_dir/${targets[$next]}.status" ]; do
    report "${targets[$next]}"
    next=$((next + 1))
  done
}

for target in "${targets[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
    flush
  done
  run "$target" &
done
while [ "$(jobs -rp | wc -l)" -gt 0 ]; do
  wait -n
  flush
done
wait

# a run killed before it could record its result counts as failed
for target in "${targets[@]}"; do
  if [ ! -f "$log_dir/$target.status" ]; then
    echo "no result recorded" >>"$log_dir/$target.log"
    echo "1 0" >"$log_dir/$target.status"
  fi
done
flush

while read -r known; do
  [ -n "$known" ] || continue
  case " $* " in
    *" $known "*) ;;
    *) echo "known failure $known is not in the suite"; unexpected=$((unexpected + 1)) ;;
  esac
done < <(grep -v '^#' "$known_file" 2>/dev/null)
echo "unexpected failures: $unexpected"
echo "$passed passed, $failed failed" | tee "$log_dir/summary.txt"
[ "$unexpected" -eq 0 ]

#!/usr/bin/env bash
# runs each make target given, logs it, and prints the plain summary line
set -u
log_dir=$1
shift
mkdir -p "$log_dir"
known_file=$(dirname "$0")/known_failures.txt
passed=0
failed=0
unexpected=0
for target in "$@"; do
  start=$(date +%s)
  if make --no-print-directory "$target" >"$log_dir/$target.log" 2>&1; then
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
  printf '%-40s %-20s %4ss\n' "$target" "$status" "$(($(date +%s) - start))"
  if [ "$status" = FAIL ]; then
    tail -n 20 "$log_dir/$target.log" | sed 's/^/    /'
  fi
done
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

#!/usr/bin/env bash
# Every sign-off check of a landing, with one closing count
set -u
cd "$(dirname "$0")/../.."
log=build/check
start=$(date +%s)
mkdir -p "$log"
passed=0
failed=0

# A step is one check; its log is kept under build/check
step() {
  local name=$1
  shift
  if "$@" > "$log/$name.log" 2>&1; then
    passed=$((passed + 1))
    echo "pass  $name"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (see $log/$name.log)"
    tail -n 30 "$log/$name.log"
  fi
}

# A counted step adds the counts of its own closing line
counted() {
  local name=$1
  shift
  echo "=== $name"
  "$@" 2>&1 | tee "$log/$name.log"
  local summary
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log/$name.log" | tail -n 1)
  if [ -n "$summary" ]; then
    passed=$((passed + $(echo "$summary" | cut -d' ' -f1)))
    failed=$((failed + $(echo "$summary" | cut -d' ' -f3)))
  else
    echo "$name: no closing count"
    failed=$((failed + 1))
  fi
}

for corner in $(make --no-print-directory -s builds); do
  step "lint-$corner" make --no-print-directory "lint-$corner"
done
step elab make --no-print-directory elab
step formal make --no-print-directory formal
counted test make --no-print-directory test
counted mutants make --no-print-directory mutants
counted coverage make --no-print-directory coverage

echo "wall time $(( $(date +%s) - start )) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

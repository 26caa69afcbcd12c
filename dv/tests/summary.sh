#!/bin/sh
# Prints the result lines of the runs given and fails unless every one passed.
pass=0
fail=0
for res in "$@"; do
  if [ -f "$res" ] && grep -q '^PASS ' "$res"; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
    if [ -f "$res" ]; then cat "$res"; else echo "FAIL $res: no result"; fi
  fi
done
echo "top-level tests: $pass passed, $fail failed"
[ "$fail" -eq 0 ]

#!/bin/sh
# Prints the result lines of the runs given and fails unless every one passed.
# A failure listed in dv/tests/known_failures.txt (run name, then its reason)
# is reported but does not fail the summary.
known=dv/tests/known_failures.txt
pass=0
fail=0
listed=0
for res in "$@"; do
  run=$(basename "$(dirname "$res")")/$(basename "$res" .res)
  if [ -f "$res" ] && grep -q '^PASS ' "$res"; then
    pass=$((pass + 1))
    if grep -q "^$run " "$known" 2>/dev/null; then echo "NOTE $run passes but is listed as a known failure"; fi
  elif grep -q "^$run " "$known" 2>/dev/null; then
    listed=$((listed + 1))
    echo "KNOWN $run: $(grep "^$run " "$known" | cut -d' ' -f2-)"
    if [ -f "$res" ]; then sed 's/^/  /' "$res"; fi
  else
    fail=$((fail + 1))
    if [ -f "$res" ]; then cat "$res"; else echo "FAIL $res: no result"; fi
  fi
done
echo "top-level tests: $pass passed, $listed known failures, $fail failed"
[ "$fail" -eq 0 ]

#!/usr/bin/env bash
# ==========================================================================
# summary.sh : count test results and apply the known-failure list
# ==========================================================================
# Usage: summary.sh LOG KNOWN_FAILURES
# A FAIL line of a test named in the known-failure list is reported as a
# known failure and does not fail the run. Any other FAIL fails the run, and
# so does a log with no PASS line at all.

log="$1"
known="$2"

passed=$(grep -c '^PASS ' "$log")
notrun=$(grep -c '^NOTRUN ' "$log")
failed=0
known_failed=0

while read -r line; do
  name=$(echo "$line" | sed -E 's/^FAIL ([^ :]+).*/\1/')
  if [[ -f "$known" ]] && grep -qx "$name" <(grep -v '^#' "$known" | awk '{print $1}'); then
    echo "KNOWN $line"
    known_failed=$((known_failed + 1))
  else
    echo "$line"
    failed=$((failed + 1))
  fi
done < <(grep '^FAIL ' "$log")

echo "not run: $notrun, known failures: $known_failed"
echo "$passed passed, $failed failed"

if [[ $passed -eq 0 || $failed -ne 0 ]]; then
  exit 1
fi

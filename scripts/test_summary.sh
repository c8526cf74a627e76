#!/usr/bin/env bash
# summarize test results; a known failure is reported but does not fail the run
dir=$1
names=$2
known=" $3 "
status=0
for n in $names; do
  rc=$(cat "$dir/$n.result" 2>/dev/null || echo 1)
  if [[ "$rc" == 0 ]]; then
    if [[ "$known" == *" $n "* ]]; then
      echo "PASS $n (listed as a known failure, now passes)"
    fi
  elif [[ "$known" == *" $n "* ]]; then
    echo "KNOWN FAIL $n"
  else
    echo "FAIL $n"
    status=1
  fi
done
count=$(echo $names | wc -w)
if [[ $count == 0 ]]; then
  echo "no tests found"
  exit 1
fi
echo "$count tests run"
exit $status

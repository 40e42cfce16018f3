#!/bin/sh
# Runs a test list with gsc_sim: run_tests.sh BIN LIST KNOWN RESULTS JOBS "SEEDS" [REDUCED_BIN]
# A list line holds a test name and, optionally, "reduced" for the two-slice build
# and "seeds=N,M" to run those seeds in place of SEEDS.
# A line of the known-failure list holds a test name, optionally "seeds=N,M" when
# only those seeds fail, then "#" and the reason.
bin=$1 list=$2 known=$3 results=$4 jobs=$5 seeds=$6 reduced_bin=${7:-}
mkdir -p "$results"
rm -f "$results"/*.log "$results"/jobs "$results"/list_error

grep -v '^[[:space:]]*\(#\|$\)' "$list" | while read -r test options; do
  build= line_seeds=$seeds
  for option in $options; do
    case $option in
      reduced) build=reduced ;;
      seeds=*) line_seeds=$(echo "${option#seeds=}" | tr , ' ') ;;
      *) echo "run_tests.sh: unknown option '$option' for $test" >&2; touch "$results/list_error" ;;
    esac
  done
  for seed in $line_seeds; do
    if [ "$build" = reduced ]; then
      [ -n "$reduced_bin" ] || continue
      echo "$reduced_bin --reduced $test $seed"
    else
      echo "$bin - $test $seed"
    fi
  done
done > "$results/jobs"
[ -e "$results/list_error" ] && exit 1

# A hung kernel is ended by the harness's cycle limit. The wall-clock limit
# only stops a simulator that no longer advances, and it is long enough that a
# loaded machine never reaches it with a kernel that runs to its end.
# shellcheck disable=SC2016
xargs -P "$jobs" -L 1 sh -c '
  bin=$0 flag=$1 test=$2 seed=$3 results='"'$results'"'
  [ "$flag" = - ] && flag=
  log="$results/$(echo "$test" | tr ":@=/" "____")${flag:+_reduced}.$seed.log"
  timeout 3600 "$bin" --test "$test" --seed "$seed" $flag > "$log" 2>&1
  echo "rc=$?" >> "$log"
' < "$results/jobs"

pass=0 fail=0 known_fail=0
while read -r bin flag test seed; do
  [ "$flag" = - ] && flag=
  log="$results/$(echo "$test" | tr ":@=/" "____")${flag:+_reduced}.$seed.log"
  name="$test${flag:+ (reduced)} seed $seed"
  if grep -q '^rc=0$' "$log" && grep -q '^PASS ' "$log"; then
    pass=$((pass + 1))
    echo "PASS $name"
    grep -E '^(lane|collector|kill reported|scattered)' "$log" | sed 's/^/     /'
  elif sed 's/#.*//' "$known" 2>/dev/null | awk -v test="$test" -v seed="$seed" '
         $1 == test { if (NF == 1) found = 1
                      for (i = 2; i <= NF; i++) if ($i ~ /^seeds=/) {
                        n = split(substr($i, 7), list, ",")
                        for (j = 1; j <= n; j++) if (list[j] == seed) found = 1 } }
         END { exit !found }'; then
    known_fail=$((known_fail + 1))
    echo "KNOWN FAIL $name"
  else
    fail=$((fail + 1))
    echo "FAIL $name"
    { grep -E '^  kernel|^FAIL' "$log" | head -n 5; grep '%Error' "$log" | head -n 1; } | cut -c1-240 | sed 's/^/     /'
  fi
done < "$results/jobs"

[ "$known_fail" -gt 0 ] && echo "$known_fail known failures still fail"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]

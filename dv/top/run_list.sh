#!/usr/bin/env bash
# ==========================================================================
# run_list.sh : run the top-level test list side by side
# ==========================================================================
# Usage: run_list.sh SIM LIST LOGDIR PCAPDIR TIMEOUT JOBS [COVERAGEDIR]
# Prints one verdict per test in list order. A test without a verdict line
# (crash, assertion stop, time-out) counts as failed.
set -u
sim=$1 list=$2 logs=$3 pcap=$4 limit=$5 jobs=$6 coverage=${7:-$3}

# Flops and memories start from random values drawn from the test's seed.
# The first line of each log gives the arguments of its run.
run_one() {
  local name=$1 seed=$2
  shift 2
  local args=(+TEST="$name" +SEED="$seed" +PCAP_DIR="$pcap" "$@"
              +verilator+rand+reset+2 +verilator+seed+"$seed")
  echo "RUN ${args[*]}" > "$logs/$name.log"
  timeout "$limit" "$sim" "${args[@]}" \
    +verilator+coverage+file+"$coverage/top-$name.dat" \
    >> "$logs/$name.log" 2>&1 < /dev/null
}
export -f run_one
export sim logs pcap limit coverage

names=()
while read -r line; do
  line=${line%%#*}
  read -r -a fields <<< "$line"
  [[ ${#fields[@]} -ge 2 ]] || continue
  names+=("${fields[0]}")
  echo "${fields[*]}"
done < "$list" > "$logs/run_list.txt"

# One line per test, its words as the arguments of run_one
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$logs/run_list.txt"

passed=0 failed=0 notrun=0
for name in "${names[@]}"; do
  verdict=$(grep -E "^(PASS|FAIL|NOTRUN) $name" "$logs/$name.log" | head -n 1)
  [[ -n "$verdict" ]] || verdict="FAIL $name: no verdict, see $logs/$name.log"
  echo "$verdict"
  case "$verdict" in
    PASS*)   passed=$((passed + 1)) ;;
    NOTRUN*) notrun=$((notrun + 1)) ;;
    *)       failed=$((failed + 1)) ;;
  esac
done
echo "$passed $failed $notrun" > "$logs/run_list.count"

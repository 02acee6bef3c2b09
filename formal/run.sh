#!/usr/bin/env bash
# Runs every SymbiYosys task in formal/ and counts the results
set -u
cd "$(dirname "$0")/.."

out=build/formal
passed=0
failed=0
mkdir -p "$out"

for sby_file in formal/*.sby; do
  job=$(basename "$sby_file" .sby)

  # read_slang defines SYNTHESIS unless told not to, which would swap the
  # clock gate's simulation model for the library cell
  if grep -q 'lnl_clock_gate\.sv' "$sby_file" &&
    grep -E 'read_slang' "$sby_file" | grep -qv -- '--no-synthesis-define'; then
    printf '%-8s %-36s %s\n' ERROR "$job" 'reads lnl_clock_gate.sv with SYNTHESIS defined'
    failed=$((failed + 1))
    continue
  fi

  tasks=$(sby --dumptasks "$sby_file")
  for task in ${tasks:-_}; do
    if [ "$task" = "_" ]; then
      dir=$out/$job
      task=
    else
      dir=$out/${job}_$task
    fi
    start=$(date +%s)
    timeout 600 sby -f -d "$dir" "$sby_file" $task >/dev/null 2>&1
    status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo ERROR)
    printf '%-8s %-36s %4ss\n' "$status" "$(basename "$dir")" $(($(date +%s) - start))
    if [ "$status" = "PASS" ]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

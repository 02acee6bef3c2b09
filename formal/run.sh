#!/usr/bin/env bash
# Runs every SymbiYosys task in formal/ and counts the results
set -u
cd "$(dirname "$0")/.."

out=build/formal
# Tasks run side by side, one per core unless told otherwise, each with its
# own folder and a 600 s limit
jobs=${LNL_FORMAL_JOBS:-$(nproc)}
limit=600
mkdir -p "$out"
rm -f "$out"/results.txt "$out"/summary.txt

run_task() {
  local sby_file=$1 task=$2 dir=$3 limit=$4 start code status
  start=$(date +%s)
  timeout --kill-after=30 "$limit" sby -f -d "$dir" "$sby_file" $task >/dev/null 2>&1
  code=$?

  # timeout answers 124 when the limit ran out, and 137 when it had to kill
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ]; then
    status=TIMEOUT
  else
    status=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo ERROR)
  fi
  printf '%-8s %-36s %4ss\n' "$status" "$(basename "$dir")" $(($(date +%s) - start))
}
export -f run_task

list=$out/tasks.txt
: >"$list"
for sby_file in formal/*.sby; do
  job=$(basename "$sby_file" .sby)

  # read_slang defines SYNTHESIS unless told not to, which would swap the
  # clock gate's simulation model for the library cell
  if grep -q 'lnl_clock_gate\.sv' "$sby_file" &&
    grep -E 'read_slang' "$sby_file" | grep -qv -- '--no-synthesis-define'; then
    printf '%-8s %-36s %s\n' ERROR "$job" 'reads lnl_clock_gate.sv with SYNTHESIS defined' \
      >>"$out"/results.txt
    continue
  fi

  tasks=$(sby --dumptasks "$sby_file")
  for task in ${tasks:-_}; do
    if [ "$task" = "_" ]; then
      printf '%s _ %s\n' "$sby_file" "$out/$job" >>"$list"
    else
      printf '%s %s %s\n' "$sby_file" "$task" "$out/${job}_$task" >>"$list"
    fi
  done
done

# "_" stands for a file without tasks
xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "${1/#_/}" "$2" '"$limit" <"$list" >>"$out"/results.txt
cat "$out"/results.txt

passed=$(grep -c '^PASS ' "$out"/results.txt)
failed=$(grep -vc '^PASS ' "$out"/results.txt)
expected=$(wc -l <"$list")
echo "formal: $passed passed, $failed failed" | tee "$out"/summary.txt
[ "$expected" -gt 0 ] && [ "$failed" -eq 0 ] && [ "$passed" -eq "$expected" ]

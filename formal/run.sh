#!/usr/bin/env bash
# Runs every SymbiYosys task in formal/ and counts the results
set -u
cd "$(dirname "$0")/.."

out=build/formal
# Tasks run side by side, one per core unless told otherwise, each with its
# own folder and a 600 s limit
jobs=${LNL_FORMAL_JOBS:-$(nproc)}
limit=600
seconds=formal/seconds.tsv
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

# Longest first by the recorded seconds, so that the long proofs start
# together and the short ones fill the end. A task not in the table goes
# ahead of all, because nothing says it is short.
table=$seconds
[ -f "$table" ] || table=/dev/null
awk 'FILENAME == ARGV[1] {
       if ($0 !~ /^#/ && NF == 2) known[$1] = $2
       next
     }
     {
       n = split($3, part, "/")
       printf "%d\t%s\n", (part[n] in known) ? known[part[n]] : 1e6, $0
     }' "$table" "$list" | sort -t "$(printf '\t')" -k1,1nr -s | cut -f2- >"$list.sorted"
mv "$list.sorted" "$list"

# "_" stands for a file without tasks
xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "${1/#_/}" "$2" '"$limit" <"$list" >>"$out"/results.txt
cat "$out"/results.txt

# LNL_FORMAL_RECORD=1 writes each task's seconds into the table
if [ "${LNL_FORMAL_RECORD:-0}" = 1 ]; then
  {
    echo "# Seconds of each formal task, which formal/run.sh starts longest first."
    echo "# Written by make formal RECORD=1 on $jobs jobs, not by hand."
    awk '$3 ~ /^[0-9]+s$/ { sub(/s$/, "", $3); print $2 "\t" $3 }' "$out"/results.txt | sort -k2,2nr -k1,1
  } >"$seconds"
fi

passed=$(grep -c '^PASS ' "$out"/results.txt)
failed=$(grep -vc '^PASS ' "$out"/results.txt)
expected=$(wc -l <"$list")
longest=$(sort -k3,3nr "$out"/results.txt | awk 'NR == 1 { print $2 " " $3 }')
echo "formal: $passed passed, $failed failed, longest $longest of ${limit}s on $jobs jobs" |
  tee "$out"/summary.txt
[ "$expected" -gt 0 ] && [ "$failed" -eq 0 ] && [ "$passed" -eq "$expected" ]

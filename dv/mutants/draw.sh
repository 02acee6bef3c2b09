#!/usr/bin/env bash
# Draw new mutant rows: draw.sh CONTROL_COUNT DATAPATH_COUNT MODULE...
set -euo pipefail
cd "$(dirname "$0")/../.."

declare -A count=([control]=$1 [datapath]=$2)
shift 2
table=dv/mutants/mutants.tsv
seed=dv/mutants/shuf.seed
helper=dv/mutants/mutants.py

# Header of a new table
if [[ ! -f $table ]]; then
  printf '# Deliberate test bugs, each planted alone in a copy of rtl/ for mutation testing\n' >"$table"
  printf 'id\tfile\tline\told\tnew\ttest\tstatus\n' >>"$table"
fi

files=()
for module in "$@"; do
  files+=("rtl/$module.sv")
done
last_id() {
  awk -F'\t' '/^m[0-9]/ { n = substr($1, 2) + 0 } END { print n + 0 }' "$table"
}

next=$(last_id)
candidates=$(python3 "$helper" candidates "${files[@]}")

# Lines from control logic and from datapath
for class in control datapath; do
  { grep -P "^$class\t" <<<"$candidates" || true; } |
    shuf --random-source="$seed" -n "${count[$class]}" |
    while IFS=$'\t' read -r _ file line text; do
      fault=$(python3 "$helper" faults "$file" "$line" | shuf --random-source="$seed" -n 1)

      # Default catching test: the unit test that builds the file
      test=$(git grep -l "$file" -- 'dv/tests/*.py' 'dv/unit/*.f' | sed -n 1p)
      if [[ $test == *.f ]]; then
        test=$(git grep -l "$test" -- 'dv/tests/*.py' | sed -n 1p)
      fi

      next=$((next + 1))
      printf 'm%02d\t%s\t%s\t%s\t%s\t%s\tdrawn\n' "$next" "$file" "$line" "$text" "$fault" "$test" >>"$table"
    done
  next=$(last_id)
done

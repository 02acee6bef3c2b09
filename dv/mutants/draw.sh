#!/usr/bin/env bash
# Draw rows up to each unit's quota: draw.sh SEED_FILE MODULE...
# With --since REV, draw rows for the lines changed after REV instead, one per
# 20 changed lines that take a fault: draw.sh SEED_FILE --since REV MODULE...
set -euo pipefail
cd "$(dirname "$0")/../.."

seed=$1
shift
since=()
if [[ ${1:-} == --since ]]; then
  since=(--since "$2")
  shift 2
fi
table=dv/mutants/mutants.tsv
helper=dv/mutants/mutants.py
python=${PY:-python3}
test -s "$seed" || { echo "random source $seed is missing or empty" >&2; exit 1; }

# Header of a new table
if [[ ! -f $table ]]; then
  printf '# Deliberate test bugs, each planted alone in a copy of rtl/ for mutation testing\n' >"$table"
  printf 'id\tfile\tline\told\tnew\ttests\tstatus\tseconds\n' >>"$table"
fi

last_id() {
  awk -F'\t' '/^m[0-9]/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table"
}

for module in "$@"; do
  file=rtl/$module.sv
  test -f "$file" || { echo "no file $file" >&2; exit 1; }
  need=$("$python" "$helper" need "$file" "${since[@]}")
  if ((need == 0)); then
    echo "$module: quota met"
    continue
  fi

  # Half of the new rows from control lines, half from datapath lines, the
  # other class making up for a short one
  candidates=$("$python" "$helper" candidates "$file" "${since[@]}")
  controls=$(grep -c -P '^control\t' <<<"$candidates" || true)
  datapaths=$(grep -c -P '^datapath\t' <<<"$candidates" || true)
  declare -A count=([control]=$(((need + 1) / 2)) [datapath]=$((need / 2)))
  if ((datapaths < count[datapath])); then
    count[control]=$((need - datapaths))
    count[datapath]=$datapaths
  elif ((controls < count[control])); then
    count[datapath]=$((need - controls))
    count[control]=$controls
  fi
  if ((count[control] + count[datapath] > controls + datapaths)); then
    echo "$module: needs $need rows, has $((controls + datapaths)) candidate lines" >&2
    exit 1
  fi
  tests=$("$python" "$helper" tests "$file")

  for class in control datapath; do
    next=$(last_id)
    { grep -P "^$class\t" <<<"$candidates" || true; } |
      shuf --random-source="$seed" -n "${count[$class]}" |
      while IFS=$'\t' read -r _ _ line text; do
        fault=$("$python" "$helper" faults "$file" "$line" | shuf --random-source="$seed" -n 1)
        next=$((next + 1))
        printf 'm%02d\t%s\t%s\t%s\t%s\t%s\tdrawn\t\n' \
          "$next" "$file" "$line" "$text" "$fault" "$tests" >>"$table"
      done
  done
  echo "$module: drew $need rows (${count[control]} control, ${count[datapath]} datapath)"
done

#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${MUTANT_DIR:-$root/build/mutants}
export MUTANT_DIR=$out
python=${PYTHON:-python3}
steps="$root/dv/mutants/proofs/steps.tsv"

if [ $# -lt 1 ]; then
  echo "usage: $0 ID [pdr|prove|bmc]" >&2
  exit 2
fi
id=$1
# a task given here replaces the task of every step
forced=${2:-}

copy=$("$root/dv/mutants/run.sh" --copy "$id") || exit 1

# one step per line of the steps table, or one plain miter of the row's unit
mapfile -t lines < <(grep -v '^#' "$steps" | tail -n +2 | awk -F'\t' -v id="$id" '$1 == id { print $2 "\t" $3 "\t" $4 }')
[ "${#lines[@]}" -gt 0 ] || lines=("unit	pdr	")

failed=0
for line in "${lines[@]}"; do
  IFS=$'\t' read -r step task rest <<<"$line"
  read -r -a options <<<"$rest"

  # a bounded check is never a proof, so the table may name only an unbounded task
  case "$task" in
    pdr | prove) ;;
    *)
      echo "$id $step: the task '$task' in $steps is not pdr or prove" >&2
      exit 1
      ;;
  esac
  task=${forced:-$task}
  work="$out/$id/proof_$step"
  rm -rf "$work"
  "$python" "$root/dv/mutants/miter.py" "$id" "$copy" "$work" "${options[@]}" >/dev/null || exit 1
  if (cd "$work" && sby -f mutant.sby "$task" >"$task.log" 2>&1); then
    echo "$id $step $task: passed (see $work/$task.log)"
  else
    echo "$id $step $task: failed (see $work/$task.log)"
    failed=1
  fi
done
exit "$failed"

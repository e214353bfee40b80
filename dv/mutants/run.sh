#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
script="$root/dv/mutants/run.sh"
table="$root/dv/mutants/table.tsv"
out=${MUTANT_DIR:-$root/build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
timeout=${MUTANT_TIMEOUT:-900}
python=${PYTHON:-python3}
known_issues=${MUTANT_KNOWN_ISSUES:-$root/dv/tests/known_issues.txt}

# a kill needs a check to fire, so a crash or a wall-clock limit is never one
check_line='^[[:space:]]*(\[[0-9]+\][[:space:]]*)?%?(ERROR|Error)\b|^TEST FAILED|[Aa]ssertion .*(fail|FAIL)'

rows() {
  grep -v '^#' "$table" | tail -n +2
}

field() {
  printf '%s\n' "$1" | cut -f "$2"
}

# follow a drawn line from its commit to the working tree
locate() {
  "$python" - "$root" "$@" <<'EOF'
import re
import subprocess
import sys

root, file, line, commit, old = sys.argv[1:6]
line = int(line)
lines = open(f"{root}/{file}").read().splitlines()
diff = subprocess.run(["git", "-C", root, "diff", "-U0", commit, "--", file], capture_output=True, text=True)
if diff.returncode != 0:
    found = [number for number, text in enumerate(lines, 1) if text.strip() == old]
    print(found[0] if len(found) == 1 else f"gone\t{commit} is not in the history and the text is found {len(found)} times")
    sys.exit()
shift = 0
for hunk in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@", diff.stdout, re.M):
    start, removed, added = int(hunk[1]), int(hunk[2] or 1), int(hunk[3] or 1)
    if removed == 0:
        shift += added if start < line else 0
    elif start + removed <= line:
        shift += added - removed
    elif start <= line:
        print(f"gone\tline {line} of {file} was changed after {commit}")
        sys.exit()
moved = line + shift
if 0 < moved <= len(lines) and lines[moved - 1].strip() == old:
    print(moved)
else:
    print(f"gone\tline {line} of {file} does not read as the table says")
EOF
}

# reason of a known open mutant, from lines reading "<id> mutant <reason>"
known_reason() {
  [ -f "$known_issues" ] || return 0
  awk -v id="$1" '$1 == id && $2 == "mutant" { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$known_issues"
}

row_of() {
  rows | awk -F'\t' -v id="$1" '$1 == id'
}

test_slug() {
  printf '%s\n' "$1" | tr ' /' '__'
}

# one simulation of a copy
simulate() {
  local work=$1 test=$2 copy=$3 runner=$root/dv/run_tests.py name entry
  printf '%s\n' "$test" >"$work/testlist.txt"

  # A unit bench list that names rtl/ files (tb_osd_elim) would compile them from the product,
  # so such a test runs from a tree whose rtl/ is the copy. The runner takes its root from its own path.
  name=$(printf '%s\n' "$test" | awk '$1 == "unit" { print $3 }')
  if [ -n "$name" ] && grep -q '^rtl/' "$root/dv/unit/$name.f" 2>/dev/null; then
    rm -rf "$work/root" && mkdir -p "$work/root/dv"
    ln -s "$copy" "$work/root/rtl"
    for entry in "$root"/dv/*; do
      ln -s "$entry" "$work/root/dv/"
    done
    rm "$work/root/dv/run_tests.py"
    cp "$root/dv/run_tests.py" "$work/root/dv/run_tests.py"
    runner=$work/root/dv/run_tests.py
  fi

  "$python" "$runner" --testlist "$work/testlist.txt" --known-issues /dev/null \
    --rtl-dir "$copy" --out-dir "$work" --jobs 1 --timeout "$timeout" >"$work/runner.log" 2>&1
  if grep -q '^compile .* failed' "$work/runner.log"; then
    echo "build-error	$(grep -m1 '^compile .* failed' "$work/runner.log")"
  elif grep -q '^PASS ' "$work/runner.log"; then
    echo "survived	test passed"
  elif grep -q '^FAIL .*timed out' "$work/runner.log"; then
    echo "timeout	$(grep -m1 '^FAIL ' "$work/runner.log")"
  elif grep -q '^FAIL ' "$work/runner.log"; then
    local evidence
    evidence=$(grep -h -m1 -E "$check_line" "$work"/tests/*.log 2>/dev/null | head -n 1)
    if [ -n "$evidence" ]; then
      echo "killed	${evidence:0:160}"
    else
      echo "error	no check fired: $(grep -m1 '^FAIL ' "$work/runner.log")"
    fi
  else
    echo "error	runner gave no result, see $work/runner.log"
  fi
}

run_baseline() {
  local test=$1 work
  work="$out/baseline/$(test_slug "$test")"
  rm -rf "$work" && mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"
  simulate "$work" "$test" "$work/rtl" >"$work/result"
}

# the copy of rtl/ with one fault, or a result line saying why there is none
make_copy() {
  local id=$1 row file line commit old new work actual indent
  row=$(row_of "$id")
  file=$(field "$row" 2)
  line=$(field "$row" 3)
  commit=$(field "$row" 4)
  old=$(field "$row" 8)
  new=$(field "$row" 9)
  work="$out/$id"
  rm -rf "$work" && mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"

  # apply the fault to the copy
  line=$(locate "$file" "$line" "$commit" "$old")
  if ! [[ "$line" =~ ^[0-9]+$ ]]; then
    printf '%s\n' "$line" >"$work/result"
    return 1
  fi
  actual=$(sed -n "${line}p" "$root/$file")
  indent=${actual%%[![:space:]]*}
  LINE="$line" TEXT="$indent$new" awk 'NR == ENVIRON["LINE"] { print ENVIRON["TEXT"]; next } { print }' \
    "$root/$file" >"$work/rtl/$(basename "$file")"
  if cmp -s "$root/$file" "$work/rtl/$(basename "$file")"; then
    printf 'error\tthe change left %s unchanged\n' "$file" >"$work/result"
    return 1
  fi
}

run_mutant() {
  local id=$1
  make_copy "$id" || return 0
  simulate "$out/$id" "$(field "$(row_of "$id")" 10)" "$out/$id/rtl" >"$out/$id/result"
}

# a row shown equivalent keeps that status only while its proof still passes
run_proof() {
  local id=$1 log
  mkdir -p "$out/proofs"
  log="$out/proofs/$id.log"
  if MUTANT_DIR=$out "$root/dv/mutants/prove.sh" "$id" >"$log" 2>&1; then
    printf 'equivalent\t%s\n' "$(tr '\n' ' ' <"$log" | sed 's/ (see [^)]*)//g')" >"$out/proofs/$id.result"
  else
    printf 'error\tproof failed: %s\n' "$(tr '\n' ' ' <"$log")" >"$out/proofs/$id.result"
  fi
}

case "${1:-}" in
  --baseline)
    run_baseline "$2"
    exit 0
    ;;
  --mutant)
    run_mutant "$2"
    exit 0
    ;;
  --proof)
    run_proof "$2"
    exit 0
    ;;
  --copy)
    make_copy "$2" || { cat "$out/$2/result" >&2; exit 1; }
    echo "$out/$2/rtl"
    exit 0
    ;;
esac

if [ -z "${SIM_RUN:-}" ] || [ -z "${SIM_COMPILE:-}" ]; then
  echo "SIM_COMPILE and SIM_RUN are not set: run the mutants through 'make mutants'" >&2
  exit 2
fi

# selection
if [ $# -gt 0 ]; then
  ids=("$@")
else
  mapfile -t ids < <(rows | cut -f 1)
fi
for id in "${ids[@]}"; do
  if [ -z "$(row_of "$id")" ]; then
    echo "no mutant $id in $table" >&2
    exit 2
  fi
done

# rows shown equivalent are proved again, waived rows are listed and not run
runnable=()
proved=()
for id in "${ids[@]}"; do
  case "$(field "$(row_of "$id")" 11)" in
    waived*) ;;
    equivalent*) proved+=("$id") ;;
    *) runnable+=("$id") ;;
  esac
done
mapfile -t tests < <(for id in "${runnable[@]}"; do field "$(row_of "$id")" 10; done | sort -u)

waived=$(rows | cut -f 11 | grep -c '^waived')
if [ "$waived" -gt 2 ]; then
  echo "$waived mutants are waived, at most two may be" >&2
  exit 2
fi

# proofs, baselines and mutants share the job slots
mkdir -p "$out"
start=$(date +%s)
{
  for id in "${proved[@]}"; do printf -- '--proof\0%s\0' "$id"; done
  for test in "${tests[@]}"; do printf -- '--baseline\0%s\0' "$test"; done
  for id in "${runnable[@]}"; do printf -- '--mutant\0%s\0' "$id"; done
} | xargs -0 -r -n 2 -P "$jobs" "$script"

declare -A baseline
for test in "${tests[@]}"; do
  baseline[$test]=$(cut -f 1 "$out/baseline/$(test_slug "$test")/result" 2>/dev/null || echo error)
  if [ "${baseline[$test]}" != survived ]; then
    echo "baseline $test does not pass: $(cat "$out/baseline/$(test_slug "$test")/result" 2>/dev/null)"
  fi
done

# report
killed=0
survived=0
other=0
equivalent=0
waived=0
known=0
failing=0
results="$out/results.tsv"
printf 'id\tresult\ttest\tstatus\tevidence\n' >"$results"
for id in "${ids[@]}"; do
  row=$(row_of "$id")
  test=$(field "$row" 10)
  status=$(field "$row" 11)
  case "$status" in
    equivalent*)
      result=$(cut -f 1 "$out/proofs/$id.result" 2>/dev/null || echo error)
      evidence=$(cut -f 2- "$out/proofs/$id.result" 2>/dev/null)
      if [ "$result" = equivalent ]; then
        equivalent=$((equivalent + 1))
      else
        [ -n "$evidence" ] || evidence="the proof gave no result"
        other=$((other + 1))
        failing=$((failing + 1))
      fi
      ;;
    waived*)
      result=waived
      evidence=${status#waived: }
      waived=$((waived + 1))
      ;;
    *)
      result=$(cut -f 1 "$out/$id/result" 2>/dev/null || echo error)
      evidence=$(cut -f 2- "$out/$id/result" 2>/dev/null)
      if [ "${baseline[$test]}" != survived ] && [ "$result" = killed ]; then
        result=unjudged
        evidence="the test fails without the fault"
      fi
      case "$result" in
        killed) killed=$((killed + 1)) ;;
        survived) survived=$((survived + 1)) ;;
        *) other=$((other + 1)) ;;
      esac
      reason=$(known_reason "$id")
      if [ "$result" != killed ] && [ -n "$reason" ]; then
        evidence="KNOWN $reason ($result: $evidence)"
        known=$((known + 1))
      elif [ "$result" != killed ]; then
        failing=$((failing + 1))
      elif [ -n "$reason" ]; then
        evidence="$evidence (killed now, remove it from the known issues)"
      fi
      ;;
  esac
  printf '%s %-10s %-28s %s\n' "$id" "$result" "$test" "$evidence"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$result" "$test" "$status" "$evidence" >>"$results"
done

echo "results in $results after $(($(date +%s) - start)) s"
summary="$killed killed, $survived survived"
[ "$other" -eq 0 ] || summary="$summary, $other not judged"
echo "$summary"
echo "$equivalent equivalent, $waived waived, $known known, $failing failing"
[ "$failing" -eq 0 ]

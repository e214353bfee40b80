#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${CNU_FAULT_DIR:-$root/build/cnu_faults}
jobs=${CNU_FAULT_JOBS:-2}

# text of a copy of chv_cnu.v replaced, after checking that it occurs exactly once
patch() {
  OLD=$2 NEW=$3 perl -0pi -e '
    my $count = () = /\Q$ENV{OLD}\E/g;
    die "chv_cnu.v no longer holds exactly one:\n$ENV{OLD}\n" if $count != 1;
    s/\Q$ENV{OLD}\E/$ENV{NEW}/;
  ' "$1/chv_cnu.v"
}

# the direct forward of a same-row WB write is placed ahead of the restore data
restore_forward() {
  patch "$1" \
    "    end else if (rd_restore) begin
      rd_cs_used = rd_snap_cs;
    end else if (rd_fwd_data) begin
      rd_cs_used = state_wr_data;
" \
    "    end else if (rd_fwd_data) begin
      rd_cs_used = state_wr_data;
    end else if (rd_restore) begin
      rd_cs_used = rd_snap_cs;
"
}

# an active lane takes part in the compares whatever its descriptor's valid bit
invalid_lane() {
  patch "$1" \
    "assign rd_lane_keep[lane]   = rd_lane_valid_reg[lane] & rd_desc_valid_reg[lane_desc];" \
    "assign rd_lane_keep[lane]   = rd_lane_valid_reg[lane];"
}

status=0
for kind in ${CNU_FAULT_KINDS:-clean restore_forward invalid_lane}; do
  dir=$out/$kind
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$dir/rtl"
  if [ "$kind" != clean ]; then "$kind" "$dir/rtl" || exit 2; fi
  log=$dir/run.log
  make -C "$root" --no-print-directory test \
    TEST_ARGS="--kind unit --name tb_cnu --jobs $jobs --rtl-dir $dir/rtl --out-dir $dir" >"$log" 2>&1
  result=$?
  failed=$(grep -c '^FAIL' "$log")
  restore_errors=$(cat "$dir"/tests/*.log 2>/dev/null | grep -c '^ERROR cycle.*(restore row)')
  lane_errors=$(cat "$dir"/tests/*.log 2>/dev/null | grep -c '^ERROR cycle.*of invalid descriptor')
  other_errors=$(cat "$dir"/tests/*.log 2>/dev/null | grep '^ERROR cycle' |
    grep -vc '(restore row)\|of invalid descriptor')
  case $kind in
    clean) caught=$([ $result = 0 ] && echo 1 || echo 0) ;;
    restore_forward) caught=$restore_errors ;;
    *) caught=$lane_errors ;;
  esac
  verdict="$failed failing runs, $restore_errors restore row errors, $lane_errors invalid lane errors, $other_errors other errors"
  if [ "$kind" = clean ]; then
    [ "$caught" = 1 ] || { verdict="$verdict, FAILED, so no fault can be judged"; status=1; }
  else
    [ "$caught" -gt 0 ] || { verdict="$verdict, NOT CAUGHT"; status=1; }
  fi
  echo "$kind: $verdict (log $log)"
done
exit $status

#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${RESTORE_FAULT_DIR:-$root/build/restore_faults}
build=${RESTORE_FAULT_BUILD:-small}
tests=${RESTORE_FAULT_TESTS:-^(search_r2|search_random)}

# the snapshot memory gets a model of its own, clean or with one flipped bit at slot 0, row 0;
# bit 0 is the R sign of lane 0 and bit WIDTH - 8 * LANES the posterior of lane 0 (both first occurrences)
set_faults() {
  write_fault=""
  read_fault=""
  case $1 in
    capture_sign) write_fault=" ^ {{(WIDTH-1){1'b0}}, addr == 0}" ;;
    capture_post) write_fault=" ^ ({{(WIDTH-1){1'b0}}, addr == 0} << (WIDTH - 8 * LANES))" ;;
    restore_sign) read_fault=" ^ {{(WIDTH-1){1'b0}}, addr == 0}" ;;
  esac
}

# the posterior unit gets the candidate's prior one step off wherever the forced Q lies beyond 33 in
# magnitude, so its forced posterior moves one step toward zero while the captured posterior, the
# saturated message and the sign of the update stay as they were
forced_post() {
  local top=$1/chv_top.v
  [ "$(grep -c '^  ) u_vnu ($' "$top")" = 1 ] || { echo "chv_top.v no longer holds one u_vnu" >&2; return 1; }
  sed -i '/^  ) u_vnu ($/,/^  );$/s/^\(      \.force_prior *\)(force_prior),$/\1(force_prior_fault),/' "$top"
  [ "$(grep -c '(force_prior_fault),$' "$top")" = 1 ] || { echo "u_vnu no longer takes force_prior" >&2; return 1; }
  [ "$(grep -c '^endmodule$' "$top")" = 1 ] || { echo "chv_top.v no longer ends in one endmodule" >&2; return 1; }
  sed -i '/^endmodule$/d' "$top"
  cat >>"$top" <<'EOF_FAULT'

  reg  [LANES*VAR_W-1:0] fault_rd_var;
  reg  [      LANES-1:0] fault_rd_first;
  wire [      LANES-1:0] fault_up;
  wire [      LANES-1:0] fault_down;

  always @(posedge clk)
    if (pipe_adv_front) begin
      fault_rd_var   <= de_lane_var;
      fault_rd_first <= de_lane_first;
    end

  genvar fault_lane;
  generate
    for (fault_lane = 0; fault_lane < LANES; fault_lane = fault_lane + 1) begin : g_fault
      wire signed [ `CHV_POST_W-1:0] post = rd_snap_post[fault_lane*`CHV_POST_W+:`CHV_POST_W];
      wire signed [  `CHV_MSG_W-1:0] r_old = rd_r_old[fault_lane*`CHV_MSG_W+:`CHV_MSG_W];
      wire signed [`CHV_PRIOR_W-1:0] prior = force_prior;
      wire signed [            10:0] forced = post + (post < 0 ? 11'sd31 : -11'sd31) - prior;
      wire signed [            10:0] q = forced - r_old;
      wire hit = rd_restore && rd_force_en && fault_rd_first[fault_lane] &&
          fault_rd_var[fault_lane*VAR_W+:VAR_W] == force_var && prior > -31 && prior < 31 &&
          forced < 126 && forced > -126;
      assign fault_up[fault_lane]   = hit && q > 33;
      assign fault_down[fault_lane] = hit && q < -33;
    end
  endgenerate

  wire [`CHV_PRIOR_W-1:0] force_prior_fault = |fault_up ? force_prior + 1'b1 : |fault_down ? force_prior - 1'b1 : force_prior;

endmodule
EOF_FAULT
}

copy() {
  local kind=$1 dir=$out/$1/rtl lanes
  rm -rf "$out/$kind"
  mkdir -p "$out/$kind"
  cp -r "$root/rtl" "$dir"
  [ "$(grep -c '\bchv_ram_1p\b' "$dir/chv_bt_snap.v")" = 1 ] || { echo "chv_bt_snap.v no longer holds one chv_ram_1p" >&2; return 1; }
  sed -i 's/\bchv_ram_1p\b/chv_ram_1p_fault/' "$dir/chv_bt_snap.v"
  for list in "$dir/chv_large.f" "$dir/chv_small.f"; do
    sed -i 's#^rtl/chv_ram_1p.v$#&\nrtl/chv_ram_1p_fault.v#' "$list"
  done
  lanes=$([ "$build" = small ] && echo 16 || echo 64)
  set_faults "$kind"
  if [ "$kind" = forced_post ]; then forced_post "$dir" || return 1; fi
  cat >"$dir/chv_ram_1p_fault.v" <<EOF
module chv_ram_1p_fault #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input               clk,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    input  [ WIDTH-1:0] wmask,
    output [ WIDTH-1:0] rdata
);
  localparam LANES = $lanes;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en && we) mem[addr] <= ((mem[addr] & ~wmask) | (wdata & wmask))$write_fault;
    if (en && !we) rdata_reg <= mem[addr]$read_fault;
  end

  assign rdata = rdata_reg;
endmodule
EOF
}

status=0
for kind in ${RESTORE_FAULT_KINDS:-clean capture_sign capture_post restore_sign forced_post}; do
  copy "$kind" || exit 2
  log=$out/$kind/run.log
  make -C "$root" --no-print-directory test \
    TEST_ARGS="--name '$tests' --build $build --jobs 2 --rtl-dir $out/$kind/rtl --out-dir $out/$kind" >"$log" 2>&1
  result=$?
  failed=$(grep -c '^FAIL' "$log")
  caught=$(grep -l 'trial [0-9]* (base sweep' "$out/$kind"/tests/*.log 2>/dev/null | wc -l)
  forced_q=$(cat "$out/$kind"/tests/*.log 2>/dev/null | grep -c '(forced) Q ')
  if [ "$kind" = clean ]; then
    verdict=$([ $result = 0 ] && echo passed || echo "FAILED, so no fault can be judged")
    [ $result = 0 ] || status=1
  else
    verdict="$failed failing runs, $caught with restore check errors, $forced_q forced-lane Q errors"
    [ "$caught" -gt 0 ] || { verdict="$verdict, NOT CAUGHT"; status=1; }
  fi
  echo "$kind: $verdict (log $log)"
done
exit $status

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
for kind in clean capture_sign capture_post restore_sign; do
  copy "$kind" || exit 2
  log=$out/$kind/run.log
  make -C "$root" --no-print-directory test \
    TEST_ARGS="--name '$tests' --build $build --jobs 2 --rtl-dir $out/$kind/rtl --out-dir $out/$kind" >"$log" 2>&1
  result=$?
  failed=$(grep -c '^FAIL' "$log")
  caught=$(grep -l 'trial [0-9]* (base sweep' "$out/$kind"/tests/*.log 2>/dev/null | wc -l)
  if [ "$kind" = clean ]; then
    verdict=$([ $result = 0 ] && echo passed || echo "FAILED, so no fault can be judged")
    [ $result = 0 ] || status=1
  else
    verdict="$failed failing runs, $caught with restore check errors"
    [ "$caught" -gt 0 ] || { verdict="$verdict, NOT CAUGHT"; status=1; }
  fi
  echo "$kind: $verdict (log $log)"
done
exit $status

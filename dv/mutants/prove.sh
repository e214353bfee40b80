#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${MUTANT_DIR:-$root/build/mutants}
export MUTANT_DIR=$out

if [ $# -lt 1 ]; then
  echo "usage: $0 ID [small|large]" >&2
  exit 2
fi
id=$1
build=${2:-small}

file=$(grep -v '^#' "$root/dv/mutants/table.tsv" | awk -F'\t' -v id="$id" '$1 == id { print $2 }')
if [ -z "$file" ]; then
  echo "no mutant $id" >&2
  exit 2
fi
module=$(basename "$file" .v)
copy=$("$root/dv/mutants/run.sh" --copy "$id")

# sources and defines of the build, read for both sides
slang_args() {
  local dir=$1 word
  echo -n "-I $dir"
  while read -r word; do
    case "$word" in
      +define+*) echo -n " -D ${word#+define+}" ;;
      rtl/*.v) echo -n " $dir/${word#rtl/}" ;;
    esac
  done <"$root/rtl/chv_$build.f"
  echo " --top $module"
}

work="$out/$id/eqy_$build"
rm -rf "$work"
mkdir -p "$work"
cat >"$work/$id.eqy" <<EOF
[gold]
read_slang $(slang_args "$root/rtl")
prep -top $module

[gate]
read_slang $(slang_args "$copy")
prep -top $module

[strategy sat]
use sat
depth 5
EOF

cd "$work"
if eqy -j "$(nproc)" "$id.eqy" >eqy.log 2>&1; then
  echo "$id $build: $module proved equivalent (see $work/eqy.log)"
else
  echo "$id $build: no proof of equivalence (see $work/eqy.log)"
  exit 1
fi

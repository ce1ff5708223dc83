#!/usr/bin/env bash
# Verilator with reuse of the object folder, for the mutant builds.
# Usage: verilate.sh VERILATOR-ARGUMENTS... , as VERILATOR= of the Makefile.
# Verilator rewrites every C++ file it generates, so make would recompile all of them. The
# generated files are set aside first, and each one that comes out the same again gets its old
# file back with its old time, so make recompiles only the C++ that the fault changed. The
# unit builds do not group their files, or one change would recompile a whole group.
set -euo pipefail

# Verilator builds here only after the reuse, so --binary becomes its parts without --build
args=()
make_args=()
mdir=obj_dir top=''
while (($#)); do
  case $1 in
    --binary) args+=(--main --exe --timing) ;;
    --Mdir) mdir=$2 ;;
    --top-module) top=$2 ;;
    -MAKEFLAGS) make_args+=("$2") ;;
  esac
  [[ $1 == --binary ]] || args+=("$1")
  shift
done
[[ -n $top ]] || { echo "verilate: no --top-module"; exit 1; }

# Earlier sources aside
mkdir -p "$mdir"
before="$mdir/.before"
rm -rf "$before"
mkdir "$before"
find "$mdir" -maxdepth 1 -type f \( -name '*.cpp' -o -name '*.h' -o -name '*.mk' -o -name '*__ver.d' \
  -o -name '*__verFiles.dat' \) -exec mv -t "$before" {} +

verilator "${args[@]}"

# Unchanged sources keep their times
for old in "$before"/*; do
  [[ -e $old ]] || continue
  new="$mdir/${old##*/}"
  if [[ -f $new ]] && cmp -s "$old" "$new"; then
    mv -f "$old" "$new"
  fi
done
rm -rf "$before"

# The compile jobs come from the calling make's job server
make -s --no-print-directory -C "$mdir" -f "V$top.mk" "${make_args[@]}"

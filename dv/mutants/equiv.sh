#!/usr/bin/env bash
# Proves a mutant row equivalent to the original RTL with eqy.
# Usage: equiv.sh ID ; exits 0 only when eqy proves the unit equivalent.
set -euo pipefail
cd "$(dirname "$0")/../.."
id=${1:?usage: equiv.sh ID}
# About 1,900 partitions per row, which took 4 minutes on a quiet machine and over 10 on a loaded one
limit=${EQUIV_TIMEOUT:-1500}

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
[[ -n $row ]] || { echo "equiv: no row $id"; exit 1; }
IFS=$'\t' read -r _ unit file line _ old new _ <<<"$row"
command -v eqy >/dev/null || { echo "equiv: eqy not found"; exit 1; }
for list in dv/mutants/nomatch.txt dv/mutants/pdr.txt; do
  [[ -f $list ]] || { echo "equiv: $list missing"; exit 1; }
done

# Gate copy
dir=build/mutants/equiv/$id
rm -rf "$dir"
mkdir -p "$dir/gate"
cp -r rtl "$dir/gate/"
python3 dv/mutants/apply.py "$dir/gate/$file" "$line" "$old" "$new" || { echo "equiv: line $line of $file has no '$old'"; exit 1; }

# Sources and config
# Every flop gets a zero init value. Without one, eqy's sat strategy meets -set-init-undef with
# -set-def-formal on the gate's $anyinit flops, and any partition holding a flop passes vacuously.
# Nets listed for the row in nomatch.txt are no match points, for a mutant whose changed net is
# masked further down.
# Partitions listed for the row in pdr.txt go to abc pdr instead of sat. Unmatched registers make
# them sequential, and k-induction fails there because a stalled stage can hold an unreachable
# value for any number of cycles.
mapfile -t sources < <(grep '^rtl/' "dv/unit/$unit/tb.f")
cat >"$dir/equiv.eqy" <<CFG
[gold]
read_slang -DSYNTHESIS ${sources[*]/#/$PWD/} --top $unit
prep -top $unit
memory_map
setundef -zero -init

[gate]
read_slang -DSYNTHESIS ${sources[*]/#/$PWD/$dir/gate/} --top $unit
prep -top $unit
memory_map
setundef -zero -init

[match *]
$(awk -v id="$id" '$1 == id { for (i = 2; i <= NF; i++) print "gold-nomatch " $i }' dv/mutants/nomatch.txt)

[strategy sat]
use sat
depth 10
CFG

mapfile -t pinned < <(awk -v id="$id" '$1 == id { for (i = 2; i <= NF; i++) print $i }' dv/mutants/pdr.txt)
if ((${#pinned[@]})); then
  {
    printf '\n[strategy pdr]\nuse sby\nengine abc pdr\n'
    printf 'pin %s\n' "${pinned[@]}"
    printf 'apply %s\n' "${pinned[@]}"
  } >>"$dir/equiv.eqy"
fi

# A time-out or any eqy error leaves no PASS status
status=0
timeout "$limit" eqy -f "$dir/equiv.eqy" -d "$dir/work" >"$dir/eqy.log" 2>&1 || status=$?
if [[ $status -eq 0 ]] && grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log"; then
  echo "equiv $id: proved equivalent"
  exit 0
fi
echo "equiv $id: not proved (eqy exit $status, log $dir/eqy.log)"
tail -5 "$dir/eqy.log"
exit 1

#!/usr/bin/env bash
# Proves a mutant row equivalent to the original RTL, with eqy or, for rows in sby.txt, with sby.
# Usage: equiv.sh ID ; exits 0 only when the proof passes.
set -euo pipefail
cd "$(dirname "$0")/../.."
id=${1:?usage: equiv.sh ID}
# About 1,900 partitions per row, which took 4 minutes on a quiet machine and over 10 on a loaded one
limit=${EQUIV_TIMEOUT:-1500}

row=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' dv/mutants/mutants.tsv)
[[ -n $row ]] || { echo "equiv: no row $id"; exit 1; }
IFS=$'\t' read -r _ unit file line _ old new _ <<<"$row"
for list in dv/mutants/nomatch.txt dv/mutants/pdr.txt dv/mutants/sby.txt; do
  [[ -f $list ]] || { echo "equiv: $list missing"; exit 1; }
done

# Gate copy
dir=${MUTANT_DIR:-build/mutants}/equiv/$id
[[ $dir == /* ]] || dir=$PWD/$dir
rm -rf "$dir"
mkdir -p "$dir/gate"
cp -r rtl "$dir/gate/"
python3 dv/mutants/apply.py "$dir/gate/$file" "$line" "$old" "$new" || { echo "equiv: line $line of $file has no '$old'"; exit 1; }
mapfile -t sources < <(grep '^rtl/' "dv/unit/$unit/tb.f")

# Rows proved by sby
# Both designs are flattened under the top named in sby.txt (a harness of that name here, or an
# RTL module) and joined by equiv_make. Every flop starts at zero, as in the eqy proofs below.
# The $equiv cells make both designs read the gold value of each net that has the same name in
# both, so the gate logic works on the gold state. equiv_simple proves most cells one step at a
# time, and equiv_assert.v turns the rest into assertions that abc pdr proves without bound,
# under the harness's assumptions. Nets listed for the row in nomatch.txt are not matched.
# Any status but PASS, a time-out included, fails the row.
top=$(awk -v id="$id" '$1 == id { print $2 }' dv/mutants/sby.txt)
if [[ -n $top ]]; then
  command -v sby >/dev/null || { echo "equiv: sby not found"; exit 1; }
  harness=""
  [[ -f dv/mutants/$top.sv ]] && harness=$PWD/dv/mutants/$top.sv
  awk -v id="$id" '$1 == id { for (i = 2; i <= NF; i++) print $i }' dv/mutants/nomatch.txt \
    >"$dir/nomatch.txt"
  {
    printf '[options]\nmode prove\ntimeout %s\n\n[engines]\nabc pdr\n\n[script]\n' "$limit"
    for design in gold gate; do
      root=$PWD
      [[ $design == gate ]] && root=$dir/gate
      printf 'read_slang -DSYNTHESIS --top %s %s %s\n' "$top" "${sources[*]/#/$root/}" "$harness"
      printf 'prep -flatten -top %s\nsetundef -zero -init\nrename %s %s\ndesign -stash %s\n' \
        "$top" "$top" "$design" "$design"
    done
    printf 'design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n'
    printf 'equiv_make -blacklist %s gold gate equiv\n' "$dir/nomatch.txt"
    printf 'hierarchy -top equiv\nequiv_simple\nequiv_status\n'
    printf 'equiv_remove\nopt_clean\ntechmap -map %s t:$equiv\nopt_clean\n' \
      "$PWD/dv/mutants/equiv_assert.v"
  } >"$dir/equiv.sby"
  status=0
  timeout "$((limit + 60))" sby -f -d "$dir/sby" "$dir/equiv.sby" >"$dir/sby.log" 2>&1 || status=$?
  result=$(cut -d' ' -f1 "$dir/sby/status" 2>/dev/null | head -1 || true)
  if [[ $status -eq 0 && $result == PASS ]]; then
    echo "equiv $id: proved equivalent by sby"
    exit 0
  fi
  echo "equiv $id: not proved (sby exit $status, status ${result:-none}, log $dir/sby.log)"
  tail -5 "$dir/sby.log"
  exit 1
fi

command -v eqy >/dev/null || { echo "equiv: eqy not found"; exit 1; }

# Sources and config
# Every flop gets a zero init value. Without one, eqy's sat strategy meets -set-init-undef with
# -set-def-formal on the gate's $anyinit flops, and any partition holding a flop passes vacuously.
# Nets listed for the row in nomatch.txt are no match points, for a mutant whose changed net is
# masked further down.
# Partitions listed for the row in pdr.txt go to abc pdr instead of sat. Unmatched registers make
# them sequential, and k-induction fails there because a stalled stage can hold an unreachable
# value for any number of cycles.
cat >"$dir/equiv.eqy" <<CFG
[gold]
read_slang -DSYNTHESIS ${sources[*]/#/$PWD/} --top $unit
prep -top $unit
memory_map
setundef -zero -init

[gate]
read_slang -DSYNTHESIS ${sources[*]/#/$dir/gate/} --top $unit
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

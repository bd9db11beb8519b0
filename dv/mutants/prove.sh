#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the RTL with eqy
#
# Usage: prove.sh ID
#
# The row's fault is applied to a copy of its file, and eqy compares the unit
# that holds the line, with the RTL as gold and the copy as gate. A pass is
# the only proof; any other end is reported as a failure.

set -euo pipefail

id=${1:?usage: prove.sh ID}
here=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
repo=$(git -C "$here" rev-parse --show-toplevel)
work=${MUTANT_BUILD:-$repo/build/mutants}/prove_$id
rm -rf "$work"
mkdir -p "$work"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$here/mutants.tsv")
[[ -n "$row" ]] || { echo "prove: no row $id"; exit 2; }
IFS=$'\t' read -r _ file line unit _ _ old new _ _ <<<"$row"

# Apply the fault to a copy
cp "$repo/$file" "$work/gate.sv"
if [[ "$(sed -n "${line}p" "$work/gate.sv")" != "$old" ]]; then
  echo "prove: $id old text is not on $file:$line"
  exit 2
fi
NEW="$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$work/gate.sv"

# Collect the files of the unit from the file list, up to the unit itself
sources=()
while read -r source; do
  [[ "$source" == "$file" ]] && break
  sources+=("$repo/$source")
done <"$repo/rtl/qz_dmc.f"

cat >"$work/$id.eqy" <<EQY
[gold]
read_slang ${sources[*]} $repo/$file --top $unit --ignore-assertions
prep -top $unit
memory_map
opt_clean

[gate]
read_slang ${sources[*]} $work/gate.sv --top $unit --ignore-assertions
prep -top $unit
memory_map
opt_clean

[strategy sat]
use sat
depth 5
EQY

echo "prove: $id, $unit, running eqy"
cd "$work"
if eqy -f "$id.eqy" >"$id.log" 2>&1 && grep -q 'DONE (PASS' "$id.log"; then
  echo "prove: $id is equivalent"
  echo "1 passed, 0 failed"
else
  tail -n 5 "$id.log"
  echo "prove: $id not proved"
  echo "0 passed, 1 failed"
  exit 1
fi

#!/usr/bin/env bash
# Usage: bash dv/mutants/prove.sh ID   (runs dv/mutants/ID.eqy on the committed RTL and the row's mutant)
set -u
cd "$(dirname "$0")/../.."
id=${1:?mutant id}
row=$(grep -v '^#' dv/mutants/mutants.tsv | awk -F'\t' -v id="$id" '$1 == id')
if [ -z "$row" ] || [ ! -f "dv/mutants/$id.eqy" ]; then
  echo "no row or no eqy file for $id"
  exit 1
fi
IFS=$'\t' read -r _ _ file line _ _ old new _ <<<"$row"
dir=build/mutants/prove-$id
rm -rf "$dir"
mkdir -p "$dir/gold" "$dir/gate"
git archive HEAD rtl dv/mutants | tar -x -C "$dir/gold"
git archive HEAD rtl dv/mutants | tar -x -C "$dir/gate"

# Same lookup as run.sh: the match of the old text nearest the recorded line
at=$(OLD="$old" AT="$line" awk '$0 == ENVIRON["OLD"] {
    distance = NR - ENVIRON["AT"]; if (distance < 0) distance = -distance
    if (best == "" || distance < best) { best = distance; found = NR } }
  END { print found }' "$dir/gate/$file")
if [ -z "$at" ]; then
  echo "$id: line gone"
  exit 1
fi
NEW="$new" AT="$at" awk 'NR == ENVIRON["AT"] { print ENVIRON["NEW"]; next } { print }' \
  "$dir/gate/$file" >"$dir/gate/$file.mutant" && mv "$dir/gate/$file.mutant" "$dir/gate/$file"

cp "dv/mutants/$id.eqy" "$dir/"
(cd "$dir" && eqy -f "$id.eqy" -j "${JOBS:-1}" >eqy.log 2>&1)
status=$?
tail -n 3 "$dir/eqy.log"
[ $status -eq 0 ] && grep -q 'Successfully proved designs equivalent' "$dir/eqy.log"

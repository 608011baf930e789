#!/usr/bin/env bash
# Mutant equivalence proofs
set -euo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
build=$(realpath -m "${BUILD:-build}")/mutants/equiv

for id in "$@"; do
  echo "equiv: $id"
  work=$build/$id

  # Set the original beside the mutated copy
  rm -rf "$work"
  mkdir -p "$work/gold"
  cp -r rtl "$work/gold/rtl"
  python3 dv/mutants/run.py --only "$id" --apply "$work"
  mv "$work/$id" "$work/gate"

  # Prove, and fail on anything but a full proof
  (cd "$work" && eqy -f -d eqy "$root/dv/mutants/$id.eqy" >eqy.log 2>&1) || { tail -n 20 "$work/eqy.log"; exit 1; }
  grep -q "Successfully proved designs equivalent" "$work/eqy.log" || { tail -n 20 "$work/eqy.log"; exit 1; }
  echo "equiv: $id equivalent"
done

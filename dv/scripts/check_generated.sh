#!/usr/bin/env bash
# Regenerates every generated test input into a scratch folder and compares it with the committed copy.
set -euo pipefail
scratch=$(mktemp -d)
trap 'rm -rf "$scratch"' EXIT
status=0
for generator in dv/scripts/gen_*.py; do
  python3 "$generator" --out "$scratch"
done
for generated in "$scratch"/*; do
  committed=dv/tests/cases/$(basename "$generated")
  if ! cmp -s "$generated" "$committed"; then
    echo "generated file differs from its generator: $committed"
    status=1
  fi
done
[[ $status -eq 0 ]] && echo "generated test inputs match their generators"
exit $status

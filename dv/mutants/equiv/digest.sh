#!/usr/bin/env bash
# prints the digest of what a proof depends on: its row of the table, its own
# folder and the RTL that it reads; run from the repository root
set -euo pipefail
id=$1
folder=dv/mutants/equiv/$id

row=$(grep "^$id"$'\t' dv/mutants/mutants.tsv)
{
  echo "$row"
  find "$folder" -type f | sort | xargs sha256sum
  grep -v '^\s*$' "$folder/sources" | xargs sha256sum
} | sha256sum | cut -d' ' -f1

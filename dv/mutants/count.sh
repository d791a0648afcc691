#!/bin/bash
# -----------------------------------------------------------------------------
# count.sh
# Outcome counts of a mutant run
# -----------------------------------------------------------------------------
#
# Usage: count.sh ID...
# Reads build/mutants/ID.outcome of every row given, prints one line per
# outcome kind and fails when a row failed or has no outcome, when the table
# holds an id twice or when more than two rows are waived.

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/mutants
status=0

duplicates=$(tail -n +2 "$root/dv/mutants/table.tsv" | cut -f1 | sort | uniq -d | tr '\n' ' ')
if [ -n "$duplicates" ]; then
  echo "FAIL mutants: ids held twice in the table: $duplicates"
  status=1
fi

waived=$(tail -n +2 "$root/dv/mutants/waivers.tsv" | grep -c .)
if [ "$waived" -gt 2 ]; then
  echo "FAIL mutants: $waived waivers, at most 2 are allowed"
  status=1
fi

declare -A count=([killed]=0 [killed-further]=0 [proven]=0 [waived]=0 [known]=0 [failed]=0 [missing]=0)
declare -A rows=()
for id in "$@"; do
  kind=missing
  [ -f "$work/$id.outcome" ] && read -r kind _ < "$work/$id.outcome"
  [ -n "${count[$kind]+set}" ] || kind=failed
  count[$kind]=$(( count[$kind] + 1 ))
  rows[$kind]="${rows[$kind]:-}${rows[$kind]:+ }$id"
done

printf 'Mutant rows        %4d\n' $#
for kind in killed killed-further proven waived known failed missing; do
  names=
  [ "$kind" = killed ] || names=${rows[$kind]:-}
  printf '  %-16s %4d  %s\n' "$kind" "${count[$kind]}" "$names" | sed 's/ *$//'

done

if [ "${count[failed]}" -gt 0 ] || [ "${count[missing]}" -gt 0 ]; then
  echo "FAIL mutants: ${count[failed]} failed, ${count[missing]} without an outcome"
  exit 1
fi
[ $status -eq 0 ] || exit 1
echo "PASS mutants ($# rows)"

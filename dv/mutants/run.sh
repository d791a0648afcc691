#!/bin/bash
# -----------------------------------------------------------------------------
# run.sh
# Apply one mutant to a copy and run its test
# -----------------------------------------------------------------------------
#
# Usage: run.sh ID
# MUTANT_TIMEOUT sets the wall-clock limit of the build and test in seconds
# (1200 when unset) for a machine under load.
# The row is killed when its test reports FAIL or a failed assertion, the
# cycle watchdog included. A build error and a wall-clock time-out are no
# kill, and no waiver or known entry passes them. The outcome goes to build/mutants/ID.outcome
# for count.sh. Exits 0 for a killed, proven, waived or known row.

set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
waivers=$root/dv/mutants/waivers.tsv
id=$1
work=$root/build/mutants
copy=$work/$id
mkdir -p "$work"
rm -f "$work/$id.outcome"

# Outcome line: kind, then how
outcome() { echo "$*" > "$work/$id.outcome"; }

# The copy compiles through the cache of this tree
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { outcome failed no-row; echo "FAIL mutant $id: no such row"; exit 1; }
# Fields by position, since a fault may delete its text and leave one empty
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
unit=$(field 2)
file=$(field 3)
line=$(field 4)
class=$(field 5)
old=$(field 6)
new=$(field 7)
test=$(field 8)

rm -rf "$copy"
mkdir -p "$copy/build"
(cd "$root" && tar --exclude=./build --exclude=./.git -cf - .) | tar -C "$copy" -xf -

if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit(1)
text[line - 1] = text[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(text))
PY
then
  outcome failed line-gone
  echo "FAIL mutant $id ($unit $class): the old text is not on line $line of $file"
  exit 1
fi

# A row with a proof runs the proof first, and its test only when the proof
# does not pass, because a test cannot kill a mutant that is equivalent
proofs=$root/dv/mutants/proofs.tsv
target=
proof_failed=0
if [ -f "$proofs" ] && grep -q -P "^$id\t" "$proofs"; then
  target=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$proofs")
fi
if [ -n "$target" ]; then
  if make -C "$root" "$target" > "$work/$id.proof.log" 2>&1; then
    outcome proven "$target"
    rm -rf "$copy"
    echo "PASS mutant $id ($unit $class): proven equivalent by make $target, test not run"
    exit 0
  fi
  proof_failed=1
fi

log=$copy/run.log
timeout "${MUTANT_TIMEOUT:-1200}" make -C "$copy" "$test" > "$log" 2>&1
code=$?
if grep -q -E '^FAIL |Assertion failed|watchdog' "$log"; then
  result=killed
elif [ $code -eq 124 ]; then
  result=timeout
elif [ $code -eq 0 ]; then
  result=survived
  # A further test of the row runs only on a survivor
  further=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$root/dv/mutants/further.tsv" 2>/dev/null)
  if [ -n "$further" ]; then
    timeout "${MUTANT_TIMEOUT:-1200}" make -C "$copy" "$further" > "$copy/further.log" 2>&1
    if grep -q -E '^FAIL |Assertion failed|watchdog' "$copy/further.log"; then
      result=killed
      test=$further
      outcome killed-further "$further"
    fi
  fi
elif ! grep -q -E '^(PASS|FAIL) ' "$log" && grep -q -E '%Error|error:' "$log"; then
  result=build-error
else
  result=error
fi

if [ "$result" = killed ]; then
  [ -f "$work/$id.outcome" ] || outcome killed "$test"
  rm -rf "$copy"
  echo "PASS mutant $id ($unit $class): killed by $test"
  exit 0
fi
if [ "$result" = survived ] && [ -f "$waivers" ] && grep -q -P "^$id\t" "$waivers"; then
  outcome waived "$result"
  echo "PASS mutant $id ($unit $class): $result, waived"
  exit 0
fi
if [ -n "$target" ]; then
  if [ $proof_failed -eq 0 ] && make -C "$root" "$target" > "$work/$id.proof.log" 2>&1; then
    outcome proven "$target"
    echo "PASS mutant $id ($unit $class): $result, proven equivalent by make $target"
    exit 0
  fi
  outcome failed "$result"
  echo "FAIL mutant $id ($unit $class): $result, and make $target did not pass"
  exit 1
fi
known=$root/dv/mutants/known.tsv
if [ "$result" = survived ] && [ -f "$known" ] && grep -q -P "^$id\t" "$known"; then
  outcome known "$result"
  echo "KNOWN mutant $id ($unit $class): $result under $test, listed as a known issue"
  exit 0
fi
outcome failed "$result"
echo "FAIL mutant $id ($unit $class): $result under $test"
exit 1

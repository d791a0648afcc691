#!/bin/bash
# -----------------------------------------------------------------------------
# prove_eqy.sh
# Equivalence proof of one mutant row by partitions
# -----------------------------------------------------------------------------
#
# Usage: prove_eqy.sh [--memory-map] [--blackbox MODULE]... [--nomatch NAME]...
#                     [--merge PATTERN]... ID TOP FILE...
# Applies row ID of the mutant table to a copy of its file and proves with EQY
# that module TOP read from FILE... (paths from the repository root, the row's
# file among them) is equivalent to the same module read with the copy. Every
# partition is proved by temporal induction with SymbiYosys, so the result is
# unbounded. An x that the copy produces, such as a read past the end of a
# vector, is taken as any value. The sat strategy of EQY is not used, because
# its fixed options leave no trace longer than one step and let it pass
# partitions whose registers differ.
#
# A signal given with --nomatch is not taken as a cut point, so the partition
# that reads it also holds its logic and state. --merge joins the partitions
# of the signals that PATTERN matches into one, so that the induction sees a
# counter together with the register whose reads its range guards, while the
# counter of both copies stays matched. --memory-map turns memories and ROMs
# into flip-flops and logic on both sides, which the induction engine needs
# when a read past an end or a case table became a memory. --blackbox reads
# MODULE, which must be among the files and not the row's, as an empty module
# with its ports in both copies, so its inputs are compared and its outputs
# are shared.
#
# PROOF_JOBS sets the number of partitions proved at once (2 when unset).
# Prints PASS or FAIL and exits 0 only on PASS.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
nomatch=()
merge=()
blackbox=()
map_memory=0
while [ -n "${1:-}" ] && [ "${1#--}" != "$1" ]; do
  case $1 in
    --memory-map) map_memory=1; shift ;;
    --nomatch) nomatch+=("$2"); shift 2 ;;
    --merge) merge+=("$2"); shift 2 ;;
    --blackbox) blackbox+=("$2"); shift 2 ;;
    *) echo "FAIL prove: unknown option $1"; exit 1 ;;
  esac
done
[ $# -ge 3 ] || { echo "FAIL prove: usage prove_eqy.sh [OPTION]... ID TOP FILE..."; exit 1; }
id=$1
top=$2
shift 2
name=prove-$(tr 'A-Z' 'a-z' <<< "$id")
work=$root/build/formal/$(tr 'A-Z' 'a-z' <<< "$id")
depth=${PROOF_DEPTH:-4}

for tool in eqy sby yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL $name: $tool not found"; exit 1; }
done

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "FAIL $name: no row $id"; exit 1; }
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
file=$(field 3)
line=$(field 4)
old=$(field 6)
new=$(field 7)

rm -rf "$work"
mkdir -p "$work/mutant"

# Mutant copy under the same module name, read only by the gate design
python3 - "$root/$file" "$line" "$old" "$new" "$work/mutant/$(basename "$file")" <<'PY'
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit("line of the row is gone")
text[line - 1] = text[line - 1].replace(old, new, 1)
open(out, "w").write("\n".join(text))
PY

# Empty modules with the ports of each black box
stubs=()
for module in ${blackbox[@]+"${blackbox[@]}"}; do
  stub=$work/${module}_stub.sv
  for source in "$@"; do
    [ "$source" != "$file" ] || continue
    python3 - "$root/$source" "$module" "$stub" <<'PY' || true
import re
import sys
path, module, out = sys.argv[1], sys.argv[2], sys.argv[3]
match = re.search(r"^module %s\b.*?^\);" % module, open(path).read(), flags=re.S | re.M)
if not match:
    sys.exit(1)
open(out, "w").write("(* blackbox *)\n" + match.group(0) + "\nendmodule\n")
PY
  done
  [ -f "$stub" ] || { echo "FAIL $name: module $module not found"; exit 1; }
  stubs+=("$stub")
done

gold=()
gate=()
found=0
for source in "$@"; do
  [ -f "$root/$source" ] || { echo "FAIL $name: $source missing"; exit 1; }
  skip=0
  for module in ${blackbox[@]+"${blackbox[@]}"}; do
    ! grep -q -E "^module $module\b" "$root/$source" || skip=1
  done
  [ $skip -eq 0 ] || continue
  gold+=("$root/$source")
  if [ "$source" = "$file" ]; then
    gate+=("$work/mutant/$(basename "$file")")
    found=1
  else
    gate+=("$root/$source")
  fi
done
gold+=(${stubs[@]+"${stubs[@]}"})
gate+=(${stubs[@]+"${stubs[@]}"})
[ $found -eq 1 ] || { echo "FAIL $name: $file is not among the sources"; exit 1; }

{
  echo "[gold]"
  echo "plugin -i slang"
  echo "read_slang --top $top ${gold[*]}"
  echo "prep -top $top"
  [ $map_memory -eq 0 ] || printf 'memory_map\nopt_clean\n'
  echo
  echo "[gate]"
  echo "plugin -i slang"
  echo "read_slang --top $top ${gate[*]}"
  echo "prep -top $top"
  [ $map_memory -eq 0 ] || printf 'memory_map\nopt_clean\n'
  echo
  if [ ${#nomatch[@]} -gt 0 ]; then
    echo "[match $top]"
    for signal in "${nomatch[@]}"; do
      echo "gold-nomatch $signal"
      echo "gate-nomatch $signal"
    done
    echo
  fi
  if [ ${#merge[@]} -gt 0 ]; then
    echo "[partition $top]"
    for pattern in "${merge[@]}"; do
      echo "merge $pattern"
    done
    echo
  fi
  echo "[strategy sby]"
  echo "use sby"
  echo "depth $depth"
  echo "engine smtbmc bitwuzla"
} > "$work/$id.eqy"

if (cd "$work" && eqy -j "${PROOF_JOBS:-2}" -f "$id.eqy" > eqy.log 2>&1) && grep -q "DONE (PASS" "$work/eqy.log"; then
  echo "PASS $name: $id is equivalent (every partition by induction, depth $depth)"
  exit 0
fi
tail -20 "$work/eqy.log"
echo "FAIL $name: see $work/eqy.log"
exit 1

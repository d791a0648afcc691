#!/bin/bash
# -----------------------------------------------------------------------------
# prove_m37.sh
# Equivalence proof of mutant M37 against the design
# -----------------------------------------------------------------------------
#
# Usage: prove_m37.sh
# Applies row M37 of the mutant table to a copy of the candidate selection,
# builds a miter of the design's selection and the copy with shared inputs,
# and proves with SymbiYosys that every register and output stays equal. The
# copy's read past the end of the sums is left as x and made a free value
# before any optimization can fold it, so the proof holds for every value.
# The assumptions are a reset in the first cycle and one power-up state of
# both copies, with the row counter in its range. Prints PASS or FAIL and exits 0 only on PASS.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/formal/m37
table=$root/dv/mutants/table.tsv
mode=${PROOF_MODE:-prove}
depth=${PROOF_DEPTH:-3}

for tool in sby yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL prove-m37: $tool not found"; exit 1; }
done

row=$(awk -F'\t' '$1 == "M37"' "$table")
[ -n "$row" ] || { echo "FAIL prove-m37: no row M37"; exit 1; }
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
file=$(field 3)
line=$(field 4)
old=$(field 6)
new=$(field 7)
[ "$(basename "$file")" = pav_fme_select.sv ] || { echo "FAIL prove-m37: row names $file"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Mutant copy under its own module name
python3 - "$root/$file" "$line" "$old" "$new" "$work/pav_fme_select_mutant.sv" <<'PY'
import re
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit("line of the row is gone")
text[line - 1] = text[line - 1].replace(old, new, 1)
body = "\n".join(text)
body, count = re.subn(r"^module pav_fme_select\b", "module pav_fme_select_mutant", body,
                      flags=re.M)
if count != 1:
    sys.exit("module declaration not found")
open(out, "w").write(body)
PY

sources=(
  "$root/rtl/pav_pkg.sv"
  "$root/rtl/fme/pav_fme_pkg.sv"
  "$root/rtl/fme/pav_fme_select.sv"
  "$work/pav_fme_select_mutant.sv"
  "$root/dv/formal/pav_fme_select_miter.sv"
)

{
  echo "[options]"
  echo "mode $mode"
  echo "depth $depth"
  echo
  echo "[engines]"
  echo "abc pdr"
  echo
  echo "[script]"
  echo "plugin -i slang"
  echo -n "read_slang --top pav_fme_select_miter"
  for source in "${sources[@]}"; do echo -n " $(basename "$source")"; done
  echo
  echo "proc"
  echo "setundef -anyseq"
  echo "prep -top pav_fme_select_miter"
  echo
  echo "[files]"
  for source in "${sources[@]}"; do echo "$source"; done
} > "$work/m37.sby"

if (cd "$work" && sby -f m37.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$work/sby.log"; then
  echo "PASS prove-m37: M37 is equivalent ($mode, depth $depth)"
  exit 0
fi
tail -20 "$work/sby.log"
echo "FAIL prove-m37: see $work/sby.log"
exit 1

#!/bin/bash
# -----------------------------------------------------------------------------
# prove_m35.sh
# Equivalence proof of mutant M35 against the design
# -----------------------------------------------------------------------------
#
# Usage: prove_m35.sh
# Applies row M35 of the mutant table to a copy of the fractional search
# package, builds a miter of the predictor median of the package and of the
# copy with shared inputs, and proves with SymbiYosys that the results are
# equal for every input. The function holds no state and its callers read
# only its result, so the proof covers every use. There is no assumption.
# Prints PASS or FAIL and exits 0 only on PASS.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/formal/m35
table=$root/dv/mutants/table.tsv
mode=${PROOF_MODE:-prove}
depth=${PROOF_DEPTH:-2}

for tool in sby yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL prove-m35: $tool not found"; exit 1; }
done

row=$(awk -F'\t' '$1 == "M35"' "$table")
[ -n "$row" ] || { echo "FAIL prove-m35: no row M35"; exit 1; }
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
file=$(field 3)
line=$(field 4)
old=$(field 6)
new=$(field 7)
[ "$(basename "$file")" = pav_fme_pkg.sv ] || { echo "FAIL prove-m35: row names $file"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Mutant copy under its own package name
python3 - "$root/$file" "$line" "$old" "$new" "$work/pav_fme_pkg_mutant.sv" <<'PY'
import re
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit("line of the row is gone")
text[line - 1] = text[line - 1].replace(old, new, 1)
body = "\n".join(text)
body, count = re.subn(r"^package pav_fme_pkg\b", "package pav_fme_pkg_mutant", body, flags=re.M)
if count != 1:
    sys.exit("package declaration not found")
open(out, "w").write(body)
PY

sources=(
  "$root/rtl/pav_pkg.sv"
  "$root/rtl/fme/pav_fme_pkg.sv"
  "$work/pav_fme_pkg_mutant.sv"
  "$root/dv/formal/pav_fme_median_miter.sv"
)

{
  echo "[options]"
  echo "mode $mode"
  echo "depth $depth"
  echo
  echo "[engines]"
  echo "smtbmc bitwuzla"
  echo
  echo "[script]"
  echo "plugin -i slang"
  echo -n "read_slang --top pav_fme_median_miter"
  for source in "${sources[@]}"; do echo -n " $(basename "$source")"; done
  echo
  echo "prep -top pav_fme_median_miter"
  echo
  echo "[files]"
  for source in "${sources[@]}"; do echo "$source"; done
} > "$work/m35.sby"

if (cd "$work" && sby -f m35.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$work/sby.log"; then
  # A bounded mode such as bmc is only a search, so it never counts as a proof
  if [ "$mode" = prove ]; then
    echo "PASS prove-m35: M35 is equivalent ($mode, depth $depth)"
    exit 0
  fi
  echo "FAIL prove-m35: mode $mode found no difference to depth $depth, which is no proof"
  exit 1
fi
tail -20 "$work/sby.log"
echo "FAIL prove-m35: see $work/sby.log"
exit 1

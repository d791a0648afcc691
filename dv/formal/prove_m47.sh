#!/bin/bash
# -----------------------------------------------------------------------------
# prove_m47.sh
# Equivalence proof of mutant M47 against the design
# -----------------------------------------------------------------------------
#
# Usage: prove_m47.sh
# Applies row M47 of the mutant table to a copy of the CABAC interval and
# resolution stages, builds a miter of the design and the copy with shared
# inputs, trial bins and the I_PCM limit included, and proves with SymbiYosys
# that the write commands, the verdict and the busy flag are equal. The
# assumptions are the bin order of the binarizer, which the miter states.
# MUTANT_TABLE and PROOF_WORK point to a scratch table and work folder, to
# show on a scratch row that the proof can fail. Prints PASS or FAIL and
# exits 0 only on PASS.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${PROOF_WORK:-$root/build/formal/m47}
table=${MUTANT_TABLE:-$root/dv/mutants/table.tsv}
mode=${PROOF_MODE:-prove}
depth=${PROOF_DEPTH:-8}

for tool in sby yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL prove-m47: $tool not found"; exit 1; }
done

row=$(awk -F'\t' '$1 == "M47"' "$table")
[ -n "$row" ] || { echo "FAIL prove-m47: no row M47"; exit 1; }
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
file=$(field 3)
line=$(field 4)
old=$(field 6)
new=$(field 7)
[ "$(basename "$file")" = pav_ec_cabac_arith.sv ] || { echo "FAIL prove-m47: row names $file"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Mutant copy under its own module name
python3 - "$root/$file" "$line" "$old" "$new" "$work/pav_ec_cabac_arith_mutant.sv" <<'PY'
import re
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit("line of the row is gone")
text[line - 1] = text[line - 1].replace(old, new, 1)
body = "\n".join(text)
body, count = re.subn(r"^module pav_ec_cabac_arith\b", "module pav_ec_cabac_arith_mutant", body,
                      flags=re.M)
if count != 1:
    sys.exit("module declaration not found")
open(out, "w").write(body)
PY

sources=(
  "$root/rtl/pav_pkg.sv"
  "$root/rtl/ec/pav_ec_pkg.sv"
  "$root/rtl/ec/pav_ec_cabac_arith.sv"
  "$work/pav_ec_cabac_arith_mutant.sv"
  "$root/dv/formal/pav_ec_cabac_arith_miter.sv"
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
  echo -n "read_slang --top pav_ec_cabac_arith_miter"
  for source in "${sources[@]}"; do echo -n " $(basename "$source")"; done
  echo
  echo "prep -top pav_ec_cabac_arith_miter"
  echo
  echo "[files]"
  for source in "${sources[@]}"; do echo "$source"; done
} > "$work/m47.sby"

if (cd "$work" && sby -f m47.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$work/sby.log"; then
  # A bounded mode such as bmc is only a search, so it never counts as a proof
  if [ "$mode" = prove ]; then
    echo "PASS prove-m47: M47 is equivalent ($mode, depth $depth)"
    exit 0
  fi
  echo "FAIL prove-m47: mode $mode found no difference to depth $depth, which is no proof"
  exit 1
fi
tail -20 "$work/sby.log"
echo "FAIL prove-m47: see $work/sby.log"
exit 1

#!/bin/bash
# -----------------------------------------------------------------------------
# prove_m81.sh
# Equivalence proof of mutant M81 against the design
# -----------------------------------------------------------------------------
#
# Usage: prove_m81.sh
# Applies row M81 of the mutant table to a copy of the mode decision costs and
# proves with SymbiYosys by k-induction that the decision sequence sees the
# same costs from both. Each copy drives its own model of the sequence, which
# starts, waits for and reads the costs as pav_md_decide does (see the miter).
# The assumptions are the ones that the reset rules and pipeline control give:
# a reset of at least 16 cycles (RESET_MIN_CYCLES) first and at every later
# reset, no stage start in reset after its first cycle, none in the cycle of
# a frame abort or the 11 cycles after it (proof ctrl_abort of make formal),
# and one power-up state of both copies. The lambda table is mapped to logic,
# because the induction would else take a ROM as free state. Prints PASS or
# FAIL and exits 0 only on PASS.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/formal/m81
table=$root/dv/mutants/table.tsv
mode=${PROOF_MODE:-prove}
depth=${PROOF_DEPTH:-8}

for tool in sby yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL prove-m81: $tool not found"; exit 1; }
done

row=$(awk -F'\t' '$1 == "M81"' "$table")
[ -n "$row" ] || { echo "FAIL prove-m81: no row M81"; exit 1; }
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
file=$(field 3)
line=$(field 4)
old=$(field 6)
new=$(field 7)
[ "$(basename "$file")" = pav_md_cost.sv ] || { echo "FAIL prove-m81: row names $file"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Mutant copy under its own module name
python3 - "$root/$file" "$line" "$old" "$new" "$work/pav_md_cost_mutant.sv" <<'PY'
import re
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit("line of the row is gone")
text[line - 1] = text[line - 1].replace(old, new, 1)
body = "\n".join(text)
body, count = re.subn(r"^module pav_md_cost\b", "module pav_md_cost_mutant", body, flags=re.M)
if count != 1:
    sys.exit("module declaration not found")
open(out, "w").write(body)
PY

sources=(
  "$root/rtl/pav_pkg.sv"
  "$root/rtl/md/pav_md_pkg.sv"
  "$root/rtl/md/pav_md_cost.sv"
  "$work/pav_md_cost_mutant.sv"
  "$root/dv/formal/pav_md_cost_miter.sv"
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
  echo -n "read_slang --top pav_md_cost_miter"
  for source in "${sources[@]}"; do echo -n " $(basename "$source")"; done
  echo
  echo "prep -top pav_md_cost_miter"
  echo "memory_map"
  echo "opt -fast"
  echo
  echo "[files]"
  for source in "${sources[@]}"; do echo "$source"; done
} > "$work/m81.sby"

if (cd "$work" && sby -f m81.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$work/sby.log"; then
  # A bounded mode such as bmc is only a search, so it never counts as a proof
  if [ "$mode" = prove ]; then
    echo "PASS prove-m81: M81 is equivalent ($mode, depth $depth)"
    exit 0
  fi
  echo "FAIL prove-m81: mode $mode found no difference to depth $depth, which is no proof"
  exit 1
fi
tail -20 "$work/sby.log"
echo "FAIL prove-m81: see $work/sby.log"
exit 1

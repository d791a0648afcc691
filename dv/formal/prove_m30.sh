#!/bin/bash
# -----------------------------------------------------------------------------
# prove_m30.sh
# Equivalence proof of mutant M30 against the design
# -----------------------------------------------------------------------------
#
# Usage: prove_m30.sh
# Applies row M30 of the mutant table to a copy of its file, builds a miter of
# the design's record path and the copy with shared inputs, and proves with
# SymbiYosys that every output the other units read is equal. The miter
# assumes a reset in the first cycle, no macroblock between a reset and the
# first frame start, at most 24 I_PCM source rows per macroblock, each
# response in the order of its request, and one power-up state of both
# copies. Prints PASS or FAIL and exits 0 only on PASS.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/formal/m30
table=$root/dv/mutants/table.tsv
mode=${PROOF_MODE:-prove}
depth=${PROOF_DEPTH:-24}

for tool in sby yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL prove-m30: $tool not found"; exit 1; }
done

row=$(awk -F'\t' '$1 == "M30"' "$table")
[ -n "$row" ] || { echo "FAIL prove-m30: no row M30"; exit 1; }
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
file=$(field 3)
line=$(field 4)
old=$(field 6)
new=$(field 7)
[ "$(basename "$file")" = pav_tq_record.sv ] || { echo "FAIL prove-m30: row names $file"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Mutant copy under its own module name
python3 - "$root/$file" "$line" "$old" "$new" "$work/pav_tq_record_mutant.sv" <<'PY'
import re
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit("line of the row is gone")
text[line - 1] = text[line - 1].replace(old, new, 1)
body = "\n".join(text)
body, count = re.subn(r"^module pav_tq_record\b", "module pav_tq_record_mutant", body, flags=re.M)
if count != 1:
    sys.exit("module declaration not found")
open(out, "w").write(body)
PY

sources=(
  "$root/rtl/pav_pkg.sv"
  "$root/rtl/tq/pav_tq_pkg.sv"
  "$root/rtl/if/pav_syntax_if.sv"
  "$root/rtl/if/pav_recon_if.sv"
  "$root/rtl/lib/pav_fifo.sv"
  "$root/rtl/tq/pav_tq_record.sv"
  "$work/pav_tq_record_mutant.sv"
  "$root/dv/formal/pav_tq_record_miter.sv"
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
  echo -n "read_slang --top pav_tq_record_miter"
  for source in "${sources[@]}"; do echo -n " $(basename "$source")"; done
  echo
  echo "prep -top pav_tq_record_miter"
  echo
  echo "[files]"
  for source in "${sources[@]}"; do echo "$source"; done
} > "$work/m30.sby"

if (cd "$work" && sby -f m30.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$work/sby.log"; then
  # A bounded mode such as bmc is only a search, so it never counts as a proof
  if [ "$mode" = prove ]; then
    echo "PASS prove-m30: M30 is equivalent ($mode, depth $depth)"
    exit 0
  fi
  echo "FAIL prove-m30: mode $mode found no difference to depth $depth, which is no proof"
  exit 1
fi
tail -20 "$work/sby.log"
echo "FAIL prove-m30: see $work/sby.log"
exit 1

#!/bin/bash
# -----------------------------------------------------------------------------
# prove_m95.sh
# Equivalence proof of mutant M95 against the design
# -----------------------------------------------------------------------------
#
# Usage: prove_m95.sh
# Row M95 changes only the value of the element that the CABAC slice end
# sends in END_FLUSH, a raw element of length 0, and pav_ec passes that
# element to nothing but the walk job. The script checks both facts on the
# text of the row and of pav_ec, then proves with SymbiYosys by k-induction
# that the element path (walk, record and level queues, emitter, packer and
# header bit count, wired as in pav_ec) gives equal words, bit counts,
# handshakes and busy flags for jobs that differ only in the values of raw
# elements of length 0. The assumptions are a reset in the first cycle and one
# power-up state but for those values. Prints PASS or FAIL and exits 0 only
# on PASS.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/formal/m95
table=$root/dv/mutants/table.tsv
mode=${PROOF_MODE:-prove}
depth=${PROOF_DEPTH:-3}

for tool in sby yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL prove-m95: $tool not found"; exit 1; }
done

row=$(awk -F'\t' '$1 == "M95"' "$table")
[ -n "$row" ] || { echo "FAIL prove-m95: no row M95"; exit 1; }
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
file=$(field 3)
line=$(field 4)
old=$(field 6)
new=$(field 7)
[ "$(basename "$file")" = pav_ec_cabac_end.sv ] || { echo "FAIL prove-m95: row names $file"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# The mutated line must still send a raw element of length 0 in END_FLUSH,
# and the slice end's element must reach only the walk job
python3 - "$root/$file" "$line" "$old" "$new" "$root/rtl/ec/pav_ec.sv" <<'PY'
import re
import sys
path, line, old, new, top = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit("line of the row is gone")
mutated = text[line - 1].replace(old, new, 1)
if not re.match(r"^\s*END_FLUSH:\s*out_element\s*=\s*make_element\(ELEM_RAW,\s*[^,]+,\s*'0\);\s*$", mutated):
    sys.exit("the mutated line is not the zero-length raw element of END_FLUSH: " + mutated.strip())
source = open(top).read()
uses = [use for use in re.findall(r"^.*\btail_element\b.*$", source, flags=re.M)]
expected = [r"^\s*element_t\s+tail_element;", r"^\s*job\.element\s*=\s*tail_element;",
            r"^\s*\.out_element\s*\(tail_element\),?"]
if len(uses) != len(expected) or not all(re.match(pattern, use) for pattern, use in zip(expected, uses)):
    sys.exit("tail_element of pav_ec has readers other than the walk job")
PY

sources=(
  "$root/rtl/pav_pkg.sv"
  "$root/rtl/ec/pav_ec_pkg.sv"
  "$root/rtl/ec/pav_ec_coeff_token_tab.sv"
  "$root/rtl/ec/pav_ec_total_zeros_tab.sv"
  "$root/rtl/ec/pav_ec_run_before_tab.sv"
  "$root/rtl/lib/pav_fifo.sv"
  "$root/rtl/ec/pav_ec_walk.sv"
  "$root/rtl/ec/pav_ec_emit.sv"
  "$root/rtl/ec/pav_ec_pack.sv"
  "$root/rtl/ec/pav_ec_hdr_bits.sv"
  "$root/dv/formal/pav_ec_path_copy.sv"
  "$root/dv/formal/pav_ec_path_miter.sv"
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
  echo -n "read_slang --top pav_ec_path_miter"
  for source in "${sources[@]}"; do echo -n " $(basename "$source")"; done
  echo
  echo "prep -top pav_ec_path_miter"
  echo "memory_map"
  echo "opt -fast"
  echo
  echo "[files]"
  for source in "${sources[@]}"; do echo "$source"; done
} > "$work/m95.sby"

if (cd "$work" && sby -f m95.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$work/sby.log"; then
  # A bounded mode such as bmc is only a search, so it never counts as a proof
  if [ "$mode" = prove ]; then
    echo "PASS prove-m95: M95 is equivalent ($mode, depth $depth)"
    exit 0
  fi
  echo "FAIL prove-m95: mode $mode found no difference to depth $depth, which is no proof"
  exit 1
fi
tail -20 "$work/sby.log"
echo "FAIL prove-m95: see $work/sby.log"
exit 1

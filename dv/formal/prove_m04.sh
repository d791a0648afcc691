#!/bin/bash
# -----------------------------------------------------------------------------
# prove_m04.sh
# Equivalence proof of mutant M04 against the design
# -----------------------------------------------------------------------------
#
# Usage: prove_m04.sh
# Applies row M04 of the mutant table to a copy of the read engine, builds a
# miter of the design and the copy with shared inputs, and proves with
# SymbiYosys by k-induction that every output is equal in every cycle, but
# beat_data, which is compared in every cycle after a beat was taken, the only
# cycles in which beat_valid can be set. The script checks on the text of the
# RTL that beat_data reaches nothing but the r_data of the read clients and
# that every client reads r_data only under its r_valid. The assumptions are a
# reset in the first cycle and one power-up state of both copies but for the
# read data register. MUTANT_TABLE names another table with a row M04.
# Prints PASS or FAIL and exits 0 only on PASS.

set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/formal/m04
table=${MUTANT_TABLE:-$root/dv/mutants/table.tsv}
mode=${PROOF_MODE:-prove}
depth=${PROOF_DEPTH:-4}

for tool in sby yosys; do
  command -v "$tool" > /dev/null || { echo "FAIL prove-m04: $tool not found"; exit 1; }
done

row=$(awk -F'\t' '$1 == "M04"' "$table")
[ -n "$row" ] || { echo "FAIL prove-m04: no row M04"; exit 1; }
field() { awk -F'\t' -v n="$1" '{ print $n }' <<< "$row"; }
file=$(field 3)
line=$(field 4)
old=$(field 6)
new=$(field 7)
[ "$(basename "$file")" = pav_axi_rd.sv ] || { echo "FAIL prove-m04: row names $file"; exit 1; }

rm -rf "$work"
mkdir -p "$work"

# Mutant copy under its own module name
if ! python3 - "$root/$file" "$line" "$old" "$new" "$work/pav_axi_rd_mutant.sv" <<'PY'
import re
import sys
path, line, old, new, out = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit("line of the row is gone")
text[line - 1] = text[line - 1].replace(old, new, 1)
body = "\n".join(text)
body, count = re.subn(r"^module pav_axi_rd\b", "module pav_axi_rd_mutant", body, flags=re.M)
if count != 1:
    sys.exit("module declaration not found")
open(out, "w").write(body)
PY
then
  echo "FAIL prove-m04: mutant copy not written"
  exit 1
fi

# Readers of the read data outside the engine
if ! python3 - "$root/rtl" <<'PY'
import pathlib
import re
import sys
rtl = pathlib.Path(sys.argv[1])
sources = {path: path.read_text().split("\n") for path in sorted(rtl.rglob("*.sv"))}

instances = [(path, number) for path, text in sources.items()
             for number, line in enumerate(text) if re.match(r"^\s*pav_axi_rd\s+#?\(?", line)]
if [path.name for path, _ in instances] != ["pav_axi.sv"]:
    sys.exit("pav_axi_rd is instantiated other than once in pav_axi")

top = sources[rtl / "axi" / "pav_axi.sv"]
uses = [line for line in top if re.search(r"\bread_beat_data\b", line)]
expected = [r"^\s*logic\s+\[\s*DATA_W-1:0\]\s+read_beat_data;",
            r"^\s*\.beat_data\s*\(read_beat_data\),?"] + \
           [r"^\s*assign\s+rd_%s\.r_data\s*=\s*read_beat_data;" % client
            for client in ("win_luma", "win_chroma", "src_luma", "src_chroma")]
if len(uses) != len(expected) or not all(re.match(pattern, use) for pattern, use in zip(expected, uses)):
    sys.exit("read_beat_data of pav_axi reaches more than the r_data of the read clients")

# Every r_data read is a register load under r_valid or a FIFO push of r_valid
for path, text in sources.items():
    if path.parent.name == "if" or path.name == "pav_axi.sv":
        continue
    for number, line in enumerate(text):
        match = re.search(r"\b(\w+)\.r_data\b", line)
        if not match:
            continue
        port = re.escape(match.group(1))
        previous = text[number - 1]
        guarded = (re.match(r"^\s*\w+\s*<=\s*%s\.r_data\[[^\]]*\];" % port, line) and
                   re.match(r"^\s*if\s*\(%s\.r_valid\)\s*begin\s*$" % port, previous)) or \
                  (re.match(r"^\s*\.push_data\s*\(%s\.r_data\[[^\]]*\]\),?\s*$" % port, line) and
                   re.match(r"^\s*\.push\s*\(%s\.r_valid\),\s*$" % port, previous))
        if not guarded:
            sys.exit("%s:%d reads r_data outside r_valid" % (path.relative_to(rtl.parent), number + 1))
PY
then
  echo "FAIL prove-m04: read data has a reader outside beat_valid"
  exit 1
fi

sources=(
  "$root/rtl/pav_pkg.sv"
  "$root/rtl/lib/pav_fifo.sv"
  "$root/rtl/axi/pav_axi_arb.sv"
  "$root/rtl/axi/pav_axi_rd.sv"
  "$work/pav_axi_rd_mutant.sv"
  "$root/dv/formal/pav_axi_rd_miter.sv"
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
  echo -n "read_slang --top pav_axi_rd_miter"
  for source in "${sources[@]}"; do echo -n " $(basename "$source")"; done
  echo
  echo "prep -top pav_axi_rd_miter"
  echo
  echo "[files]"
  for source in "${sources[@]}"; do echo "$source"; done
} > "$work/m04.sby"

if (cd "$work" && sby -f m04.sby > sby.log 2>&1) && grep -q "DONE (PASS" "$work/sby.log"; then
  # A bounded mode such as bmc is only a search, so it never counts as a proof
  if [ "$mode" = prove ]; then
    echo "PASS prove-m04: M04 is equivalent ($mode, depth $depth)"
    exit 0
  fi
  echo "FAIL prove-m04: mode $mode found no difference to depth $depth, which is no proof"
  exit 1
fi
tail -20 "$work/sby.log"
echo "FAIL prove-m04: see $work/sby.log"
exit 1

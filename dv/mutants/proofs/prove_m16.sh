#!/usr/bin/env bash
# Prove mutant m16 equivalent to the unit it changes
set -euo pipefail
cd "$(dirname "$0")/../../.."

build=${BUILD_DIR:-build/mutants/proof_m16}
mkdir -p "$build"

# Build the mutant copy from the table row
echo "m16: applying the mutant to a copy of mh_pack_arb"
row=$(awk -F'\t' '$1 == "m16"' dv/mutants/table.tsv)
old=$(echo "$row" | cut -f7)
new=$(echo "$row" | cut -f8)
cp rtl/mh_pkg.sv rtl/mh_pack_arb.sv dv/mutants/proofs/miter_m16.sv dv/mutants/proofs/miter_m16.sby "$build/"
python3 - "$build" "$old" "$new" <<'PY'
import sys
build, old, new = sys.argv[1:4]
text = open(f"{build}/mh_pack_arb.sv").read()
if text.count(old.strip()) != 1:
    sys.exit("m16: the mutated line is not unique in mh_pack_arb.sv")
text = text.replace(old.strip(), new.strip()).replace("module mh_pack_arb", "module mh_pack_arb_m16", 1)
open(f"{build}/mh_pack_arb_m16.sv", "w").write(text)
PY

# Run the miter proof
echo "m16: proving the miter with abc pdr"
cd "$build" && sby -f miter_m16.sby

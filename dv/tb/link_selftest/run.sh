#!/usr/bin/env bash
# Link monitor self-test on bth_gmd alone
# Usage: dv/tb/link_selftest/run.sh [python] [test], from the repository root
set -euo pipefail

python=${1:-build/venv/bin/python}
test=${2:-top_soft_correct}
out=build/link_selftest

# Write the expected passes and their starting rows
mkdir -p "$out"
"$python" dv/model/gen_scenarios.py --test "$test" --out "$out" --records

# Build with the flags of the top-level testbench
echo "link-selftest: building the link monitor on bth_gmd"
verilator --binary --assert --timing -Wall --timescale 1ns/1ps --x-assign unique --x-initial unique -j 2 \
  lint/verilator.vlt --top-module tb_top --Mdir "$out/obj" \
  rtl/pkg/bth_pkg.sv rtl/pkg/bth_gf_tables_pkg.sv rtl/pkg/bth_gf_pkg.sv rtl/pkg/bth_gmd_pkg.sv -f rtl/common/common.f \
  -f rtl/gmd/bth_gmd.f dv/tb/tb_top.vlt dv/tb/tb_gmd_link_mon.sv dv/tb/link_selftest/tb_top.sv \
  > "$out/build.log" 2>&1 || { tail -n 40 "$out/build.log"; echo "link-selftest: build failed"; exit 1; }

# Run and take the verdict line
"$out/obj/Vtb_top" +SCENARIO="$out" +verilator+rand+reset+2 2>&1 | tee "$out/sim.log"
grep -q '^PASS link_selftest$' "$out/sim.log" && ! grep -q -E '%(Error|Fatal)' "$out/sim.log" || { echo "link-selftest: FAIL"; exit 1; }
echo "link-selftest: PASS"

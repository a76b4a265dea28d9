#!/usr/bin/env bash
# bth_regs unit test
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${root}/build/unit/regs"
seeds="${SEEDS:-1 2 3 4 5}"
cd "${root}"
mkdir -p "${build}"

# Compile the register header alone
echo "[run] header as C99"
gcc -std=c99 -Wall -Wextra -Werror -pedantic -fsyntax-only -x c sw/include/bth_regs.h
echo "[run] header as C++11"
g++ -std=c++11 -Wall -Wextra -Werror -pedantic -fsyntax-only -x c++ sw/include/bth_regs.h

# Lint the unit
echo "[run] verilator lint"
verilator --lint-only -Wall lint/verilator.vlt \
  rtl/pkg/bth_pkg.sv rtl/pkg/bth_gf_tables_pkg.sv rtl/pkg/bth_gf_pkg.sv rtl/common/bth_sync.sv \
  -f rtl/regs/bth_regs.f --top-module bth_regs
echo "[run] slang"
slang --quiet rtl/pkg/bth_pkg.sv rtl/pkg/bth_gf_tables_pkg.sv rtl/pkg/bth_gf_pkg.sv \
  rtl/common/bth_sync.sv -f rtl/regs/bth_regs.f --top bth_regs

# Build the testbench
echo "[run] verilator build in ${build}"
verilator --binary --assert --timing -Wall -j 4 --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -Mdir "${build}/obj" --top-module tb_regs \
  lint/verilator.vlt rtl/pkg/bth_pkg.sv rtl/pkg/bth_gf_tables_pkg.sv rtl/pkg/bth_gf_pkg.sv \
  rtl/common/bth_sync.sv -f rtl/regs/bth_regs.f -f dv/unit/regs/tb.f >"${build}/build.log" 2>&1 || {
  cat "${build}/build.log"
  echo "[run] FAIL: build"
  exit 1
}

# Run every seed from a random initial state
for seed in ${seeds}; do
  echo "[run] seed ${seed}"
  "${build}/obj/Vtb_regs" +SEED="${seed}" +verilator+rand+reset+2 +verilator+seed+"${seed}"
done
echo "[run] PASS"

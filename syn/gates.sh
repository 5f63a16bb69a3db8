#!/usr/bin/env bash
# usage: syn/gates.sh <netlist of the small build> <work folder>
set -euo pipefail

netlist=$1
out=$2
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
[[ -f $netlist ]] || { echo "gates: no netlist $netlist, run make synth-small first" >&2; exit 1; }
ls "$cells"/*RVT*.v "$cells/empty.v" > /dev/null
mkdir -p "$out"
out=$(cd "$out" && pwd)

# the netlist top is renamed so that a wrapper with the parameters of clm_pmc can take its place
sed 's/^module clm_pmc(/module clm_pmc_netlist(/' "$netlist" > "$out/clm_pmc_netlist.v"
grep -q '^module clm_pmc_netlist(' "$out/clm_pmc_netlist.v" ||
  { echo "gates: no module clm_pmc in $netlist" >&2; exit 1; }
models=("$out/clm_pmc_netlist.v" syn/clm_macro_models.sv "$cells"/*RVT*.v "$cells/empty.v")

# reset from unknown state in icarus, which keeps x where verilator would pick a value
start=$SECONDS
iverilog -g2012 -o "$out/reset.vvp" -s clm_gates_reset_tb rtl/clm_pkg.sv syn/clm_gates_reset_tb.sv \
  "${models[@]}" > "$out/reset_build.log" 2>&1 ||
  { tail -n 20 "$out/reset_build.log" >&2; echo "gates reset: build failed" >&2; exit 1; }
vvp -n "$out/reset.vvp" > "$out/reset.log" 2>&1 || true
if grep -qx 'PASS clm_gates_reset_tb' "$out/reset.log"; then
  reset=PASS
else
  reset=FAIL
  grep -m 20 -e 'after reset' -e '^  ' -e FAIL "$out/reset.log" >&2 || tail -n 20 "$out/reset.log" >&2
fi
echo "gates reset: $reset ($((SECONDS - start)) s), log $out/reset.log"

# The top-level smoke test on the netlist. The testbench is class based, so it needs Verilator,
# which takes about 7 GB to read the netlist and runs with one thread to stay there.
start=$SECONDS
grep -v '^-f' dv/tb/clm_tb.f > "$out/tb.f"
rc=0
timeout -k 10 3600 verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
  --x-assign unique --x-initial unique --build-jobs 2 --verilate-jobs 1 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" --top-module clm_tb_top \
  rtl/clm_pkg.sv rtl/clm_mgmt_pkg.sv syn/clm_pmc_gates.sv "${models[@]}" -f "$out/tb.f" \
  $PARAMS_small --Mdir "$out/smoke" -o sim > "$out/smoke_build.log" 2>&1 || rc=$?
smoke=FAIL
if [[ $rc -eq 0 ]]; then
  timeout -k 10 3600 "$out/smoke/sim" +test=smoke +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
    > "$out/smoke.log" 2>&1 || true
  grep -qx 'PASS smoke' "$out/smoke.log" && ! grep -q '%Error' "$out/smoke.log" && smoke=PASS
  [[ $smoke == PASS ]] || tail -n 20 "$out/smoke.log" >&2
else
  tail -n 20 "$out/smoke_build.log" >&2
fi
echo "gates smoke: $smoke ($((SECONDS - start)) s), log $out/smoke.log"

[[ $reset == PASS && $smoke == PASS ]]

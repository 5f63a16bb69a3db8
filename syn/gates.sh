#!/usr/bin/env bash
# usage: syn/gates.sh <netlist of the small build> <work folder>
set -euo pipefail

netlist=$1
out=$2
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
[[ -f $netlist ]] || { echo "gates: no netlist $netlist, run make synth-small first" >&2; exit 1; }
for tool in iverilog vvp verilator yosys yosys-abc python3; do
  command -v $tool > /dev/null || { echo "gates: $tool not found" >&2; exit 1; }
done
ls "$cells"/*RVT*.v "$cells/empty.v" > /dev/null
cell_libs=("$libs"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_nldm_2*.lib.gz "$libs"/asap7sc7p5t_SEQ_RVT_TT_nldm_2*.lib)
macro_libs=("$libs"/fakeram7_*.lib "$libs"/fakeregfile_*.lib)
ls "${cell_libs[@]}" "${macro_libs[@]}" > /dev/null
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

# the smoke test runs on the netlist with every cell instance replaced by the cell's function, checked
# here against the platform's cell models in every input combination
start=$SECONDS
cell_check=FAIL
rm -f "$out/cell_models.log" "$out/cell_check.log" "$out/smoke_build.mem" "$out/smoke.log"
python3 syn/cell_models.py --netlist "$out/clm_pmc_netlist.v" --models "$out/cell_models.v" \
  --check "$out/cell_check.sv" --expanded "$out/clm_pmc_expanded.v" "$cells"/*RVT*.v \
  > "$out/cell_models.log" 2>&1 || true
if grep -q '^cell_models: .* instances replaced$' "$out/cell_models.log"; then
  sed 's/^module \([A-Za-z0-9_]*\) (/module \1_model (/' "$out/cell_models.v" > "$out/cell_models_renamed.v"
  iverilog -g2012 -o "$out/cell_check.vvp" -s clm_cell_models_check "$out/cell_check.sv" \
    "$out/cell_models_renamed.v" "$cells"/*RVT*.v > "$out/cell_check_build.log" 2>&1 &&
    vvp -n "$out/cell_check.vvp" > "$out/cell_check.log" 2>&1 || true
  grep -q '^PASS clm_cell_models_check' "$out/cell_check.log" 2>/dev/null && cell_check=PASS
fi
[[ $cell_check == PASS ]] ||
  tail -n 20 "$out/cell_models.log" "$out/cell_check_build.log" "$out/cell_check.log" >&2 2>/dev/null || true
echo "gates cells: $cell_check ($(cat "$out/cell_models.log" | tail -n 1), $((SECONDS - start)) s)," \
  "log $out/cell_check.log"

# The expanded copy is proved equivalent to the netlist by dsec in ABC, one module at a time. The
# netlist's cells take their functions from the platform's liberty files, and the macros and the
# instances of other modules are cut out as ports of both sides. Every flop starts at 0, because dsec
# compares the two from one initial state. One module per Yosys run keeps each run under 1 GB.
prove_module() {
  local index=$1 side
  for side in netlist expanded; do
    {
      [[ $side == expanded ]] || echo "read_liberty -ignore_miss_func ${cell_libs[*]}"
      echo "read_liberty -lib ${macro_libs[*]}"
      echo "read_verilog -lib $out/equiv/${side}_ports.v"
      echo "read_verilog -overwrite $out/equiv/${side}_$index.v"
      echo "hierarchy -check -top $(sed -n "${index}p" "$out/equiv/modules.txt")"
      echo "expose -evert t:clm_* t:fakeram7_* t:fakeregfile_*"
      echo "flatten -noscopeinfo"
      echo "proc"
      echo "techmap"
      echo "setundef -undriven -init -zero"
      echo "aigmap"
      echo "opt_clean"
      echo "write_aiger -map $out/equiv/${side}_$index.map $out/equiv/${side}_$index.aig"
    } > "$out/equiv/${side}_$index.ys"
    yosys -q -l "$out/equiv/${side}_$index.log" -s "$out/equiv/${side}_$index.ys" > /dev/null 2>&1 || return 1
  done
  cmp -s <(grep -e '^input' -e '^output' "$out/equiv/netlist_$index.map") \
    <(grep -e '^input' -e '^output' "$out/equiv/expanded_$index.map") || return 1
  # dsec needs flops, so a module without any is compared by cec
  local command=dsec
  [[ $(head -n 1 "$out/equiv/netlist_$index.aig" | cut -d' ' -f4) == 0 ]] && command=cec
  timeout -k 10 1800 yosys-abc -c "$command $out/equiv/netlist_$index.aig $out/equiv/expanded_$index.aig" \
    > "$out/equiv/abc_$index.log" 2>&1
  grep -q '^Networks are equivalent' "$out/equiv/abc_$index.log"
}

start=$SECONDS
equiv=FAIL
proved=0
rm -rf "$out/equiv"
mkdir -p "$out/equiv"
if [[ $cell_check == PASS ]]; then
  for side in netlist expanded; do
    awk -v prefix="$out/equiv/$side" '
      /^module / { index_module++; file = prefix "_" index_module ".v"; header = 1 }
      file { print > file }
      header || /^  (input|output) / || /^endmodule/ { print > (prefix "_ports.v") }
      header && /\);$/ { header = 0 }
      /^endmodule/ { close(file); file = "" }' "$out/clm_pmc_$side.v"
    grep -o '^module [^ (]*' "$out/clm_pmc_$side.v" | cut -d' ' -f2 > "$out/equiv/${side}_modules.txt"
  done
  cmp -s "$out/equiv/netlist_modules.txt" "$out/equiv/expanded_modules.txt" &&
    cp "$out/equiv/netlist_modules.txt" "$out/equiv/modules.txt"
  modules=$(wc -l < "$out/equiv/netlist_modules.txt")
  export out
  export -f prove_module
  export cell_libs_list="${cell_libs[*]}" macro_libs_list="${macro_libs[*]}"
  if [[ -f $out/equiv/modules.txt ]]; then
    seq 1 "$modules" | xargs -P 4 -I {} bash -c \
      'cell_libs=($cell_libs_list); macro_libs=($macro_libs_list); prove_module {} && echo {} ||
       echo "gates equivalence: module {} not proved, logs $out/equiv/*_{}.log" >&2' > "$out/equiv/proved.txt"
    proved=$(wc -l < "$out/equiv/proved.txt")
    [[ $modules -gt 0 && $proved -eq $modules ]] && equiv=PASS
  else
    echo "gates equivalence: the module lists differ" >&2
  fi
fi
echo "gates equivalence: $equiv ($proved of ${modules:-0} modules, $((SECONDS - start)) s), logs $out/equiv"

# The testbench is class based, so it needs Verilator. Verilator runs alone and exits before the C++
# is compiled, because its 5 GB would otherwise stay resident beside the compiler jobs. The 320 MB
# of C++ is compiled at -O0 in 32 groups, which keeps each compiler job under 1 GB.
start=$SECONDS
grep -v '^-f' dv/tb/clm_tb.f > "$out/tb.f"
rc=1
smoke=FAIL
: > "$out/smoke_build.log"
if [[ $equiv == PASS ]]; then
  rc=0
  rm -rf "$out/smoke"
  /usr/bin/time -f 'verilator %M KB' -o "$out/smoke_build.mem" \
    timeout -k 10 3600 verilator --cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --verilate-jobs 2 --output-split 20000 \
    --output-split-cfuncs 2000 --output-groups 32 --top-module clm_tb_top \
    rtl/clm_pkg.sv rtl/clm_mgmt_pkg.sv syn/clm_pmc_gates.sv "$out/clm_pmc_expanded.v" \
    syn/clm_macro_models.sv -f "$out/tb.f" $PARAMS_small --Mdir "$out/smoke" -o sim \
    >> "$out/smoke_build.log" 2>&1 || rc=$?
  verilate_time=$((SECONDS - start))
  [[ $rc -ne 0 ]] ||
    /usr/bin/time -a -f 'compiler %M KB' -o "$out/smoke_build.mem" \
      timeout -k 10 3600 make -C "$out/smoke" -f Vclm_tb_top.mk -j 4 \
      OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >> "$out/smoke_build.log" 2>&1 || rc=$?
fi
build_time=$((SECONDS - start))
compile_time=$((build_time - ${verilate_time:-0}))
if [[ $rc -eq 0 ]]; then
  timeout -k 10 3600 "$out/smoke/sim" +test=smoke +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
    > "$out/smoke.log" 2>&1 || true
  grep -qx 'PASS smoke' "$out/smoke.log" && ! grep -q '%Error' "$out/smoke.log" && smoke=PASS
  [[ $smoke == PASS ]] || tail -n 20 "$out/smoke.log" >&2
elif [[ $equiv == PASS ]]; then
  tail -n 20 "$out/smoke_build.log" >&2
fi
echo "gates smoke: $smoke (verilator ${verilate_time:-0} s, compile $compile_time s," \
  "run $((SECONDS - start - build_time)) s, peak $(grep -h ' KB$' "$out/smoke_build.mem" 2>/dev/null | paste -sd ' '))," \
  "log $out/smoke.log"

[[ $reset == PASS && $cell_check == PASS && $equiv == PASS && $smoke == PASS ]]

#!/usr/bin/env bash
# Netlist checks of ak_pdc or ak_csr
set -u -o pipefail
top=$1 netlist=$2
build=$(realpath -m "${BUILD:-build}")/netlist/$top
cells=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
cell_files=("$cells"/asap7sc7p5t_{SIMPLE,INVBUF,AO,OA}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v)
macro_files=(dv/models/fakeram7_2048x39.v dv/models/fakeram7_256x256.v dv/models/fakeregfile_64x64.v)
mkdir -p "$build"
passed=0 failed=0
names=()

record() {
  local name=$1 outcome=$2 detail=$3
  echo "[netlist] $name: $outcome$detail"
  names+=("$name $outcome")
  if [ "$outcome" = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
}

# Report the netlist and its tools, failing every check when one is missing
checks=(netlist_xreset netlist_tmr)
[ "$top" = ak_pdc ] && checks=(netlist_e2e "${checks[@]}")
selected=" ${NETLIST_CHECKS:-${checks[*]}} "
missing=""
[ -s "$netlist" ] || missing="netlist $netlist not found"
for tool in iverilog vvp verilator python3; do
  command -v $tool >/dev/null 2>&1 || missing="${missing:+$missing, }$tool not installed"
done
for file in "${cell_files[@]}"; do
  [ -f "$file" ] || missing="${missing:+$missing, }cell model $file not found"
done
if [ -n "$missing" ]; then
  for check in "${checks[@]}"; do record "$check" FAIL " ($missing)"; done
  echo "netlist: $passed passed, $failed failed"
  exit 1
fi
netlist=$(realpath "$netlist")
echo "[netlist] $top: $netlist ($(grep -c '_ASAP7_75t_R ' "$netlist") cells, written $(date -r "$netlist" '+%F %T'))"

# Find the flip-flops to upset by instance name
echo "[netlist] finding the TMR copy flip-flops"
if ! python3 dv/netlist/ak_netlist_upset.py "$netlist" "$top" "$build/ak_netlist_upset.svh" \
    >"$build/upset.log" 2>&1; then
  cat "$build/upset.log"
  upset_ok=0
else
  sed 's/^/[netlist] /' "$build/upset.log"
  upset_ok=1
fi

# Run one Icarus test of tb_ak_netlist, leaving its outcome in a file
icarus_check() {
  local name=$1 test=$2 cycles=$3
  local dir=$build/$name
  mkdir -p "$dir"
  rm -f "$dir/outcome"
  if [ ! -x "$build/icarus.vvp" ]; then
    echo "FAIL (Icarus build failed, see $build/icarus.log)" >"$dir/outcome"
    return
  fi
  echo "[netlist] $name: vvp +test=$test +cycles=$cycles, log $dir/run.log"
  local start=$(date +%s)
  vvp -n "$build/icarus.vvp" +test=$test +cycles=$cycles >"$dir/run.log" 2>&1
  local rc=$? took=$(($(date +%s) - start))
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -q '^TEST FAILED' "$dir/run.log"; then
    echo "PASS in $took s" >"$dir/outcome"
  else
    echo "FAIL in $took s (exit $rc, see $dir/run.log)" >"$dir/outcome"
  fi
}

# Report an Icarus check from its log and outcome
icarus_report() {
  local name=$1 dir=$build/$1
  [ -f "$dir/run.log" ] && grep '^\[netlist\]' "$dir/run.log" | sed "s/^\[netlist\]/[netlist] $name:/"
  read -r outcome detail <"$dir/outcome"
  [ "$outcome" = PASS ] || { [ -f "$dir/run.log" ] && tail -n 3 "$dir/run.log" | sed "s/^/[netlist] $name: /"; }
  record "$name" "$outcome" " $detail"
}

# Build the Verilator model of ak_pdc in the background while Icarus runs
obj=$build/verilator
if [[ $selected == *" netlist_e2e "* ]]; then
  echo "[netlist] netlist_e2e: Verilator build in the background, log $obj.log"
  rm -rf "$obj" "$obj.done"
  (
    # Cap the build's memory where asked, so that it fails instead of starving a shared machine
    [ -n "${NETLIST_MEMORY_KB:-}" ] && ulimit -v "$NETLIST_MEMORY_KB"
    start=$(date +%s)
    verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
      --x-assign unique --x-initial unique -Irtl/include +incdir+dv/e2e -j 2 --Mdir "$obj" \
      --top-module tb_ak_pdc -o Vtb_ak_pdc dv/tb/ak_tb_pkg.sv dv/tb/ak_tb_link.sv dv/tb/ak_tb_timing.sv \
      dv/tb/ak_tb_sink.sv dv/tb/ak_tb_apb.sv dv/tb/ak_tb_logger.sv dv/netlist/ak_netlist_stall.sv \
      dv/e2e/tb_ak_pdc.sv "$netlist" "${cell_files[@]}" "${macro_files[@]}" >"$obj.log" 2>&1
    echo "$? $(($(date +%s) - start))" >"$obj.done"
  ) &
  verilator_pid=$!
fi

# Build the Icarus model of the netlist
defines=()
[ "$top" = ak_csr ] && defines=(-DAK_NETLIST_CSR)
if [ $upset_ok -eq 1 ]; then
  echo "[netlist] Icarus build, log $build/icarus.log"
  start=$(date +%s)
  rm -f "$build/icarus.vvp"
  if iverilog -g2012 "${defines[@]}" -Irtl/include -I"$build" -s tb_ak_netlist -o "$build/icarus.vvp" \
      dv/netlist/tb_ak_netlist.sv "$netlist" "${cell_files[@]}" "${macro_files[@]}" >"$build/icarus.log" 2>&1; then
    echo "[netlist] Icarus build done in $(($(date +%s) - start)) s"
  else
    grep -v 'sorry: ifnone' "$build/icarus.log" | head -20
    rm -f "$build/icarus.vvp"
  fi
else
  rm -f "$build/icarus.vvp"
fi

# Reset from unknown state and the TMR upsets, side by side unless Verilator is building
if [ "$top" = ak_pdc ]; then xreset_cycles=${NETLIST_CYCLES:-300}; else xreset_cycles=400; fi
icarus_pids=()
for check in netlist_xreset netlist_tmr; do
  [[ $selected == *" $check "* ]] || continue
  if [ $check = netlist_tmr ] && [ $upset_ok -ne 1 ]; then
    mkdir -p "$build/$check"
    echo "FAIL (TMR copy flip-flops not found, see $build/upset.log)" >"$build/$check/outcome"
    continue
  fi
  if [ $check = netlist_xreset ]; then icarus_check $check xreset "$xreset_cycles" &
  else icarus_check $check tmr 200 &
  fi
  icarus_pids+=($!)
  [[ $selected == *" netlist_e2e "* ]] && wait $!
done
[ ${#icarus_pids[@]} -gt 0 ] && wait "${icarus_pids[@]}"
for check in netlist_xreset netlist_tmr; do
  if [[ $selected == *" $check "* ]]; then icarus_report $check; else record $check FAIL " (not run, NETLIST_CHECKS)"; fi
done

# Reference-model run of ak_pdc on the Verilator model
if [ "$top" = ak_pdc ] && [[ $selected != *" netlist_e2e "* ]]; then
  record netlist_e2e FAIL " (not run, NETLIST_CHECKS)"
elif [ "$top" = ak_pdc ]; then
  wait "$verilator_pid"
  read -r status took <"$obj.done"
  dir=$build/netlist_e2e
  mkdir -p "$dir"
  if [ "$status" -eq 0 ] && [ -x "$obj/Vtb_ak_pdc" ]; then
    echo "[netlist] netlist_e2e: Verilator build done in $took s"
    echo "[netlist] netlist_e2e: e2e_one_link, 300 crossings, L 100, log $dir/run.log"
    start=$(date +%s)
    "$obj/Vtb_ak_pdc" +verilator+rand+reset+2 +verilator+seed+1 +test=e2e_one_link +dir="$dir" +seed=11 \
      +crossings=300 +latency=100 +no_translator >"$dir/run.log" 2>&1
    rc=$? took=$(($(date +%s) - start))
    grep -E '^\[(tb|model|check)\]' "$dir/run.log" | grep -vE 'error log|link [0-9]+:' | tail -n 14 \
      | sed 's/^/[netlist] netlist_e2e: /'
    if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && ! grep -qE '^(TEST FAILED|%Error|%Fatal)' "$dir/run.log"; then
      record netlist_e2e PASS " in $took s"
    else
      tail -n 5 "$dir/run.log" | sed 's/^/[netlist] netlist_e2e: /'
      record netlist_e2e FAIL " in $took s (exit $rc, see $dir/run.log)"
    fi
  else
    grep -E '%Error' "$obj.log" | head -10
    record netlist_e2e FAIL " (Verilator build failed after $took s, see $obj.log)"
  fi
fi

echo "netlist: $passed passed, $failed failed"
[ $failed -eq 0 ]

#!/usr/bin/env bash
# Netlist checks of ak_pdc or ak_csr
# The reset and upset checks run in Icarus, because only a four-state simulator shows an output left unknown.
# The reference-model replay runs in Verilator, because Icarus takes about three seconds a cycle on the block.
set -u -o pipefail
top=$1 netlist=$2
build=$(realpath -m "${BUILD:-build}")/netlist/$top
platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
cells=$platform/verilog/stdcell libs=$platform/lib/NLDM
cell_files=("$cells"/asap7sc7p5t_{SIMPLE,INVBUF,AO,OA}_RVT_TT_201020.v "$cells"/asap7sc7p5t_SEQ_RVT_TT_220101.v)
cell_libs=("$libs"/asap7sc7p5t_{SIMPLE,AO,OA}_RVT_TT_nldm_211120.lib.gz "$libs"/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
           "$libs"/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib)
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
[ "$top" = ak_pdc ] && checks=(netlist_model "${checks[@]}")
selected=" ${NETLIST_CHECKS:-${checks[*]}} "
missing=""
[ -s "$netlist" ] || missing="netlist $netlist not found"

# Require the netlist to be synthesized from this tree at full size
stamp=$(syn/stamp.sh "$top") || missing="${missing:+$missing, }no stamp of the tree"
netlist_stamp=$(cat "$(dirname "$netlist")/ak_stamp" 2>/dev/null)
if [ -z "$netlist_stamp" ]; then
  missing="${missing:+$missing, }no stamp beside the netlist"
elif [ "$netlist_stamp" != "$stamp" ]; then
  missing="${missing:+$missing, }netlist stamp $netlist_stamp is not the tree's $stamp"
fi
tools=(iverilog vvp python3)
model_files=()
if [[ " ${checks[*]} " == *" netlist_model "* && $selected == *" netlist_model "* ]]; then
  tools+=(yosys verilator /usr/bin/time)
  model_files=("${cell_libs[@]}")
fi
for tool in "${tools[@]}"; do
  command -v $tool >/dev/null 2>&1 || missing="${missing:+$missing, }$tool not installed"
done
for file in "${cell_files[@]}" "${macro_files[@]}" "${model_files[@]}"; do
  [ -f "$file" ] || missing="${missing:+$missing, }model $file not found"
done
if [ -n "$missing" ]; then
  for check in "${checks[@]}"; do record "$check" FAIL " ($missing)"; done
  echo "netlist: $passed passed, $failed failed"
  exit 1
fi
netlist=$(realpath "$netlist")
echo "[netlist] $top: $netlist ($(grep -c '_ASAP7_75t_R ' "$netlist") cells, written $(date -r "$netlist" '+%F %T'), stamp $stamp)"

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

# Build the Icarus model of the netlist when an Icarus check is selected
defines=()
[ "$top" = ak_csr ] && defines=(-DAK_NETLIST_CSR)
if [ $upset_ok -eq 1 ] && [[ $selected == *" netlist_xreset "* || $selected == *" netlist_tmr "* ]]; then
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

# Build the Verilator model of the netlist, or reuse one built from the same files and options. The cells are
# replaced by the gates of their liberty functions first, because Verilator did not finish the block with the
# cell models. Each step runs alone, so the memory of one is free before the next starts.
verilator_args=(--cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique
                --output-split 20000 --output-split-cfuncs 2000 -DAK_NETLIST_GATES --top-module tb_ak_netlist)
verilator_make=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
usage_of() {
  [ -s "$1" ] && awk '{ printf ", CPU %d s, peak %d MB", $2 + $3, $1 / 1024 }' "$1"
}
verilator_build() {
  local obj=$build/verilator gates=$build/gates/ak_pdc_gates.v key start step
  key=$({ verilator --version; yosys -V; printf '%s\n' "${verilator_args[@]}" "${verilator_make[@]}"
          sha256sum dv/netlist/tb_ak_netlist.sv dv/netlist/ak_netlist_gates.tcl rtl/include/*.vh "$netlist" \
            "${cell_libs[@]}" "${macro_files[@]}" | cut -d' ' -f1; } | sha256sum | cut -c1-16)
  if [ -x "$obj/Vtb_ak_netlist" ] && [ "$(cat "$obj/key" 2>/dev/null)" = "$key" ]; then
    echo "[netlist] Verilator model $key reused from $obj"
    return 0
  fi
  rm -rf "$obj" "$build/gates" "$build"/{gates,verilator,compile}.{log,usage}
  mkdir -p "$obj" "$build/gates"
  local measure=(/usr/bin/time -f '%M %U %S')

  # Map the cells to gates
  echo "[netlist] gate-level netlist $gates, log $build/gates.log"
  start=$(date +%s)
  if ! AK_NETLIST=$netlist AK_GATES=$gates AK_TOP=ak_pdc AK_CELL_LIBS="${cell_libs[*]}" \
      AK_MACRO_MODELS="${macro_files[*]}" "${measure[@]}" -o "$build/gates.usage" \
      yosys -q -l "$build/gates.log" -c dv/netlist/ak_netlist_gates.tcl >/dev/null 2>&1; then
    grep -E 'ERROR|Assertion' "$build/gates.log" | head -20 | sed 's/^/[netlist] /'
    echo "[netlist] gate mapping failed after $(($(date +%s) - start)) s"
    return 1
  fi
  echo "[netlist] gates written in $(($(date +%s) - start)) s$(usage_of "$build/gates.usage"):" \
       "$(awk '/design hierarchy/ { total = 1 } total && $2 ~ /^\$_/ { gates += $1 }
               total && $2 ~ /^\$_(DFF|SDFF|DLATCH)/ { flops += $1 }
               END { printf "%d gates, %d flip-flops", gates, flops }' "$gates.stat")"

  # Verilate
  echo "[netlist] Verilator build $key, log $build/verilator.log"
  start=$(date +%s)
  if ! "${measure[@]}" -o "$build/verilator.usage" verilator "${verilator_args[@]}" -Irtl/include --Mdir "$obj" \
      dv/netlist/tb_ak_netlist.sv "$gates" "${macro_files[@]}" >"$build/verilator.log" 2>&1; then
    grep -E '^%Error' "$build/verilator.log" | head -20 | sed 's/^/[netlist] /'
    echo "[netlist] Verilator failed after $(($(date +%s) - start)) s"
    return 1
  fi
  step=$(date +%s)
  echo "[netlist] verilated in $((step - start)) s$(usage_of "$build/verilator.usage")"

  # Compile the C++ at -O0, since the run is short and -O1 takes several times as long on this much code
  if ! "${measure[@]}" -o "$build/compile.usage" make -C "$obj" -f Vtb_ak_netlist.mk -j "${JOBS:-2}" \
      "${verilator_make[@]}" >>"$build/verilator.log" 2>&1 || [ ! -x "$obj/Vtb_ak_netlist" ]; then
    grep -E 'error|Error' "$build/verilator.log" | head -20 | sed 's/^/[netlist] /'
    echo "[netlist] C++ build failed after $(($(date +%s) - step)) s"
    return 1
  fi
  echo "[netlist] C++ built in $(($(date +%s) - step)) s with ${JOBS:-2} jobs$(usage_of "$build/compile.usage")"
  echo "$key" >"$obj/key"
}

# Replay the vectors, then run the reference model on what was driven and compare the streams
model_check() {
  local dir=$build/netlist_model
  mkdir -p "$dir"
  rm -f "$dir/outcome" "$dir"/{stim,streams,intent}.log "$dir/expected.json"
  if [ "$verilator_ok" != 1 ]; then
    echo "FAIL (Verilator build failed, see $build/verilator.log)" >"$dir/outcome"
    return
  fi
  if ! python3 dv/netlist/ak_netlist_stim.py "$dir/vectors.hex" --crossings "$model_crossings" >"$dir/stim.out" 2>&1; then
    echo "FAIL (vectors not written, see $dir/stim.out)" >"$dir/outcome"
    return
  fi
  local cycles=$(wc -l <"$dir/vectors.hex")
  echo "[netlist] netlist_model: Verilator +test=model, $model_crossings crossings in $cycles cycles, log $dir/run.log"
  local start=$(date +%s)
  /usr/bin/time -f '%M %U %S' -o "$dir/run.usage" "$build/verilator/Vtb_ak_netlist" +test=model \
    +vectors="$dir/vectors.hex" +vector_cycles="$cycles" +dir="$dir" +verilator+rand+reset+2 +verilator+seed+1 \
    >"$dir/run.log" 2>&1
  local rc=$? took="$(($(date +%s) - start)) s$(usage_of "$dir/run.usage")"
  touch "$dir/intent.log"
  python3 dv/refmodel/ak_model.py "$dir/stim.log" -o "$dir/expected.json" >"$dir/model.log" 2>&1
  local model_rc=$?
  python3 dv/e2e/ak_e2e_check.py "$dir" --latency-bound >"$dir/check.log" 2>&1
  local check_rc=$?
  if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$dir/run.log" && [ $model_rc -eq 0 ] && [ $check_rc -eq 0 ] \
      && grep -q 'comparison: 0 mismatches' "$dir/check.log"; then
    echo "PASS in $took" >"$dir/outcome"
  else
    echo "FAIL in $took (simulation exit $rc, model exit $model_rc, comparison exit $check_rc, see $dir)" >"$dir/outcome"
  fi
}

# Report the model check from its logs
model_report() {
  local dir=$build/netlist_model
  [ -f "$dir/stim.out" ] && sed 's/^/[netlist] netlist_model: /' "$dir/stim.out" | sed 's/: \[netlist\]/:/'
  [ -f "$dir/run.log" ] && grep -E '^\[netlist\] (model: ([0-9]+ falling|two-state)|check failed)' "$dir/run.log" \
    | sed 's/^\[netlist\]/[netlist] netlist_model:/'
  [ -f "$dir/model.log" ] && grep -E '^\[model\] (writer|trigger|events|[0-9]+ crossings expected)' "$dir/model.log" \
    | sed 's/^/[netlist] netlist_model: /'
  [ -f "$dir/check.log" ] && grep -E '^\[(compare|check)\] (readout|comparison|end-marker|events|FAIL)|^TEST FAILED' \
    "$dir/check.log" | head -n 12 | sed 's/^/[netlist] netlist_model: /'
  read -r outcome detail <"$dir/outcome"
  record netlist_model "$outcome" " $detail"
}

# Build the Verilator model alone, since it takes several times the memory of any simulation
if [ "$top" = ak_pdc ]; then xreset_cycles=${NETLIST_CYCLES:-300}; else xreset_cycles=400; fi
model_crossings=${NETLIST_CROSSINGS:-300}
model_selected=0
[ "$top" = ak_pdc ] && [[ $selected == *" netlist_model "* ]] && model_selected=1
verilator_ok=0
if [ $model_selected -eq 1 ]; then
  mkdir -p "$build/netlist_model"
  echo "[netlist] netlist_model: Verilator build, log $build/netlist_model/build.log"
  verilator_build 2>&1 | sed -u 's/^\[netlist\]/[netlist] netlist_model:/' | tee "$build/netlist_model/build.log"
  [ "${PIPESTATUS[0]}" -eq 0 ] && verilator_ok=1
fi

# Run the simulations two at a time
running=0
launch() {
  "$@" &
  running=$((running + 1))
  if [ $running -ge 2 ]; then
    wait -n
    running=$((running - 1))
  fi
}
[ $model_selected -eq 1 ] && launch model_check
for check in netlist_xreset netlist_tmr; do
  [[ $selected == *" $check "* ]] || continue
  if [ $check = netlist_tmr ] && [ $upset_ok -ne 1 ]; then
    mkdir -p "$build/$check"
    echo "FAIL (TMR copy flip-flops not found, see $build/upset.log)" >"$build/$check/outcome"
    continue
  fi
  if [ $check = netlist_xreset ]; then launch icarus_check $check xreset "$xreset_cycles"
  else launch icarus_check $check tmr 200
  fi
done
wait
for check in netlist_xreset netlist_tmr; do
  if [[ $selected == *" $check "* ]]; then icarus_report $check; else record $check FAIL " (not run, NETLIST_CHECKS)"; fi
done
if [ "$top" = ak_pdc ]; then
  if [ $model_selected -eq 1 ]; then model_report; else record netlist_model FAIL " (not run, NETLIST_CHECKS)"; fi
fi

echo "[netlist] done in $SECONDS s"
echo "netlist: $passed passed, $failed failed"
[ $failed -eq 0 ]

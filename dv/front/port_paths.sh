#!/usr/bin/env bash
# List combinational paths from input to output ports of the front-end units, and fail on any that
# passes through the mask lookup port
set -u
build=${BUILD:-build}/paths
mkdir -p "$build"
mask_ports='^ak_mask_(req|addr|gnt|rvalid|rdata|corr|unc|flush)$'
status=0

for unit in ak_prs ak_clu ak_link ak_mon; do
  log=$build/$unit.log
  outputs=$build/$unit.outputs
  cones=$build/$unit.cones
  rm -f "$outputs" "$cones"

  # List the output ports
  if ! yosys -q -l "$log" -p "
      read_slang -Irtl/include -f rtl/$unit.f --top $unit
      hierarchy -top $unit
      tee -q -o $outputs select -list o:*
    " >/dev/null 2>&1; then
    echo "[paths] $unit: FAIL, elaboration failed (see $log)"
    status=1
    continue
  fi

  # Trace the combinational cone of each output back to the input ports
  script="read_slang -Irtl/include -f rtl/$unit.f --top $unit; hierarchy -top $unit; proc; flatten; opt_clean;"
  while read -r port; do
    name=${port#*/}
    script="$script tee -q -a $cones log @ $name; tee -q -a $cones select -list o:$name %cie* i:* %i;"
  done <"$outputs"
  if ! yosys -q -l "$log" -p "$script" >/dev/null 2>&1 || [ ! -s "$cones" ]; then
    echo "[paths] $unit: FAIL, cone trace failed (see $log)"
    status=1
    continue
  fi

  # Report each path, failing those of the mask port
  paths=0
  while read -r line; do
    if [[ $line == @* ]]; then
      out=${line#@ }
      continue
    fi
    in=${line#*/}
    paths=$((paths + 1))
    if [[ $in =~ $mask_ports || $out =~ $mask_ports ]]; then
      echo "[paths] $unit: FAIL, $in to $out passes through the unit"
      status=1
    else
      echo "[paths] $unit: $in to $out"
    fi
  done < <(grep -v '^$' "$cones")
  echo "[paths] $unit: $paths input-to-output paths"
done

[ $status -eq 0 ] && echo "[paths] no path through the mask port"
exit $status

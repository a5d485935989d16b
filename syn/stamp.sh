#!/usr/bin/env bash
# Stamp of a unit's sources, settings and flow scripts
set -euo pipefail
cd "$(dirname "$0")/.."
top=${1:?usage: stamp.sh UNIT [SETTING...]}
shift

# Gather the file lists, sources and headers of the unit
lists="rtl/$top.f $(sed -n 's|^-f ||p' "rtl/$top.f")"
sources=$(grep -h '\.v$' $lists)
headers=$(sed -n 's|^+incdir+||p' $lists | sort -u | xargs -r -I{} find {} -maxdepth 1 -name '*.vh' | sort)

# Hash them with the flow files and the settings
{
  sha256sum $lists $sources $headers syn/config.mk syn/constraints.sdc syn/stamp.sh syn/synth.sh \
    syn/pnr.sh syn/cts_latency.tcl
  printf '%s\n' "$@"
} | sha256sum | cut -c1-16

#!/usr/bin/env bash
# Build one Verilator model, shared by every test with its top and file list
set -u
key=$1 top=$2 files=$3
build=${BUILD:-build}
coverage=${COVERAGE:-1}
obj=$build/objs/$key
mkdir -p "$build/objs"

# Share compiled objects between models through ccache where it is installed
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$build")/ccache}
fi
(
  flock 9
  # Rebuild when any source is newer than the start of the model's build, so an edited tree never runs a
  # stale build, not even one whose build was running when the edit was made
  stamp=$obj.started
  if [ -x "$obj/V$top" ] && { [ ! -e "$stamp" ] || [ -n "$(find rtl dv -newer "$stamp" -type f \( -name '*.v' \
       -o -name '*.sv' -o -name '*.vh' -o -name '*.svh' -o -name '*.f' -o -name '*.cpp' -o -name '*.vlt' \) \
       -print -quit)" ]; }; then
    echo "[build] $top ($key): sources changed, rebuilding"
    rm -rf "$obj"
  fi
  # Count lines and branches of rtl/ only, add the cover points, and write the coverage file
  # of a run that stops at a failed check too
  cover_args= cover_files=
  if [ "$coverage" = 1 ]; then
    cover_args="--coverage-line --coverage-user -CFLAGS -DVL_USER_FATAL dv/coverage/ak_coverage.vlt"
    cover_files="$(ls dv/sva/ak_cover_*.sv 2>/dev/null | tr '\n' ' ') dv/coverage/ak_coverage_exit.cpp"
  fi
  if [ ! -x "$obj/V$top" ]; then
    echo "[build] $top ($key)$([ "$coverage" = 1 ] && echo ', with coverage')"
    start=$(date +%s)
    touch "$stamp"
    # Compile the run-time code with -O1 and the one-time code with -O0 instead of Verilator's -Os,
    # to cut the C++ time of the top-level builds. A file over 8 MB is compiled at -O0 too: Verilator
    # puts the main process of tb_ak_pdc, one coroutine of about 140,000 lines, alone in such a file,
    # and -O1 takes about 11 processor minutes on it against 1 minute at -O0.
    if (MAKEFILES=$PWD/dv/scripts/large_files.mk verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique -Irtl/include -O2 -j 2 \
        -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
        --Mdir "$obj" --top-module "$top" -o "V$top" $cover_args $files $cover_files >"$obj.build.log" 2>&1
        status=$?
        times >"$obj.cpu"
        exit $status); then
      cpu=$(awk 'END { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
                       printf "%d", total }' "$obj.cpu")
      echo "[build] $top ($key): done in $(($(date +%s) - start)) s, CPU $cpu s"
    else
      echo "[build] $top ($key): FAIL, see $obj.build.log"
    fi
  fi
) 9>"$obj.lock"
# The marker is written even after a failed build, so each test reports the error itself
touch "$obj.built"

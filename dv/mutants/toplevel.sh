#!/usr/bin/env bash
# Runs a short top-level selection against a mutated copy of rtl/: toplevel.sh RTL_COPY BUILD_DIR
set -u
rtl=$1
build=$2
tests="basic_rgb8 first_line_group backpressure bp_text ich_ui three_frames rgb12_240 ycbcr10_200 rate_129_narrow rate_fraction_3 flat_18bpp noise_8bpp refused_then_three short_frames_backpressure update_hold product_line reset_first_cycle"
make -C "$(dirname "$0")/.." build CONFIGS=small RTL="$rtl" BUILD="$build/tb" > "$build/build.log" 2>&1 || {
  echo "MUTANT-BUILD-ERROR"
  exit 2
}
for test in $tests; do
  mkdir -p "$build/run/$test"
  "$build/tb/verilator/small/hsr_tb" --suite test --test "$test" --workdir "$build/run/$test" \
    +verilator+rand+reset+2 +verilator+seed+7 > "$build/run/$test/log" 2>&1 || {
    echo "killed by $test: $(grep -m1 '^RESULT' "$build/run/$test/log")"
    exit 1
  }
done
echo "survived: $tests"

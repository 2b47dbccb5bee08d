#!/usr/bin/env bash
# Runs top-level tests against a mutated copy of rtl/: toplevel.sh [--all] RTL_COPY BUILD_DIR BLOCK [TEST...]
# BLOCK is enc or dec, or both for a test that needs the two blocks in RTL. A mutant stops at its
# first failing test. --all, for a baseline, runs every test and lists each failure, and without
# tests only builds the bench.
set -u
all=0
if [ "${1:-}" = --all ]; then
  all=1
  shift
fi
rtl=$1
build=$2
block=$3
shift 3
if [ $# -eq 0 ] && [ $all -eq 0 ]; then
  echo "toplevel.sh: no test named" >&2
  exit 2
fi

# BUILD
# Only the mutated block is verilated; the bench's model-based stand-in takes the other side.
# The model and the bench's main file are compiled without optimization, because each mutant
# runs only short tests. The copy is read by relative paths, so the C++ that the mutated line does
# not reach is the same for every row and comes from the compiler cache. A row's build folder
# starts as a copy of its baseline's, with the file times kept, so make verilates again only the
# blocks whose file lists name the mutated file. The models stay flat (HIER_CONFIGS=): the reuse
# of the compiler cache between rows was measured on flat models, and the small build gains least
# from hierarchical blocks.
case $block in
  enc | dec) blocks=$block out=verilator-$block-only ;;
  both) blocks="enc dec" out=verilator ;;
  *) echo "toplevel.sh: block $block is not enc, dec or both" >&2; exit 2 ;;
esac
mkdir -p "$build/tb"
if [ -n "${HSR_MUTANT_COMMON:-}" ] && [ ! -d "$build/tb/common" ]; then
  cp -rp "$HSR_MUTANT_COMMON" "$build/tb/common"
fi
make -C "$(dirname "$0")/.." build CONFIGS=small BLOCKS="$blocks" RTL="$rtl" RTL_PATHS=relative BUILD="$build/tb" HIER_CONFIGS= \
  MODEL_OPT="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" CXXFLAGS="-O0 -std=c++17 -Wall -Wno-unused-parameter" >> "$build/build.log" 2>&1 || {
  echo "MUTANT-BUILD-ERROR"
  grep -m3 '%Error\|error:' "$build/build.log"
  exit 2
}

# TESTS
# Each test ends on its own: on the cycle watchdog of the bench, an assertion or its result. A
# test ends at its first error, because the rest of a failing run only describes the fault.
failed=0
for test in "$@"; do
  mkdir -p "$build/run/$test"
  "$build/tb/$out/small/hsr_tb" --suite test --test "$test" --workdir "$build/run/$test" --stop-at-error \
    +verilator+rand+reset+2 +verilator+seed+7 > "$build/run/$test/log" 2>&1
  status=$?
  if [ $status -ne 0 ] || ! grep -q '^RESULT PASS' "$build/run/$test/log"; then
    reason=$(grep -m1 '^RESULT\|^%Error' "$build/run/$test/log" || echo "exit status $status")
    if [ $all -eq 0 ]; then
      echo "killed by $test: $reason"
      exit 1
    fi
    echo "failed $test: $reason"
    failed=1
  fi
done
[ $failed -eq 0 ] || exit 1
if [ $all -eq 1 ]; then
  echo "passed: $*"
else
  echo "survived: $*"
fi

#!/usr/bin/env bash
# Usage: fourstate_run.sh BUILD_DIR TOP RANDOM_MODULE SEED SOURCES_AND_PLUSARGS...
# RANDOM_MODULE, when not empty, starts every instance of that module from a random two-state value.
set -u
dir=$1
top=$2
random_module=$3
seed=$4
shift 4

mkdir -p "$dir"
rm -f "$dir/status"
random=()
if [ -n "$random_module" ]; then
  random=(--two-state=random:"$seed" --two-state-module "$random_module")
fi

# DPI LIBRARY
# poppy compiles the C and C++ sources of a run again for every run, which took half the CPU time of
# a short top-level test. They are compiled here once into a shared library, with poppy's own
# compile options, and handed to poppy with -sv_lib. The library is named by a hash of its sources,
# the headers beside them and the options, so runs of any tree with the same model share it.
# FOURSTATE_DPI_DIR names their folder, by default one inside BUILD_DIR.
sources=()
arguments=()
includes=()
for argument in "$@"; do
  case "$argument" in
    *.cpp | *.cc | *.c) sources+=("$argument") ;;
    *)
      case "$argument" in
        +incdir+*) includes+=("-I${argument#+incdir+}") ;;
        -I?*) includes+=("$argument") ;;
      esac
      arguments+=("$argument")
      ;;
  esac
done

library=()
if [ "${#sources[@]}" != 0 ]; then
  options=(-w -O1 -shared -fPIC "${includes[@]}")
  headers=()
  for source in "${sources[@]}"; do
    headers+=("$(dirname "$source")"/*.h)
  done
  key=$( { printf '%s\n' "${options[@]}" "${sources[@]}"; cat "${sources[@]}"; \
           ls "${headers[@]}" 2> /dev/null | sort -u | xargs -r cat; } | sha256sum | cut -c1-16)
  folder=${FOURSTATE_DPI_DIR:-$dir/dpi}
  mkdir -p "$folder"
  stem=$folder/dpi_$key
  exec 9> "$stem.lock"
  flock 9
  if [ ! -f "$stem.so" ]; then
    svdpi=$(verilator --getenv VERILATOR_ROOT)/include/vltstd
    c++ "${options[@]}" -I"$svdpi" -o "$stem.so.tmp" -x c++ "${sources[@]}" || exit 1
    mv "$stem.so.tmp" "$stem.so"
  fi
  flock -u 9
  exec 9>&-
  library=(-sv_lib "$stem")
fi

poppy sim --cache "$dir/cache" --status "$dir/status" --top "$top" --seed "$seed" --timescale 1ps/1ps \
  "${random[@]}" "${library[@]}" "${arguments[@]}"
result=$?

# The status file has a line "ran" only when the compiler accepted the design, so this line tells
# the mutant runner that a failure came from the simulation and not from the build.
if grep -q '^ran' "$dir/status" 2> /dev/null; then
  echo "[sim] simulation ran"
fi
exit "$result"

#!/usr/bin/env bash
# Object cache of the mutant builds
set -u
cache=${MUTANT_OBJCACHE:?MUTANT_OBJCACHE is not set}

# Pass through every command but the compilation of one C++ file
source=""
output=""
previous=""
for arg in "$@"; do
  case "$previous" in
    -o) output=$arg ;;
    -x) [ "$arg" = c++ ] || exec "$@" ;;
  esac
  case "$arg" in
    *.cpp) source=$arg ;;
  esac
  previous=$arg
done
if [ -z "$source" ] || [ ! -f "$source" ]; then
  exec "$@"
fi
output=${output:-$(basename "${source%.cpp}").o}

# List the source and the C++ files it includes: a Verilator output group is a file of includes
sources=("$source")
for ((index = 0; index < ${#sources[@]}; index++)); do
  while read -r included; do
    [ -f "$included" ] && sources+=("$included")
  done < <(sed -n 's/^[[:space:]]*#[[:space:]]*include[[:space:]]*"\(.*\.cpp\)".*/\1/p' "${sources[$index]}")
done

# Hash the command, the sources and the generated headers. The Verilator runtime headers and the compiler
# are left out, so the cache must not outlive one mutant run.
key=$({ printf '%s\0' "$@"
        for file in "${sources[@]}" *.h; do printf '%s\0' "$file"; cat "$file"; done; } | sha256sum | cut -d' ' -f1)
if [ -f "$cache/$key.o" ]; then
  cp "$cache/$key.o" "$output"
  [ -f "$cache/$key.d" ] && cp "$cache/$key.d" "${output%.o}.d"
  exit 0
fi

# Compile and keep the object, written under a temporary name so that a parallel build never reads half of it
"$@" || exit $?
mkdir -p "$cache"
cp "$output" "$cache/$key.o.$$" && mv "$cache/$key.o.$$" "$cache/$key.o"
[ -f "${output%.o}.d" ] && cp "${output%.o}.d" "$cache/$key.d.$$" && mv "$cache/$key.d.$$" "$cache/$key.d"
exit 0

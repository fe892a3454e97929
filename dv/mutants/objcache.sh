#!/usr/bin/env bash
# Object cache in front of the C++ compiler of a Verilator build (OBJCACHE)
#
# We key an object on the compiler arguments, the source and every header in
# the output directory, because the precompiled header takes them all in. A
# mutant build then reuses each object of the base build whose C++ came out
# byte for byte the same, and compiles the rest. Precompiled headers and
# links are never cached. RZ_OBJ_CACHE names the cache directory, and without
# it the compiler just runs.
set -u
cache=${RZ_OBJ_CACHE:-}

compile=0
header=0
out=""
previous=""
for arg in "$@"; do
  [ "$previous" = -o ] && out=$arg
  case $arg in
    -c) compile=1 ;;
    -x) header=1 ;;
  esac
  previous=$arg
done
source=${!#}

if [ -z "$cache" ] || [ $compile = 0 ] || [ $header = 1 ] || [ ! -f "$source" ]; then
  exec "$@"
fi
[ -n "$out" ] || out=$(basename "${source%.*}").o
depend=${out%.o}.d

# Verilator's own runtime sources include none of the model's headers, so
# their objects are shared by every build with the same flags and runtime.
# Sources of our own (a DPI file) may include headers anywhere and are not
# cached.
headers=./*.h
case $source in
  /*/include/verilated*.cpp) headers="$(dirname "$source")/verilated*.h" ;;
  */*) exec "$@" ;;
esac
# A file that only includes others (Verilator's __ALL.cpp) is keyed on them
included=$(sed -n 's/^#include "\([^"]*\.cpp\)"$/\1/p' "$source")
for file in $included; do
  [ -f "$file" ] || exec "$@"
done

# shellcheck disable=SC2086
key=$({
  printf '%s\n' "$@"
  cat "$source"
  for file in $included; do cat "$file"; done
  [ -z "$headers" ] || cat $headers 2>/dev/null
} | sha1sum)
entry=$cache/${key%% *}

if [ -f "$entry.o" ]; then
  cp "$entry.o" "$out" || exit 1
  if [ -f "$entry.d" ]; then cp "$entry.d" "$depend" || exit 1; fi
  exit 0
fi

"$@" || exit $?

# Store through a rename, so that a parallel build never sees half a file.
# The object goes last, because a hit is decided by the object alone.
mkdir -p "$cache"
for kind in d o; do
  file=$out
  [ $kind = d ] && file=$depend
  [ -f "$file" ] || continue
  temp=$(mktemp "$cache/part.XXXXXX") || exit 0
  cp "$file" "$temp" && mv -f "$temp" "$entry.$kind"
done
exit 0

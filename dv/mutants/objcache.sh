#!/usr/bin/env bash
# Object cache in front of the C++ compiler of a Verilator build (OBJCACHE)
#
# We key an object on the compiler arguments, the source and every header in
# the output directory, because the precompiled header takes them all in. A
# mutant build then reuses each object of the base build whose C++ came out
# byte for byte the same, and compiles the rest. Precompiled headers are
# cached the same way, since GCC accepts a copy in another directory, and
# Verilator compiles the same header twice (for its fast and its slow files),
# which the cache turns into one compile when both use the same options.
# Links are never cached. RZ_OBJ_CACHE names the cache directory, and without
# it the compiler just runs.
set -u
cache=${RZ_OBJ_CACHE:-}

compile=0
out=""
source=""
previous=""
arguments=()
for arg in "$@"; do
  case $previous in
    -o) out=$arg ;;
    c++-header) source=$arg ;;
  esac
  [ "$arg" = -c ] && compile=1
  # The output name stays out of the key, so that the two copies of the
  # precompiled header share one entry
  [ "$arg" = -o ] || [ "$previous" = -o ] || arguments+=("$arg")
  previous=$arg
done
[ -n "$source" ] || source=${!#}

if [ -z "$cache" ] || [ $compile = 0 ] || [ ! -f "$source" ]; then
  exec "$@"
fi
[ -n "$out" ] || out=$(basename "${source%.*}").o
depend=${out%.*}.d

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
  printf '%s\n' "${arguments[@]}"
  cat "$source"
  for file in $included; do cat "$file"; done
  [ -z "$headers" ] || cat $headers 2>/dev/null
} | sha1sum)
entry=$cache/${key%% *}
mkdir -p "$cache"

# One compile per key at a time, so that a second identical compile waits
# for the first and takes its result
exec {lock}> "$entry.lock"
flock "$lock"

# A dependency file names its own output as the target
if [ -f "$entry.o" ]; then
  cp "$entry.o" "$out" || exit 1
  if [ -f "$entry.d" ]; then
    sed "1s|^[^:]*:|$out:|" "$entry.d" > "$depend" || exit 1
  fi
  exit 0
fi

"$@" || exit $?

# Store through a rename, so that a parallel build never sees half a file.
# The object goes last, because a hit is decided by the object alone.
for kind in d o; do
  file=$out
  [ $kind = d ] && file=$depend
  [ -f "$file" ] || continue
  temp=$(mktemp "$cache/part.XXXXXX") || exit 0
  cp "$file" "$temp" && mv -f "$temp" "$entry.$kind"
done
exit 0

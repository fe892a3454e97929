#!/usr/bin/env bash
# Source files of a file list, with nested lists expanded
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)

expand() {
  local first second
  while read -r first second; do
    case $first in
      -f) expand "$root/$second" ;;
      "" | //* | +*) ;;
      *) echo "$root/$first" ;;
    esac
  done < "$1"
}

expand "$root/${1:-rtl/rz_scc.f}"

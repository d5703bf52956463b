#!/usr/bin/env bash
# Flatten nested .f file lists
set -euo pipefail

expand() {
  while read -r line; do
    line="${line%%#*}"
    [ -z "${line// /}" ] && continue
    case "$line" in
      -f\ *) expand < "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done
}

expand < "$1" | tr '\n' ' '

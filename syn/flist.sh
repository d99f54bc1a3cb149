#!/usr/bin/env bash
# Prints the source files of a Verilator-style file list, following nested -f lists.
set -euo pipefail
expand() {
  while read -r entry rest; do
    case "$entry" in
      "" | "#"* | "//"*) ;;
      -f) expand "$rest" ;;
      *) echo "$entry" ;;
    esac
  done < "$1"
}
expand "$1"

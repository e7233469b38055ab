#!/bin/sh
# Prints the source files named by a Verilator-style file list (nested -f lists, // comments),
# one per line, with paths as written (relative to the repository root). Usage: flist.sh LIST
expand() {
  while read -r first second; do
    case "$first" in
      "" | //*) ;;
      -f) expand < "$second" ;;
      *) echo "$first" ;;
    esac
  done
}
expand < "$1"

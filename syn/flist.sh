#!/usr/bin/env bash
# ============================================================================
# flist.sh : expand a .f file list into source files
# ============================================================================
# Prints the source files of a list, nested -f lists included, with
# ${PBD_ROOT} expanded. Include directories are left out.
set -euo pipefail
expand() {
  local list=$1
  while read -r line; do
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    [[ -z "$line" ]] && continue
    line=${line//\$\{PBD_ROOT\}/$PBD_ROOT}
    case "$line" in
      +incdir+*) ;;
      -f\ *) expand "${line#-f }" ;;
      *) echo "$line" ;;
    esac
  done < "$list"
}
expand "$1"

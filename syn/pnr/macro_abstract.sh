#!/bin/bash
# macro_abstract.sh PLATFORM_LEF_DIR OUT_DIR MACRO...
# Writes the LEF of each macro to OUT_DIR and prints their paths. The kit's
# fakeregfile abstracts leave a strip of M4 between the pins and the M4
# blockage, and the router runs wire into it that cannot keep its spacing to
# the blockage. Their M4 blockage is widened to the whole macro, as in the
# fakeram7 abstracts, where a wire reaches a pin from outside the macro only.
set -euo pipefail
source_dir=$1
out_dir=$2
shift 2
mkdir -p "$out_dir"

for macro in "$@"; do
  source_lef=$source_dir/$macro.lef
  [ -f "$source_lef" ] || { echo "macro_abstract.sh: missing $source_lef" >&2; exit 1; }
  out_lef=$out_dir/$macro.lef
  case $macro in
    fakeregfile_*)
      awk '
        /^ *SIZE / { width = $2; height = $4 }
        /^ *OBS/ { obs = 1 }
        obs && /^ *LAYER / { layer = $2 }
        obs && layer == "M4" && /^ *RECT / {
          printf "    RECT 0 0 %s %s ;\n", width, height
          widened++
          next
        }
        /^ *END / && obs { obs = 0 }
        { print }
        END { if (widened != 1) exit 1 }
      ' "$source_lef" >"$out_lef" || { echo "macro_abstract.sh: no M4 blockage in $source_lef" >&2; exit 1; }
      ;;
    *)
      cp "$source_lef" "$out_lef"
      ;;
  esac
  echo "$out_lef"
done

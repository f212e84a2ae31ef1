#!/usr/bin/env bash
# ============================================================================
# reuse_make.sh : make for Verilator builds of a mutant copy
# ============================================================================

# Verilator calls $MAKE with -C on its output folder. run.py has already
# copied the build folder of the unmutated copy of the same test into the
# mutant copy, objects included. Every generated file that is identical to
# the unmutated one gets its old time stamp back, so make compiles only the
# files that the fault changed and links the rest as they are. Without CFY_REUSE_FROM and CFY_REUSE_TO this
# is plain make.

set -euo pipefail

dir=
args=("$@")
for ((i = 0; i < ${#args[@]}; i++)); do
  if [[ ${args[i]} == -C ]]; then
    dir=${args[i + 1]:-}
  fi
done

if [[ -n $dir && -n ${CFY_REUSE_FROM:-} && -n ${CFY_REUSE_TO:-} ]]; then
  out=$(cd "$dir" && pwd -P)
  to=$(cd "$CFY_REUSE_TO" && pwd -P)
  if [[ $out == "$to"/* ]]; then
    ref=$CFY_REUSE_FROM/${out#"$to"/}
    if [[ -d $ref ]]; then
      # The makefiles name the copy's own folders, so they are compared with
      # the unmutated copy's path replaced.
      from=$(cd "$CFY_REUSE_FROM" && pwd -P)
      kept=0
      for file in "$out"/*.cpp "$out"/*.h "$out"/*.mk; do
        [[ -f $file ]] || continue
        old=$ref/$(basename "$file")
        [[ -f $old ]] || continue
        if [[ $file == *.mk ]]; then
          same=$(sed "s|$from|$to|g" "$old" | cmp -s - "$file" && echo 1 || true)
        else
          same=$(cmp -s "$file" "$old" && echo 1 || true)
        fi
        if [[ -n $same ]]; then
          touch -r "$old" "$file"
          kept=$((kept + 1))
        fi
      done
      echo "reuse_make: $kept generated files unchanged in ${out#"$to"/}"
    fi
  fi
fi

exec make "$@"

#!/usr/bin/env bash
# =============================================================================
# run_study.sh : builds and runs the search quality study
# =============================================================================
set -euo pipefail

out=${1:?usage: run_study.sh build-folder [input-folder]}
inputs=${2:-$out/inputs}
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$out"

# Quality sequences
for name in pan pan_mandelbrot zoom; do
    if [ ! -s "$inputs/${name}_352x288_8.raw" ]; then
        bash "$root/dv/tests/cases/make_inputs.sh" "$inputs" >&2
        break
    fi
done

gcc -std=c99 -O2 -Wall -Wextra -Werror -I"$root/dv/model" \
    -o "$out/quality_study" "$here/quality_study.c" "$root/dv/model/kme_model.c"

echo "Output of dv/model/study/quality_study.c, from: bash dv/model/study/run_study.sh $*"
echo
"$out/quality_study" "$inputs"

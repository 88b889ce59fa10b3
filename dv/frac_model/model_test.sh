#!/usr/bin/env bash
# =============================================================================
# model_test.sh : builds and runs the fractional model self-test
# =============================================================================
set -euo pipefail

out=${1:?usage: model_test.sh build-folder}
here=$(cd "$(dirname "$0")" && pwd)
integer="$here/../model"
mkdir -p "$out"

gcc -std=c99 -O2 -Wall -Wextra -Werror -I"$here" -I"$integer" \
    -o "$out/test_frac_model" "$here/test_frac_model.c" \
    "$here/kme_frac_model.c" "$integer/kme_model.c"
"$out/test_frac_model" "$out"

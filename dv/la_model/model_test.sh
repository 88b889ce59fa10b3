#!/usr/bin/env bash
# =============================================================================
# model_test.sh : builds and runs the lookahead model self-test
# =============================================================================
set -euo pipefail

out=${1:?usage: model_test.sh build-folder}
here=$(cd "$(dirname "$0")" && pwd)
integer="$here/../model"
header="$here/../../sw"
mkdir -p "$out"

gcc -std=c99 -O2 -Wall -Wextra -Werror -I"$here" -I"$integer" -I"$header" \
    -o "$out/test_la_model" "$here/test_la_model.c" \
    "$here/kme_la_model.c" "$integer/kme_model.c"
"$out/test_la_model"

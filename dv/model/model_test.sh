#!/usr/bin/env bash
# =============================================================================
# model_test.sh : builds and runs the reference model self-test
# =============================================================================
set -euo pipefail

out=${1:?usage: model_test.sh build-folder}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

gcc -std=c99 -O2 -Wall -Wextra -Werror -I"$here" -o "$out/test_model" \
    "$here/test_model.c" "$here/kme_model.c"
"$out/test_model" "$out"

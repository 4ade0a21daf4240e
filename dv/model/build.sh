#!/usr/bin/env bash
# =============================================================================
# build.sh : model build under a lock, for tests run in parallel
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$root/build/model"
exec flock "$root/build/model/.lock" make -s -j4 -C "$root/dv/model" "$@"

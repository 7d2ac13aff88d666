#!/bin/sh
# Host port and DMA writer unit tests over a few seeds, and the DMA benches once on the macro build
set -e
repo=$(cd "$(dirname "$0")/../../.." && pwd)
build=${TEST_BUILD:-$repo/build/host}
mkdir -p "$build"
for seed in ${HOST_SEEDS:-1 2 3}; do
  make -s -C "$repo/dv/unit/host" ROOT="$repo" BUILD="$build" SEED="$seed" test
done
make -s -C "$repo/dv/unit/host" ROOT="$repo" BUILD="$build" SEED=1 macro

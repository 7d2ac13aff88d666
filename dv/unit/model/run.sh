#!/bin/sh
# Builds and runs the reference model self-test
set -e
repo=$(cd "$(dirname "$0")/../../.." && pwd)
make -s -C "$repo/dv/model" REPO="$repo" test

#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" ring_error_inflight "$@"

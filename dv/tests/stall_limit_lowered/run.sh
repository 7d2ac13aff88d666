#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" stall_limit_lowered "$@"

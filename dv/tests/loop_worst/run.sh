#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" loop_worst "$@"

#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" gates_events "$@"

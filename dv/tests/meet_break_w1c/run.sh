#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" meet_break_w1c "$@"

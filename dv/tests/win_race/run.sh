#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" win_race "$@"

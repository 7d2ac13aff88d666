#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" duty_start_off_early "$@"

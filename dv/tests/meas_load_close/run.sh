#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" meas_load_close "$@"

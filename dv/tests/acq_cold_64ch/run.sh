#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" acq_cold_64ch "$@"

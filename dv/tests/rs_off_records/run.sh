#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" rs_off_records "$@"

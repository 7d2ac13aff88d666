#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" acq_abort_capture "$@"

#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" stream_gap "$@"

#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" reset_dma "$@"

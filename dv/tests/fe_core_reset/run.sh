#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" fe_core_reset "$@"

#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" uc5_int_len "$@"

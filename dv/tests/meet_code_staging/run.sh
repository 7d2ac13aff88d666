#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" meet_code_staging "$@"

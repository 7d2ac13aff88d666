#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" nav_duty_frame "$@"

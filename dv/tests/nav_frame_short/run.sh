#!/bin/sh
exec "$(dirname "$0")/../run_top.sh" nav_frame_short "$@"

-f rtl/common.f
lint/msl_common_lint_top.sv

-f rtl/hnl_common.f
lint/hnl_common_lint_top.sv

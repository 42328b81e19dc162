-f rtl/common/common.f
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/common/ats_reset_sync_tb.sv

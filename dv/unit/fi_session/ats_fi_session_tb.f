-f rtl/common/common.f
-f dv/checkers/checkers.f
rtl/fi/ats_fi_session.sv
dv/unit/common/ats_common_tb_pkg.sv
dv/unit/fi_session/ats_fi_session_tb.sv

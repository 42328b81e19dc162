-f rtl/common/common.f
rtl/fi/ats_fi_session.sv

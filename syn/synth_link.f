-f rtl/common/common.f
-f rtl/link/link.f

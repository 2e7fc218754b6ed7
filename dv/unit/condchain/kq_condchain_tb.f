rtl/common/kq_pkg.sv
rtl/common/kq_iq_if.sv
-y rtl/common
-y rtl/models
-y rtl/cond

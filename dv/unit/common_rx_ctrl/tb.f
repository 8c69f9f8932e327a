rtl/blx_pkg.sv
-F rtl/common/common.f
dv/unit/common_rx_ctrl/tb_common_rx_ctrl.sv

rtl/blx_pkg.sv
rtl/common/blx_ram_1r1w.sv
rtl/out/blx_demap_llr.sv
rtl/out/blx_llr_packer.sv
rtl/out/blx_out_fifo.sv
rtl/out/blx_demapper.sv
rtl/out/blx_demapper_checker.sv
rtl/out/blx_demap_llr_checker.sv
rtl/out/blx_out_bind.sv
dv/unit/demapper/tb_demapper.sv

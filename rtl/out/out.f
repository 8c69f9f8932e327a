blx_demap_llr.sv
blx_llr_packer.sv
blx_out_fifo.sv
blx_demapper.sv
blx_demapper_checker.sv
blx_demap_llr_checker.sv
blx_out_bind.sv

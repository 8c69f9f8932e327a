// Table writes of blx_hop_quality, read by the unit test
module tb_hop_quality_probe
  import blx_hopset_pkg::*;
(
    input logic                    table_wr_en,
    input logic [TABLE_ADDR_W-1:0] table_wr_addr,
    input blx_hop_entry_t          table_wr_data
);
endmodule

bind blx_hop_quality tb_hop_quality_probe u_write_probe (
    .table_wr_en  (table_wr_en),
    .table_wr_addr(table_wr_addr),
    .table_wr_data(table_wr_data)
);

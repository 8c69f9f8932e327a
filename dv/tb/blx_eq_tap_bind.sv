// Equalizer output tap for the top-level testbench
bind blx_equalizer blx_eq_tap_if u_eq_tap (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(mmse_demap_valid),
    .first(mmse_demap_first),
    .last (mmse_demap_last),
    .hdr  (mmse_demap_hdr),
    .bin  (mmse_demap_bin)
);

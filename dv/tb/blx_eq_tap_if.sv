// Tap on the equalizer's output to the demapper, bound inside the block
interface blx_eq_tap_if
  import blx_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         valid,
    input logic         first,
    input logic         last,
    input blx_sym_hdr_t hdr,
    input blx_eq_bin_t  bin
);
  int index;
  blx_eq_bin_t values[NUM_DATA_BINS];
  blx_sym_hdr_t symbol_hdr;

  initial blx_eq_tap_pkg::register_tap();

  // A symbol cut by a reset is dropped, as the equalizer drops it
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      index = 0;
    end else if (valid === 1'b1) begin
      if (first === 1'b1) begin
        index = 0;
        symbol_hdr = hdr;
      end
      if (index < NUM_DATA_BINS) values[index] = bin;
      index++;
      if (last === 1'b1) begin
        assert_tap_count :
        assert (index == NUM_DATA_BINS)
        else $error("equalizer tap: last on bin %0d of a symbol", index);
        blx_eq_tap_pkg::deliver(symbol_hdr, values, index);
        index = 0;
      end
    end
  end

  // Framing: consecutive bins under one header, from first to last
  assert_tap_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown({first, last, hdr, bin}))
  else $error("equalizer tap: unknown bits on a valid bin");
  assert_tap_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("equalizer tap: valid unknown");
  assert_tap_burst :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !last |=> valid && !first)
  else $error("equalizer tap: a symbol's bins are not consecutive");
  assert_tap_header :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !first |-> $stable(hdr))
  else $error("equalizer tap: header changed within a symbol");
  assert_tap_first :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !$past(valid) |-> first)
  else $error("equalizer tap: a symbol started without first");
  assert_tap_last :
  assert property (@(posedge clk) disable iff (!rst_n) valid && last |=> !valid || first)
  else $error("equalizer tap: a bin followed last without first");
endinterface

// ============================================================================
// hsm_router_band.sv : price level and band test
// ============================================================================

module hsm_router_band
  import hsm_pkg::*;
(
    input  logic [PRICE_W-1:0] price,
    input  logic [PRICE_W-1:0] base,
    output logic [LEVEL_W-1:0] level,
    output logic               in_band
);

  logic [        PRICE_W:0] price_wide;
  logic [        PRICE_W:0] base_wide;
  logic                     carry;
  logic [PRICE_W-LEVEL_W:0] upper_price;
  logic [PRICE_W-LEVEL_W:0] upper_base;

  // The band test needs the upper bits of price - base to be zero. It is
  // taken without a carry chain, because a 33-bit subtraction misses the
  // cycle. The upper bits of price + ~base + carry are all zero exactly when
  // each bit of the upper sum equals the carry that the bits below it give,
  // and with all lower bits zero that carry is the OR of those bits.
  assign price_wide = {price[PRICE_W-1], price};
  assign base_wide = {base[PRICE_W-1], base};
  assign level = price_wide[LEVEL_W-1:0] - base_wide[LEVEL_W-1:0];
  assign carry = price_wide[LEVEL_W-1:0] >= base_wide[LEVEL_W-1:0];
  assign upper_price = price_wide[PRICE_W:LEVEL_W];
  assign upper_base = ~base_wide[PRICE_W:LEVEL_W];
  assign in_band = ((upper_price[0] ^ upper_base[0]) == carry) &&
      (&((upper_price[PRICE_W-LEVEL_W:1] ^ upper_base[PRICE_W-LEVEL_W:1]) ~^
         (upper_price[PRICE_W-LEVEL_W-1:0] | upper_base[PRICE_W-LEVEL_W-1:0])));

endmodule

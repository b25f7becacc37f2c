// Attaches the GHASH stream checker (jice_ghash_take_sva) to both streams of every jice_ghash
// instance, the inline one with the take check (testbench only; listed by the test folders of
// dv/formal/ghash_take and by the crypto core unit tests, which share one model per
// configuration with it: the checker only reads the streams).
bind jice_ghash jice_ghash_take_sva #(
  .HpowBits($bits(hpow_i[jice_ghash_pkg::StreamInline]))
) u_take_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .blk_valid_i (blk_valid_i[jice_ghash_pkg::StreamInline]),
  .blk_ready_i (blk_ready_o[jice_ghash_pkg::StreamInline]),
  .blk_first_i (blk_i[jice_ghash_pkg::StreamInline].first),
  .hpow_valid_i(hpow_valid_i[jice_ghash_pkg::StreamInline]),
  .hpow_ready_i(hpow_ready_o[jice_ghash_pkg::StreamInline]),
  .hpow_i      (hpow_i[jice_ghash_pkg::StreamInline])
);

bind jice_ghash jice_ghash_take_sva #(
  .HpowBits ($bits(hpow_i[jice_ghash_pkg::StreamLookaside])),
  .CheckTake(1'b0)
) u_la_sva (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .blk_valid_i (blk_valid_i[jice_ghash_pkg::StreamLookaside]),
  .blk_ready_i (blk_ready_o[jice_ghash_pkg::StreamLookaside]),
  .blk_first_i (blk_i[jice_ghash_pkg::StreamLookaside].first),
  .hpow_valid_i(hpow_valid_i[jice_ghash_pkg::StreamLookaside]),
  .hpow_ready_i(hpow_ready_o[jice_ghash_pkg::StreamLookaside]),
  .hpow_i      (hpow_i[jice_ghash_pkg::StreamLookaside])
);

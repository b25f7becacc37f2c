// Record of one write burst seen by the AXI4 memory: where its strobed bytes lie, when its
// address, data and response were taken. The scoreboard uses it to check that a completion
// record is written only after the data and tag writes of its job were acknowledged; the
// performance test reads the cycle stamps.
class jice_axi_wr_rec;

  longint unsigned       addr;  // AWADDR
  int unsigned           beats;
  longint unsigned       lo;  // lowest strobed byte address
  longint unsigned       hi;  // one past the highest strobed byte address
  int unsigned           nbytes;  // strobed bytes
  bit              [1:0] resp;
  longint unsigned       aw_cycle;  // AW handshake
  longint unsigned       w_first;  // first W beat handshake
  longint unsigned       w_last;  // last W beat handshake
  longint unsigned       b_cycle;  // B handshake (0 while not yet answered)
  bit                    b_done;

endclass : jice_axi_wr_rec

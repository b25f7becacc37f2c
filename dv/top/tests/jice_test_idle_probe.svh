// Idle outputs of the units inside jice_top, as jice_idle_bind (bound into jice_top by the test
// directories that list dv/top/tests/jice_idle_bind.sv) copies them on every core clock edge:
// scheduler, read DMA (no read burst outstanding: every read ID free, the reorder buffer empty),
// formatter (every job tag free), crypto core (AES pipeline, GHASH multiplier and look-ahead
// holding no complete hash, output FIFOs empty), write DMA (no write job or response pending),
// inline port, and the context store's key-load busy flag; and the stale-response pulses of both
// DMA engines, counted. A test reads the copies through the static members; present stays 0
// when the bind module is not in the build, and a check of the probe then fails.
class jice_test_idle_probe;

  static bit              present     = 1'b0;
  static bit              sched_idle;
  static bit              rdma_idle;
  static bit              fmt_idle;
  static bit              core_idle;
  static bit              wdma_idle;
  static bit              inl_idle;
  static bit              kl_busy;
  static longint unsigned rd_stale;
  static longint unsigned wr_stale;

  // Names of the units that are not idle ("" when all are)
  static function string busy_units();
    string s;
    s = "";
    if (!sched_idle) s = {s, " scheduler"};
    if (!rdma_idle) s = {s, " read-DMA"};
    if (!fmt_idle) s = {s, " formatter"};
    if (!core_idle) s = {s, " crypto-core"};
    if (!wdma_idle) s = {s, " write-DMA"};
    if (!inl_idle) s = {s, " inline-port"};
    if (kl_busy) s = {s, " key-load"};
    return s;
  endfunction

endclass : jice_test_idle_probe

// Configuration of Jerez-ICE: the parameter struct that every unit takes, the shipped
// configurations as named values, and the widths derived from a configuration.
//
// jice_top and every unit take one parameter, Cfg, of type jice_cfg_t. Types whose widths follow
// the configuration are declared inside each module from Cfg (jice_cfg_types.svh), so engines of
// different configurations coexist in one compile. Legal ranges are in the architecture
// specification, section "Configuration parameters"; jice_top rejects the rest at elaboration.
package jice_cfg_pkg;

  typedef struct packed {
    int unsigned DataWidth;       // AXI4 data and AXI4-Stream tdata bits: 64 or 128
    int unsigned NumQueues;       // descriptor rings: 1..8
    int unsigned NumContexts;     // key contexts: 1..256
    int unsigned PrefetchDepth;   // descriptors prefetched per queue: 1, 2 or 4
    int unsigned MaxJobs;         // job tags in flight between formatter and write DMA: 4..32, 2^n
    int unsigned MaxReadBursts;   // outstanding read bursts: 1..16
    int unsigned RobBeats;        // reorder buffer depth in data beats: 2^n, 16..256
    bit          AesUnrolled;     // 1: unrolled pipeline, 0: iterative round unit
    bit [2:0]    AesKeySizes;     // supported key sizes {256, 192, 128}, nonzero
    int unsigned GhashLanes;      // q: 1..8
    int unsigned GhashMulStages;  // L: multiplier pipeline stages, 1..q
    int unsigned InlFrameBytes;   // inline frames the egress buffer holds whole: 64..16383 bytes
    bit          SecureRegs;      // 1: security-relevant registers refuse PPROT[1] = 1 accesses
  } jice_cfg_t;

  // Shipped configurations (architecture specification, section "Configuration parameters")
  localparam jice_cfg_t JiceCfgZonalGateway = '{
    DataWidth: 128,
    NumQueues: 8,
    NumContexts: 256,
    PrefetchDepth: 4,
    MaxJobs: 32,
    MaxReadBursts: 16,
    RobBeats: 128,
    AesUnrolled: 1'b1,
    AesKeySizes: 3'b111,
    GhashLanes: 4,
    GhashMulStages: 4,
    InlFrameBytes: 2000,
    SecureRegs: 1'b1
  };

  localparam jice_cfg_t JiceCfgBodyController = '{
    DataWidth: 64,
    NumQueues: 2,
    NumContexts: 16,
    PrefetchDepth: 4,
    MaxJobs: 8,
    MaxReadBursts: 4,
    RobBeats: 64,
    AesUnrolled: 1'b0,
    AesKeySizes: 3'b101,
    GhashLanes: 2,
    GhashMulStages: 2,
    InlFrameBytes: 2000,
    SecureRegs: 1'b1
  };

  // Widths derived from a configuration
  function automatic int unsigned jice_data_bytes(jice_cfg_t cfg);
    return cfg.DataWidth / 8;
  endfunction

  // Byte count of one bus word, 0..DataBytes
  function automatic int unsigned jice_beat_cnt_width(jice_cfg_t cfg);
    return $clog2(cfg.DataWidth / 8 + 1);
  endfunction

  function automatic int unsigned jice_queue_width(jice_cfg_t cfg);
    return (cfg.NumQueues > 1) ? $clog2(cfg.NumQueues) : 1;
  endfunction

  function automatic int unsigned jice_ctx_idx_width(jice_cfg_t cfg);
    return (cfg.NumContexts > 1) ? $clog2(cfg.NumContexts) : 1;
  endfunction

  function automatic int unsigned jice_job_tag_width(jice_cfg_t cfg);
    return (cfg.MaxJobs > 1) ? $clog2(cfg.MaxJobs) : 1;
  endfunction

  // Tail power index 1..q
  function automatic int unsigned jice_pow_width(jice_cfg_t cfg);
    return $clog2(cfg.GhashLanes + 1);
  endfunction

endpackage : jice_cfg_pkg

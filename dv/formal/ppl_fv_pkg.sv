package ppl_fv_pkg;

  // Two dies of one TLC page each, so a superblock fills with two placements, and four
  // superblocks: superblock 0 and one log superblock, which format reserves, and two data
  // superblocks, one of which becomes the dump superblock.
  localparam ppl_pkg::ppl_cfg_t PPL_CFG_BLK_PROOF = '{
      channels: 2,
      dies_per_channel: 1,
      tlc_pages: 1,
      slc_pages: 1,
      superblocks: 4,
      lpas: 64,
      slots: 8,
      gc_slots: 4,
      segment_entries: 32,
      host_streams: 1,
      map_inflight: 4,
      log_sb_first: 1,
      log_sb_count: 1,
      fop_queue_depth: 4,
      rewrite_limit: 2
  };

  // The map proof without a bound keeps two operations in flight, the fewest at which two of them
  // meet on one DRAM beat, and an abstract DRAM with two reads and two writes outstanding.
`ifdef PPL_FV_MAP_SMALL
  localparam ppl_pkg::ppl_cfg_t PPL_CFG_MAP_PROOF = '{
      channels: 8,
      dies_per_channel: 1,
      tlc_pages: 4,
      slc_pages: 2,
      superblocks: 8,
      lpas: 64,
      slots: 8,
      gc_slots: 4,
      segment_entries: 32,
      host_streams: 2,
      map_inflight: 2,
      log_sb_first: 1,
      log_sb_count: 2,
      fop_queue_depth: 4,
      rewrite_limit: 2
  };
  localparam int unsigned MAP_DRAM_READS = 2;
  localparam int unsigned MAP_DRAM_WRITES = 2;
  localparam int unsigned MAP_WRITES_AHEAD = 4;
`else
  localparam ppl_pkg::ppl_cfg_t PPL_CFG_MAP_PROOF = ppl_pkg::PPL_CFG_FORMAL;
  localparam int unsigned MAP_DRAM_READS = 8;
  localparam int unsigned MAP_DRAM_WRITES = 4;
  localparam int unsigned MAP_WRITES_AHEAD = 16;
`endif

endpackage

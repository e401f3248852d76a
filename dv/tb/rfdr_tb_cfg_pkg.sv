package rfdr_tb_cfg_pkg;
  import rfdr_pkg::*;

  // lanes built, set by a second file list to run the block below four lanes
`ifdef RFDR_TB_LANES
  localparam int unsigned TbLanes = `RFDR_TB_LANES;
`else
  localparam int unsigned TbLanes = RfdrDefaultCfg.Lanes;
`endif

  localparam rfdr_cfg_t TbCfg = '{
      Lanes: TbLanes,
      PagesPerBlock: RfdrDefaultCfg.PagesPerBlock,
      BlocksPerLane: RfdrDefaultCfg.BlocksPerLane,
      SpareBlocks: RfdrDefaultCfg.SpareBlocks,
      BbtEntries: RfdrDefaultCfg.BbtEntries,
      StagingLines: RfdrDefaultCfg.StagingLines,
      BurstsInFlight: RfdrDefaultCfg.BurstsInFlight,
      BarrierSlots: RfdrDefaultCfg.BarrierSlots,
      AddrWidth: RfdrDefaultCfg.AddrWidth
  };
endpackage

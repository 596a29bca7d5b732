// Small configurations of the formal proofs.
package fv_pkg;

  import tev_pkg::*;

  // PAGE ALLOCATOR
  // Eight pages are the smallest list that still wraps while four are spares. Two
  // banks give two free-list regions of four pages each.
  localparam tev_cfg_t FvCfgPageAlloc = '{
      NumLinks: 2,
      NumBanks: 2,
      BankRows: 2048,
      PageLines: 4,
      NumPages: 8,
      NumSlots: 2,
      LineFifoDepth: 4,
      SparePages: 2,
      MaxCapWords: 2048,
      ReadBurst: 4,
      MemReadLatency: 4,
      NextReadLatency: 3,
      DescReadLatency: 3,
      OutFifoDepth: 8,
      ReadDataDepth: 8
  };

  // CONTROL PATH
  localparam tev_cfg_t FvCfgCtrl = '{
      NumLinks: 2,
      NumBanks: 8,
      BankRows: 2048,
      PageLines: 4,
      NumPages: 8,
      NumSlots: 2,
      LineFifoDepth: 4,
      SparePages: 2,
      MaxCapWords: 2048,
      ReadBurst: 4,
      MemReadLatency: 4,
      NextReadLatency: 3,
      DescReadLatency: 3,
      OutFifoDepth: 8,
      ReadDataDepth: 8
  };

endpackage

// Miss tracker to walk cache: probe in stage 1 and the walk start point.
interface bg_wc_probe_if;
  import bg_pkg::*;

  logic                        valid;
  logic [VPN_WIDTH-1:0]        vpn;
  logic [ASID_WIDTH-1:0]       asid;
  logic [HART_INDEX_WIDTH-1:0] hart;

  // Same cycle. Without a hit the walk starts at level 2 from the satp root.
  logic                        hit;
  logic [LEVEL_WIDTH-1:0]      start_level;  // 1 on a level-2 hit, 0 on a level-1 hit
  logic [PPN_WIDTH-1:0]        start_ppn;
  logic                        start_global;
  logic [NUM_HARTS-1:0]        start_harts;  // harts of the entry hit, every hart without a hit

  modport tracker(
      output valid,
      output vpn,
      output asid,
      output hart,
      input hit,
      input start_level,
      input start_ppn,
      input start_global,
      input start_harts
  );

  modport wc(
      input valid,
      input vpn,
      input asid,
      input hart,
      output hit,
      output start_level,
      output start_ppn,
      output start_global,
      output start_harts
  );

endinterface

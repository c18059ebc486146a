// One walker's installs into the shared TLB and the walk cache.
interface bg_install_if;
  import bg_pkg::*;

  // SHARED TLB, held until the cycle the set is written
  logic                 stlb_valid;
  logic                 stlb_ready;
  leaf_t                stlb_leaf;
  logic [NUM_HARTS-1:0] stlb_harts;

  // WALK CACHE, taken in the same cycle
  logic                 wc_valid;
  wc_entry_t            wc_entry;
  logic [NUM_HARTS-1:0] wc_harts;

  modport walker(
      output stlb_valid,
      output stlb_leaf,
      output stlb_harts,
      input stlb_ready,
      output wc_valid,
      output wc_entry,
      output wc_harts
  );

  modport stlb(
      input stlb_valid,
      input stlb_leaf,
      input stlb_harts,
      output stlb_ready
  );

  modport wc(
      input wc_valid,
      input wc_entry,
      input wc_harts
  );

endinterface

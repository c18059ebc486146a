// Miss tracker to one page-table walker.
interface bg_walk_if;
  import bg_pkg::*;

  // START, only while the walker is not busy
  logic                   start;
  logic [VPN_WIDTH-1:0]   vpn;
  logic [ASID_WIDTH-1:0]  asid;
  logic [LEVEL_WIDTH-1:0] level;
  logic [PPN_WIDTH-1:0]   ppn;        // table to read at that level
  logic                   is_global;  // G of the PTEs above the start level

  // Harts whose live satp still equals the walk's; installs carry this mask
  // and nothing is installed while it is zero.
  logic [NUM_HARTS-1:0]   install_harts;

  // STATUS AND RESULT
  logic                   busy;   // walk, stale read or install outstanding
  logic                   stale;  // the walk in flight was overtaken by a fence
  logic                   done;   // walk ends in this cycle, with the last R beat
  logic                   held;   // leaf of the last walk waits for its shared-TLB write
  fault_e                 fault;  // with done or held
  leaf_t                  leaf;   // with done or held

  modport tracker(
      output start,
      output vpn,
      output asid,
      output level,
      output ppn,
      output is_global,
      output install_harts,
      input busy,
      input stale,
      input done,
      input held,
      input fault,
      input leaf
  );

  modport walker(
      input start,
      input vpn,
      input asid,
      input level,
      input ppn,
      input is_global,
      input install_harts,
      output busy,
      output stale,
      output done,
      output held,
      output fault,
      output leaf
  );

endinterface

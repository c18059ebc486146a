// Port queue to miss tracker: the oldest pending request and its result.
interface bg_slot_if;
  import bg_pkg::*;

  // OLDEST PENDING ENTRY
  logic                      pend_valid;
  logic    [VADDR_WIDTH-1:0] pend_vaddr;
  access_e                   pend_access;
  priv_e                     pend_priv;
  logic                      pend_sum;
  logic                      pend_mxr;
  satp_t                     pend_satp;
  logic                      pend_satp_left;  // hart ran another satp since transfer

  // RESULT FOR THAT ENTRY
  logic                      fill_valid;
  logic    [PADDR_WIDTH-1:0] fill_paddr;
  fault_e                    fill_fault;
  logic                      refill_valid;  // leaf may enter the micro-TLB
  leaf_t                     refill_leaf;

  modport port(
      output pend_valid,
      output pend_vaddr,
      output pend_access,
      output pend_priv,
      output pend_sum,
      output pend_mxr,
      output pend_satp,
      output pend_satp_left,
      input fill_valid,
      input fill_paddr,
      input fill_fault,
      input refill_valid,
      input refill_leaf
  );

  modport tracker(
      input pend_valid,
      input pend_vaddr,
      input pend_access,
      input pend_priv,
      input pend_sum,
      input pend_mxr,
      input pend_satp,
      input pend_satp_left,
      output fill_valid,
      output fill_paddr,
      output fill_fault,
      output refill_valid,
      output refill_leaf
  );

endinterface

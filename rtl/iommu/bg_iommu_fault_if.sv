// Address channel to fault queue: one record per error transaction.
interface bg_iommu_fault_if;
  import bg_iommu_pkg::*;

  logic          valid;  // written in the take cycle, never refused
  fault_record_t record;

  modport addr(output valid, output record);
  modport faultq(input valid, input record);

endinterface

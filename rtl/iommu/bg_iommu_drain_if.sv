// Command sequencer to address channels: drain of older transactions.
interface bg_iommu_drain_if;

  logic start;  // the core's done for the command's fence, cycle D
  logic old_zero;  // no transaction taken up to D is still open

  modport cmd(output start, input old_zero);
  modport addr(input start, output old_zero);

endinterface

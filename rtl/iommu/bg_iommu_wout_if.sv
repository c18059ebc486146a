// Write address channel to W router: outcome of every AW in AW order.
interface bg_iommu_wout_if;
  import bg_iommu_pkg::*;

  logic                     aw_accept;  // upstream AW handshake, a W burst is owed
  logic                     push;  // outcome known, in AW order
  logic                     drop;  // error AW, its beats are taken and dropped
  logic [AXI_LEN_WIDTH-1:0] len;

  modport addr(output aw_accept, output push, output drop, output len);
  modport wdata(input aw_accept, input push, input drop, input len);

endinterface

// Address channel to response unit: error hand-off and completions.
interface bg_iommu_chan_if #(
    parameter int unsigned ID_WIDTH = 4
);
  import bg_iommu_pkg::*;

  // Error transaction at the head of the output queue, held until err_done
  logic                     err_valid;
  logic [     ID_WIDTH-1:0] err_id;
  logic [AXI_LEN_WIDTH-1:0] err_len;
  logic                     err_done;  // last error beat or error B taken upstream

  // One pulse per transaction whose last R beat or B is taken upstream, error or not
  logic                     complete;

  modport addr(output err_valid, output err_id, output err_len, input err_done, input complete);
  modport resp(input err_valid, input err_id, input err_len, output err_done, output complete);

endinterface

// APB4 protocol assertions on the register port.
module bg_apb_checker #(
    parameter int unsigned ADDR_WIDTH = 12,
    parameter int unsigned DATA_WIDTH = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  ADDR_WIDTH-1:0] paddr,
    input logic [  DATA_WIDTH-1:0] pwdata,
    input logic [DATA_WIDTH/8-1:0] pstrb,
    input logic [             2:0] pprot,
    input logic                    pready,
    input logic [  DATA_WIDTH-1:0] prdata,
    input logic                    pslverr
);

  logic setup;
  logic access;
  logic access_done;

  assign setup       = psel && !penable;
  assign access      = psel && penable;
  assign access_done = access && pready;

  default clocking @(posedge clk);
  endclocking

  // RESET
  block_pready_low_in_reset :
  assert property (disable iff ($time == 0) !rst_n |-> !pready);

  default disable iff (!rst_n || ($time == 0));

  // REQUESTER RULES
  controls_known :
  assert property (!$isunknown({psel, penable}));

  penable_only_when_selected :
  assert property (penable |-> psel);

  access_follows_setup :
  assert property (setup |=> access);

  access_held_until_ready :
  assert property (access && !pready |=> access);

  request_stable_through_access :
  assert property (setup || (access && !pready) |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}));

  enable_drops_after_transfer :
  assert property (access_done |=> !penable);

  // REGISTER PORT RULES
  pready_known :
  assert property (access |-> !$isunknown(pready));

  read_data_known :
  assert property (access_done && !pwrite |-> !$isunknown(prdata));

  pslverr_never_set :
  assert property (!pslverr);

endmodule

// Assertions on the IOMMU register port: APB rules, write side effects and interrupt.
module bg_iommu_regs_checker
  import bg_iommu_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [APB_ADDR_WIDTH-1:0] paddr,
    input logic [APB_DATA_WIDTH-1:0] pwdata,
    input logic                      pready,
    input logic [APB_DATA_WIDTH-1:0] prdata,
    input logic                      pslverr,
    input logic                      closed,
    input logic                      fq_pop,
    input logic                      fq_overflow_clear,
    input logic                      cmd_start,
    input logic                      cmd_busy,
    input logic                      cmd_error,
    input logic [     IRQ_WIDTH-1:0] irq_status,
    input logic [     IRQ_WIDTH-1:0] irq_enable,
    input logic                      irq
);

  logic                      setup;
  logic                      access;
  logic                      write_done;
  logic                      command_write;

  logic                      past_valid_q;
  logic                      past_setup_q;
  logic                      past_waiting_q;  // access phase held by pready low
  logic [APB_ADDR_WIDTH-1:0] past_paddr_q;
  logic                      past_pwrite_q;
  logic [APB_DATA_WIDTH-1:0] past_pwdata_q;
  logic [APB_DATA_WIDTH-1:0] past_prdata_q;
  logic                      past_busy_write_q;
  logic                      past_irq_q;

  assign setup         = psel && !penable;
  assign access        = psel && penable;
  assign write_done    = access && pwrite && pready;
  assign command_write = write_done && ({paddr[APB_ADDR_WIDTH-1:2], 2'b00} == REG_CMD);

  // PREVIOUS CYCLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q      <= 1'b0;
      past_setup_q      <= 1'b0;
      past_waiting_q    <= 1'b0;
      past_paddr_q      <= '0;
      past_pwrite_q     <= 1'b0;
      past_pwdata_q     <= '0;
      past_prdata_q     <= '0;
      past_busy_write_q <= 1'b0;
      past_irq_q        <= 1'b0;
    end else begin
      past_valid_q      <= 1'b1;
      past_setup_q      <= setup;
      past_waiting_q    <= access && !pready;
      past_paddr_q      <= paddr;
      past_pwrite_q     <= pwrite;
      past_pwdata_q     <= pwdata;
      past_prdata_q     <= prdata;
      past_busy_write_q <= command_write && cmd_busy;
      past_irq_q        <= |(irq_status & irq_enable);
    end
  end

`ifdef FORMAL

  // The requester's rules are assumed for a proof of the register file alone.
  always_comb begin
    if (rst_n) begin
      assume (!penable || psel);
      assume (!access || past_setup_q || past_waiting_q);
      assume (!past_valid_q || !(past_setup_q || past_waiting_q) || access);
      assume (!past_valid_q || !access ||
              ((paddr == past_paddr_q) && (pwrite == past_pwrite_q) &&
               (!pwrite || (pwdata == past_pwdata_q))));
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!pslverr);
      assert (pready || closed);
      assert (!(access && closed) || !pready);
      assert (!past_valid_q || past_setup_q || (prdata == past_prdata_q));
      assert (!fq_pop || write_done);
      assert (!fq_overflow_clear || write_done);
      assert (!cmd_start || (write_done && !cmd_busy));
      assert (!past_busy_write_q || cmd_error);
      assert (!past_valid_q || (irq == past_irq_q));
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0));

  // REQUESTER
  master_enable_with_select :
  assert property (penable |-> psel);

  master_access_after_setup :
  assert property (access |-> past_setup_q || past_waiting_q);

  master_setup_then_access :
  assert property (past_valid_q && (past_setup_q || past_waiting_q) |-> access);

  master_stable_in_access :
  assert property (past_valid_q && access |->
      paddr == past_paddr_q && pwrite == past_pwrite_q && (!pwrite || pwdata == past_pwdata_q));

  // RESPONSE
  never_error :
  assert property (!pslverr);

  ready_known :
  assert property (!$isunknown(pready));

  ready_low_only_while_closed :
  assert property (!pready |-> closed);

  wait_while_closed :
  assert property (access && closed |-> !pready);

  // Read data is loaded in the setup phase only, so it holds through every access phase.
  read_data_stable :
  assert property (past_valid_q && !past_setup_q |-> prdata == past_prdata_q);

  // SIDE EFFECTS ONLY AT THE END OF A WRITE
  pop_on_write :
  assert property (fq_pop |-> write_done);

  overflow_clear_on_write :
  assert property (fq_overflow_clear |-> write_done);

  start_on_write_when_idle :
  assert property (cmd_start |-> write_done && !cmd_busy);

  command_while_busy_sets_error :
  assert property (past_busy_write_q |-> cmd_error);

  // INTERRUPT
  irq_from_enabled_status :
  assert property (past_valid_q |-> irq == past_irq_q);

`endif

endmodule

// Flat-port harness around bg_iommu_addr for the unit testbench.
module bg_iommu_addr_tb
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH = 4,
    parameter bit          IS_WRITE = 1'b0,
    parameter int unsigned DEVICE   = 0
) (
    input logic clk,
    input logic rst_n,

    // UPSTREAM ADDRESS
    input  logic                      s_axvalid,
    output logic                      s_axready,
    input  logic [      ID_WIDTH-1:0] s_axid,
    input  logic [DMA_ADDR_WIDTH-1:0] s_axaddr,
    input  logic [ AXI_LEN_WIDTH-1:0] s_axlen,
    input  logic [               2:0] s_axsize,
    input  logic [               1:0] s_axburst,
    input  logic                      s_axlock,
    input  logic [               3:0] s_axcache,
    input  logic [               2:0] s_axprot,
    input  logic [               3:0] s_axqos,

    // DOWNSTREAM ADDRESS
    output logic                      m_axvalid,
    input  logic                      m_axready,
    output logic [      ID_WIDTH-1:0] m_axid,
    output logic [MEM_ADDR_WIDTH-1:0] m_axaddr,
    output logic [ AXI_LEN_WIDTH-1:0] m_axlen,
    output logic [               2:0] m_axsize,
    output logic [               1:0] m_axburst,
    output logic                      m_axlock,
    output logic [               3:0] m_axcache,
    output logic [               2:0] m_axprot,
    output logic [               3:0] m_axqos,

    // CORE PORT
    output logic                   core_req_valid,
    input  logic                   core_req_ready,
    output logic [VADDR_WIDTH-1:0] core_req_vaddr,
    output logic [            1:0] core_req_access,
    output logic [            1:0] core_req_priv,
    output logic                   core_req_sum,
    output logic                   core_req_mxr,
    input  logic                   core_rsp_valid,
    output logic                   core_rsp_ready,
    input  logic [PADDR_WIDTH-1:0] core_rsp_paddr,
    input  logic [            1:0] core_rsp_fault,

    // SETTINGS AND CONTROL
    input logic [1:0] dev_mode,
    input logic       dev_priv_s,
    input logic       dev_sum,
    input logic       closed,

    // RESPONSE UNIT
    output logic                     err_valid,
    output logic [     ID_WIDTH-1:0] err_id,
    output logic [AXI_LEN_WIDTH-1:0] err_len,
    input  logic                     err_done,
    input  logic                     complete,

    // W ROUTER
    output logic                     wout_aw_accept,
    output logic                     wout_push,
    output logic                     wout_drop,
    output logic [AXI_LEN_WIDTH-1:0] wout_len,

    // COMMANDS
    input  logic drain_start,
    output logic old_zero,

    // FAULT QUEUE
    output logic                         fault_valid,
    output logic [      CAUSE_WIDTH-1:0] fault_cause,
    output logic                         fault_device,
    output logic                         fault_write,
    output logic [FQ_ID_FIELD_WIDTH-1:0] fault_id,
    output logic [   DMA_ADDR_WIDTH-1:0] fault_addr,

    output logic open
);

  bg_iommu_chan_if #(.ID_WIDTH(ID_WIDTH)) chan_bus ();
  bg_iommu_wout_if wout_bus ();
  bg_iommu_drain_if drain_bus ();
  bg_iommu_fault_if fault_bus ();

  access_e     core_access;
  priv_e       core_priv;
  dev_config_t dev_config;

  assign dev_config.mode   = dev_mode_e'(dev_mode);
  assign dev_config.priv_s = dev_priv_s;
  assign dev_config.sum    = dev_sum;

  assign core_req_access   = core_access;
  assign core_req_priv     = core_priv;

  assign err_valid         = chan_bus.err_valid;
  assign err_id            = chan_bus.err_id;
  assign err_len           = chan_bus.err_len;
  assign chan_bus.err_done = err_done;
  assign chan_bus.complete = complete;

  assign wout_aw_accept    = wout_bus.aw_accept;
  assign wout_push         = wout_bus.push;
  assign wout_drop         = wout_bus.drop;
  assign wout_len          = wout_bus.len;

  assign drain_bus.start   = drain_start;
  assign old_zero          = drain_bus.old_zero;

  assign fault_valid       = fault_bus.valid;
  assign fault_cause       = fault_bus.record.cause;
  assign fault_device      = fault_bus.record.device;
  assign fault_write       = fault_bus.record.write;
  assign fault_id          = fault_bus.record.id;
  assign fault_addr        = fault_bus.record.addr;

  bg_iommu_addr #(
      .ID_WIDTH(ID_WIDTH),
      .IS_WRITE(IS_WRITE),
      .DEVICE  (DEVICE)
  ) u_addr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axvalid      (s_axvalid),
      .s_axready      (s_axready),
      .s_axid         (s_axid),
      .s_axaddr       (s_axaddr),
      .s_axlen        (s_axlen),
      .s_axsize       (s_axsize),
      .s_axburst      (s_axburst),
      .s_axlock       (s_axlock),
      .s_axcache      (s_axcache),
      .s_axprot       (s_axprot),
      .s_axqos        (s_axqos),
      .m_axvalid      (m_axvalid),
      .m_axready      (m_axready),
      .m_axid         (m_axid),
      .m_axaddr       (m_axaddr),
      .m_axlen        (m_axlen),
      .m_axsize       (m_axsize),
      .m_axburst      (m_axburst),
      .m_axlock       (m_axlock),
      .m_axcache      (m_axcache),
      .m_axprot       (m_axprot),
      .m_axqos        (m_axqos),
      .core_req_valid (core_req_valid),
      .core_req_ready (core_req_ready),
      .core_req_vaddr (core_req_vaddr),
      .core_req_access(core_access),
      .core_req_priv  (core_priv),
      .core_req_sum   (core_req_sum),
      .core_req_mxr   (core_req_mxr),
      .core_rsp_valid (core_rsp_valid),
      .core_rsp_ready (core_rsp_ready),
      .core_rsp_paddr (core_rsp_paddr),
      .core_rsp_fault (fault_e'(core_rsp_fault)),
      .dev_config     (dev_config),
      .closed         (closed),
      .chan           (chan_bus),
      .wout           (wout_bus),
      .drain          (drain_bus),
      .fault          (fault_bus),
      .open           (open)
  );

endmodule

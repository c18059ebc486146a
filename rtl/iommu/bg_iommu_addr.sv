// One upstream address channel: acceptance checks, translation, downstream issue and errors.
module bg_iommu_addr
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
    output logic                      core_req_valid,
    input  logic                      core_req_ready,
    output logic    [VADDR_WIDTH-1:0] core_req_vaddr,
    output access_e                   core_req_access,
    output priv_e                     core_req_priv,
    output logic                      core_req_sum,
    output logic                      core_req_mxr,
    input  logic                      core_rsp_valid,
    output logic                      core_rsp_ready,
    input  logic    [PADDR_WIDTH-1:0] core_rsp_paddr,
    input  fault_e                    core_rsp_fault,

    // SETTINGS AND CONTROL
    input dev_config_t dev_config,
    input logic        closed,

    bg_iommu_chan_if.addr  chan,
    bg_iommu_wout_if.addr  wout,
    bg_iommu_drain_if.addr drain,
    bg_iommu_fault_if.addr fault,

    output logic open
);

  // STUB, replaced by the unit's logic
  assign s_axready = 1'b0;
  assign m_axvalid = 1'b0;
  assign m_axid = '0;
  assign m_axaddr = '0;
  assign m_axlen = '0;
  assign m_axsize = '0;
  assign m_axburst = '0;
  assign m_axlock = '0;
  assign m_axcache = '0;
  assign m_axprot = '0;
  assign m_axqos = '0;
  assign core_req_valid = 1'b0;
  assign core_req_vaddr = '0;
  assign core_req_access = ACCESS_READ;
  assign core_req_priv = PRIV_M;
  assign core_req_sum = 1'b0;
  assign core_req_mxr = 1'b0;
  assign core_rsp_ready = 1'b1;
  assign chan.err_valid = 1'b0;
  assign chan.err_id = '0;
  assign chan.err_len = '0;
  assign wout.aw_accept = 1'b0;
  assign wout.push = 1'b0;
  assign wout.drop = 1'b0;
  assign wout.len = '0;
  assign drain.old_zero = 1'b1;
  assign fault.valid = 1'b0;
  assign fault.record = '0;
  assign open = 1'b0;

endmodule

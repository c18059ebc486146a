// Sv39 IOMMU for the display and camera DMA masters, on the translation block's units.
module bg_iommu_top
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH = 4,
    parameter int unsigned UTLB_ENTRIES = 4,
    parameter int unsigned STLB_SETS = 8,
    parameter int unsigned STLB_WAYS = 4,
    parameter int unsigned WC_ENTRIES = 8,
    parameter int unsigned NUM_WALKERS = NUM_DEVICES
) (
    input logic clk,
    input logic rst_n,

    // REGISTER PORT
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic [APB_DATA_WIDTH-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic                      pready,
    output logic [APB_DATA_WIDTH-1:0] prdata,
    output logic                      pslverr,
    output logic                      irq,

    // DISPLAY UPSTREAM
    input logic s0_axi_arvalid,
    output logic s0_axi_arready,
    input logic [ID_WIDTH-1:0] s0_axi_arid,
    input logic [DMA_ADDR_WIDTH-1:0] s0_axi_araddr,
    input logic [AXI_LEN_WIDTH-1:0] s0_axi_arlen,
    input logic [2:0] s0_axi_arsize,
    input logic [1:0] s0_axi_arburst,
    input logic s0_axi_arlock,
    input logic [3:0] s0_axi_arcache,
    input logic [2:0] s0_axi_arprot,
    input logic [3:0] s0_axi_arqos,
    input logic s0_axi_awvalid,
    output logic s0_axi_awready,
    input logic [ID_WIDTH-1:0] s0_axi_awid,
    input logic [DMA_ADDR_WIDTH-1:0] s0_axi_awaddr,
    input logic [AXI_LEN_WIDTH-1:0] s0_axi_awlen,
    input logic [2:0] s0_axi_awsize,
    input logic [1:0] s0_axi_awburst,
    input logic s0_axi_awlock,
    input logic [3:0] s0_axi_awcache,
    input logic [2:0] s0_axi_awprot,
    input logic [3:0] s0_axi_awqos,
    input logic s0_axi_wvalid,
    output logic s0_axi_wready,
    input logic [DMA_DATA_WIDTH-1:0] s0_axi_wdata,
    input logic [DMA_STRB_WIDTH-1:0] s0_axi_wstrb,
    input logic s0_axi_wlast,
    output logic s0_axi_bvalid,
    input logic s0_axi_bready,
    output logic [ID_WIDTH-1:0] s0_axi_bid,
    output logic [1:0] s0_axi_bresp,
    output logic s0_axi_rvalid,
    input logic s0_axi_rready,
    output logic [ID_WIDTH-1:0] s0_axi_rid,
    output logic [DMA_DATA_WIDTH-1:0] s0_axi_rdata,
    output logic [1:0] s0_axi_rresp,
    output logic s0_axi_rlast,

    // DISPLAY DOWNSTREAM
    output logic m0_axi_arvalid,
    input logic m0_axi_arready,
    output logic [ID_WIDTH-1:0] m0_axi_arid,
    output logic [MEM_ADDR_WIDTH-1:0] m0_axi_araddr,
    output logic [AXI_LEN_WIDTH-1:0] m0_axi_arlen,
    output logic [2:0] m0_axi_arsize,
    output logic [1:0] m0_axi_arburst,
    output logic m0_axi_arlock,
    output logic [3:0] m0_axi_arcache,
    output logic [2:0] m0_axi_arprot,
    output logic [3:0] m0_axi_arqos,
    output logic m0_axi_awvalid,
    input logic m0_axi_awready,
    output logic [ID_WIDTH-1:0] m0_axi_awid,
    output logic [MEM_ADDR_WIDTH-1:0] m0_axi_awaddr,
    output logic [AXI_LEN_WIDTH-1:0] m0_axi_awlen,
    output logic [2:0] m0_axi_awsize,
    output logic [1:0] m0_axi_awburst,
    output logic m0_axi_awlock,
    output logic [3:0] m0_axi_awcache,
    output logic [2:0] m0_axi_awprot,
    output logic [3:0] m0_axi_awqos,
    output logic m0_axi_wvalid,
    input logic m0_axi_wready,
    output logic [DMA_DATA_WIDTH-1:0] m0_axi_wdata,
    output logic [DMA_STRB_WIDTH-1:0] m0_axi_wstrb,
    output logic m0_axi_wlast,
    input logic m0_axi_bvalid,
    output logic m0_axi_bready,
    input logic [ID_WIDTH-1:0] m0_axi_bid,
    input logic [1:0] m0_axi_bresp,
    input logic m0_axi_rvalid,
    output logic m0_axi_rready,
    input logic [ID_WIDTH-1:0] m0_axi_rid,
    input logic [DMA_DATA_WIDTH-1:0] m0_axi_rdata,
    input logic [1:0] m0_axi_rresp,
    input logic m0_axi_rlast,

    // CAMERA UPSTREAM
    input logic s1_axi_arvalid,
    output logic s1_axi_arready,
    input logic [ID_WIDTH-1:0] s1_axi_arid,
    input logic [DMA_ADDR_WIDTH-1:0] s1_axi_araddr,
    input logic [AXI_LEN_WIDTH-1:0] s1_axi_arlen,
    input logic [2:0] s1_axi_arsize,
    input logic [1:0] s1_axi_arburst,
    input logic s1_axi_arlock,
    input logic [3:0] s1_axi_arcache,
    input logic [2:0] s1_axi_arprot,
    input logic [3:0] s1_axi_arqos,
    input logic s1_axi_awvalid,
    output logic s1_axi_awready,
    input logic [ID_WIDTH-1:0] s1_axi_awid,
    input logic [DMA_ADDR_WIDTH-1:0] s1_axi_awaddr,
    input logic [AXI_LEN_WIDTH-1:0] s1_axi_awlen,
    input logic [2:0] s1_axi_awsize,
    input logic [1:0] s1_axi_awburst,
    input logic s1_axi_awlock,
    input logic [3:0] s1_axi_awcache,
    input logic [2:0] s1_axi_awprot,
    input logic [3:0] s1_axi_awqos,
    input logic s1_axi_wvalid,
    output logic s1_axi_wready,
    input logic [DMA_DATA_WIDTH-1:0] s1_axi_wdata,
    input logic [DMA_STRB_WIDTH-1:0] s1_axi_wstrb,
    input logic s1_axi_wlast,
    output logic s1_axi_bvalid,
    input logic s1_axi_bready,
    output logic [ID_WIDTH-1:0] s1_axi_bid,
    output logic [1:0] s1_axi_bresp,
    output logic s1_axi_rvalid,
    input logic s1_axi_rready,
    output logic [ID_WIDTH-1:0] s1_axi_rid,
    output logic [DMA_DATA_WIDTH-1:0] s1_axi_rdata,
    output logic [1:0] s1_axi_rresp,
    output logic s1_axi_rlast,

    // CAMERA DOWNSTREAM
    output logic m1_axi_arvalid,
    input logic m1_axi_arready,
    output logic [ID_WIDTH-1:0] m1_axi_arid,
    output logic [MEM_ADDR_WIDTH-1:0] m1_axi_araddr,
    output logic [AXI_LEN_WIDTH-1:0] m1_axi_arlen,
    output logic [2:0] m1_axi_arsize,
    output logic [1:0] m1_axi_arburst,
    output logic m1_axi_arlock,
    output logic [3:0] m1_axi_arcache,
    output logic [2:0] m1_axi_arprot,
    output logic [3:0] m1_axi_arqos,
    output logic m1_axi_awvalid,
    input logic m1_axi_awready,
    output logic [ID_WIDTH-1:0] m1_axi_awid,
    output logic [MEM_ADDR_WIDTH-1:0] m1_axi_awaddr,
    output logic [AXI_LEN_WIDTH-1:0] m1_axi_awlen,
    output logic [2:0] m1_axi_awsize,
    output logic [1:0] m1_axi_awburst,
    output logic m1_axi_awlock,
    output logic [3:0] m1_axi_awcache,
    output logic [2:0] m1_axi_awprot,
    output logic [3:0] m1_axi_awqos,
    output logic m1_axi_wvalid,
    input logic m1_axi_wready,
    output logic [DMA_DATA_WIDTH-1:0] m1_axi_wdata,
    output logic [DMA_STRB_WIDTH-1:0] m1_axi_wstrb,
    output logic m1_axi_wlast,
    input logic m1_axi_bvalid,
    output logic m1_axi_bready,
    input logic [ID_WIDTH-1:0] m1_axi_bid,
    input logic [1:0] m1_axi_bresp,
    input logic m1_axi_rvalid,
    output logic m1_axi_rready,
    input logic [ID_WIDTH-1:0] m1_axi_rid,
    input logic [DMA_DATA_WIDTH-1:0] m1_axi_rdata,
    input logic [1:0] m1_axi_rresp,
    input logic m1_axi_rlast,

    // PTE READS
    output logic                      pte_axi_arvalid,
    input  logic                      pte_axi_arready,
    output logic [  AXI_ID_WIDTH-1:0] pte_axi_arid,
    output logic [AXI_ADDR_WIDTH-1:0] pte_axi_araddr,
    output logic [               7:0] pte_axi_arlen,
    output logic [               2:0] pte_axi_arsize,
    output logic [               1:0] pte_axi_arburst,
    output logic                      pte_axi_arlock,
    output logic [               3:0] pte_axi_arcache,
    output logic [               2:0] pte_axi_arprot,
    input  logic                      pte_axi_rvalid,
    output logic                      pte_axi_rready,
    input  logic [  AXI_ID_WIDTH-1:0] pte_axi_rid,
    input  logic [AXI_DATA_WIDTH-1:0] pte_axi_rdata,
    input  logic [               1:0] pte_axi_rresp,
    input  logic                      pte_axi_rlast,

    // Q-CHANNEL
    input  logic qreq_n,
    output logic qaccept_n,
    output logic qdeny,
    output logic qactive
);

  // INTERFACES BETWEEN UNITS
  bg_slot_if slot_bus[NUM_PORTS] ();
  bg_lookup_if lookup_bus ();
  bg_wc_probe_if wc_probe_bus ();
  bg_walk_if walk_bus[NUM_WALKERS] ();
  bg_install_if install_bus[NUM_WALKERS] ();
  bg_axi_rd_if axi_bus[NUM_WALKERS] ();
  bg_inval_if inval_bus ();
  bg_iommu_chan_if #(.ID_WIDTH(ID_WIDTH)) chan_bus[NUM_CHANNELS] ();
  bg_iommu_wout_if wout_bus[NUM_CHANNELS] ();
  bg_iommu_drain_if drain_bus[NUM_CHANNELS] ();
  bg_iommu_fault_if fault_bus[NUM_CHANNELS] ();

  // CORE PORTS, ONE PER CHANNEL
  logic          [  NUM_CHANNELS-1:0]                  core_req_valid;
  logic          [  NUM_CHANNELS-1:0]                  core_req_ready;
  logic          [  NUM_CHANNELS-1:0][VADDR_WIDTH-1:0] core_req_vaddr;
  access_e                                             core_req_access     [NUM_CHANNELS];
  priv_e                                               core_req_priv       [NUM_CHANNELS];
  logic          [  NUM_CHANNELS-1:0]                  core_req_sum;
  logic          [  NUM_CHANNELS-1:0]                  core_req_mxr;
  logic          [  NUM_CHANNELS-1:0]                  core_rsp_valid;
  logic          [  NUM_CHANNELS-1:0]                  core_rsp_ready;
  logic          [  NUM_CHANNELS-1:0][PADDR_WIDTH-1:0] core_rsp_paddr;
  logic          [  NUM_CHANNELS-1:0][            1:0] core_rsp_fault_bits;
  fault_e                                              core_rsp_fault      [NUM_CHANNELS];

  // DEVICE SETTINGS
  dev_config_t   [   NUM_DEVICES-1:0]                  dev_config;
  satp_t         [   NUM_DEVICES-1:0]                  dev_satp;
  logic          [   NUM_DEVICES-1:0]                  dev_busy;

  // CORE STATUS
  logic                                                ports_closed;
  logic                                                wake_clear;
  logic                                                quiescent;
  logic                                                activity;
  logic          [     NUM_PORTS-1:0]                  port_empty;
  logic          [     NUM_PORTS-1:0]                  port_fence_hold;
  logic          [   NUM_WALKERS-1:0]                  walker_busy;
  logic          [   NUM_WALKERS-1:0]                  walker_stale;
  logic                                                stlb_busy;
  logic                                                fence_idle;

  // COMMANDS AND FENCE
  logic                                                cmd_start;
  logic                                                cmd_use_vaddr;
  logic          [   VADDR_WIDTH-1:0]                  cmd_vaddr;
  logic                                                cmd_use_pscid;
  logic          [    ASID_WIDTH-1:0]                  cmd_pscid;
  logic                                                cmd_busy;
  logic                                                cmd_done;
  logic          [     NUM_HARTS-1:0]                  fence_valid;
  logic          [     NUM_HARTS-1:0]                  fence_ready;
  logic          [     NUM_HARTS-1:0]                  fence_use_vaddr;
  logic          [     NUM_HARTS-1:0][VADDR_WIDTH-1:0] fence_vaddr;
  logic          [     NUM_HARTS-1:0]                  fence_use_asid;
  logic          [     NUM_HARTS-1:0][ ASID_WIDTH-1:0] fence_asid;
  logic          [     NUM_HARTS-1:0]                  fence_done;

  // FAULT QUEUE
  logic                                                fq_pop;
  logic                                                fq_overflow_clear;
  logic                                                fq_head_valid;
  fault_record_t                                       fq_head;
  logic          [FQ_COUNT_WIDTH-1:0]                  fq_count;
  logic                                                fq_overflow;

  // CHANNEL STATUS
  logic          [  NUM_CHANNELS-1:0]                  channel_open;
  logic          [   NUM_DEVICES-1:0]                  w_owed;
  logic          [   NUM_DEVICES-1:0]                  drop_done;

  // Handshake outputs before the reset gate
  logic          [  NUM_CHANNELS-1:0]                  channel_axready;
  logic          [  NUM_CHANNELS-1:0]                  channel_axvalid;
  logic          [   NUM_DEVICES-1:0]                  device_wready;
  logic          [   NUM_DEVICES-1:0]                  device_wvalid;
  logic          [   NUM_DEVICES-1:0]                  device_rvalid;
  logic          [   NUM_DEVICES-1:0]                  device_rready;
  logic          [   NUM_DEVICES-1:0]                  device_bvalid;
  logic          [   NUM_DEVICES-1:0]                  device_bready;
  logic                                                register_pready;
  logic                                                axi_arvalid;
  logic                                                axi_rready;
  logic          [     NUM_PORTS-1:0]                  port_req_ready;
  logic          [     NUM_PORTS-1:0]                  port_rsp_valid;

  // ADDRESS CHANNELS
  // Channel n is core port n: display AR, display AW, camera AR, camera AW.
  bg_iommu_addr #(
      .ID_WIDTH(ID_WIDTH),
      .IS_WRITE(1'b0),
      .DEVICE  (0)
  ) u_display_ar (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axvalid      (s0_axi_arvalid),
      .s_axready      (channel_axready[0]),
      .s_axid         (s0_axi_arid),
      .s_axaddr       (s0_axi_araddr),
      .s_axlen        (s0_axi_arlen),
      .s_axsize       (s0_axi_arsize),
      .s_axburst      (s0_axi_arburst),
      .s_axlock       (s0_axi_arlock),
      .s_axcache      (s0_axi_arcache),
      .s_axprot       (s0_axi_arprot),
      .s_axqos        (s0_axi_arqos),
      .m_axvalid      (channel_axvalid[0]),
      .m_axready      (m0_axi_arready),
      .m_axid         (m0_axi_arid),
      .m_axaddr       (m0_axi_araddr),
      .m_axlen        (m0_axi_arlen),
      .m_axsize       (m0_axi_arsize),
      .m_axburst      (m0_axi_arburst),
      .m_axlock       (m0_axi_arlock),
      .m_axcache      (m0_axi_arcache),
      .m_axprot       (m0_axi_arprot),
      .m_axqos        (m0_axi_arqos),
      .core_req_valid (core_req_valid[0]),
      .core_req_ready (core_req_ready[0]),
      .core_req_vaddr (core_req_vaddr[0]),
      .core_req_access(core_req_access[0]),
      .core_req_priv  (core_req_priv[0]),
      .core_req_sum   (core_req_sum[0]),
      .core_req_mxr   (core_req_mxr[0]),
      .core_rsp_valid (core_rsp_valid[0]),
      .core_rsp_ready (core_rsp_ready[0]),
      .core_rsp_paddr (core_rsp_paddr[0]),
      .core_rsp_fault (core_rsp_fault[0]),
      .dev_config     (dev_config[0]),
      .closed         (ports_closed),
      .chan           (chan_bus[0]),
      .wout           (wout_bus[0]),
      .drain          (drain_bus[0]),
      .fault          (fault_bus[0]),
      .open           (channel_open[0])
  );

  bg_iommu_addr #(
      .ID_WIDTH(ID_WIDTH),
      .IS_WRITE(1'b1),
      .DEVICE  (0)
  ) u_display_aw (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axvalid      (s0_axi_awvalid),
      .s_axready      (channel_axready[1]),
      .s_axid         (s0_axi_awid),
      .s_axaddr       (s0_axi_awaddr),
      .s_axlen        (s0_axi_awlen),
      .s_axsize       (s0_axi_awsize),
      .s_axburst      (s0_axi_awburst),
      .s_axlock       (s0_axi_awlock),
      .s_axcache      (s0_axi_awcache),
      .s_axprot       (s0_axi_awprot),
      .s_axqos        (s0_axi_awqos),
      .m_axvalid      (channel_axvalid[1]),
      .m_axready      (m0_axi_awready),
      .m_axid         (m0_axi_awid),
      .m_axaddr       (m0_axi_awaddr),
      .m_axlen        (m0_axi_awlen),
      .m_axsize       (m0_axi_awsize),
      .m_axburst      (m0_axi_awburst),
      .m_axlock       (m0_axi_awlock),
      .m_axcache      (m0_axi_awcache),
      .m_axprot       (m0_axi_awprot),
      .m_axqos        (m0_axi_awqos),
      .core_req_valid (core_req_valid[1]),
      .core_req_ready (core_req_ready[1]),
      .core_req_vaddr (core_req_vaddr[1]),
      .core_req_access(core_req_access[1]),
      .core_req_priv  (core_req_priv[1]),
      .core_req_sum   (core_req_sum[1]),
      .core_req_mxr   (core_req_mxr[1]),
      .core_rsp_valid (core_rsp_valid[1]),
      .core_rsp_ready (core_rsp_ready[1]),
      .core_rsp_paddr (core_rsp_paddr[1]),
      .core_rsp_fault (core_rsp_fault[1]),
      .dev_config     (dev_config[0]),
      .closed         (ports_closed),
      .chan           (chan_bus[1]),
      .wout           (wout_bus[1]),
      .drain          (drain_bus[1]),
      .fault          (fault_bus[1]),
      .open           (channel_open[1])
  );

  bg_iommu_addr #(
      .ID_WIDTH(ID_WIDTH),
      .IS_WRITE(1'b0),
      .DEVICE  (1)
  ) u_camera_ar (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axvalid      (s1_axi_arvalid),
      .s_axready      (channel_axready[2]),
      .s_axid         (s1_axi_arid),
      .s_axaddr       (s1_axi_araddr),
      .s_axlen        (s1_axi_arlen),
      .s_axsize       (s1_axi_arsize),
      .s_axburst      (s1_axi_arburst),
      .s_axlock       (s1_axi_arlock),
      .s_axcache      (s1_axi_arcache),
      .s_axprot       (s1_axi_arprot),
      .s_axqos        (s1_axi_arqos),
      .m_axvalid      (channel_axvalid[2]),
      .m_axready      (m1_axi_arready),
      .m_axid         (m1_axi_arid),
      .m_axaddr       (m1_axi_araddr),
      .m_axlen        (m1_axi_arlen),
      .m_axsize       (m1_axi_arsize),
      .m_axburst      (m1_axi_arburst),
      .m_axlock       (m1_axi_arlock),
      .m_axcache      (m1_axi_arcache),
      .m_axprot       (m1_axi_arprot),
      .m_axqos        (m1_axi_arqos),
      .core_req_valid (core_req_valid[2]),
      .core_req_ready (core_req_ready[2]),
      .core_req_vaddr (core_req_vaddr[2]),
      .core_req_access(core_req_access[2]),
      .core_req_priv  (core_req_priv[2]),
      .core_req_sum   (core_req_sum[2]),
      .core_req_mxr   (core_req_mxr[2]),
      .core_rsp_valid (core_rsp_valid[2]),
      .core_rsp_ready (core_rsp_ready[2]),
      .core_rsp_paddr (core_rsp_paddr[2]),
      .core_rsp_fault (core_rsp_fault[2]),
      .dev_config     (dev_config[1]),
      .closed         (ports_closed),
      .chan           (chan_bus[2]),
      .wout           (wout_bus[2]),
      .drain          (drain_bus[2]),
      .fault          (fault_bus[2]),
      .open           (channel_open[2])
  );

  bg_iommu_addr #(
      .ID_WIDTH(ID_WIDTH),
      .IS_WRITE(1'b1),
      .DEVICE  (1)
  ) u_camera_aw (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axvalid      (s1_axi_awvalid),
      .s_axready      (channel_axready[3]),
      .s_axid         (s1_axi_awid),
      .s_axaddr       (s1_axi_awaddr),
      .s_axlen        (s1_axi_awlen),
      .s_axsize       (s1_axi_awsize),
      .s_axburst      (s1_axi_awburst),
      .s_axlock       (s1_axi_awlock),
      .s_axcache      (s1_axi_awcache),
      .s_axprot       (s1_axi_awprot),
      .s_axqos        (s1_axi_awqos),
      .m_axvalid      (channel_axvalid[3]),
      .m_axready      (m1_axi_awready),
      .m_axid         (m1_axi_awid),
      .m_axaddr       (m1_axi_awaddr),
      .m_axlen        (m1_axi_awlen),
      .m_axsize       (m1_axi_awsize),
      .m_axburst      (m1_axi_awburst),
      .m_axlock       (m1_axi_awlock),
      .m_axcache      (m1_axi_awcache),
      .m_axprot       (m1_axi_awprot),
      .m_axqos        (m1_axi_awqos),
      .core_req_valid (core_req_valid[3]),
      .core_req_ready (core_req_ready[3]),
      .core_req_vaddr (core_req_vaddr[3]),
      .core_req_access(core_req_access[3]),
      .core_req_priv  (core_req_priv[3]),
      .core_req_sum   (core_req_sum[3]),
      .core_req_mxr   (core_req_mxr[3]),
      .core_rsp_valid (core_rsp_valid[3]),
      .core_rsp_ready (core_rsp_ready[3]),
      .core_rsp_paddr (core_rsp_paddr[3]),
      .core_rsp_fault (core_rsp_fault[3]),
      .dev_config     (dev_config[1]),
      .closed         (ports_closed),
      .chan           (chan_bus[3]),
      .wout           (wout_bus[3]),
      .drain          (drain_bus[3]),
      .fault          (fault_bus[3]),
      .open           (channel_open[3])
  );

  // W ROUTERS
  bg_iommu_wdata u_display_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wvalid (s0_axi_wvalid),
      .s_wready (device_wready[0]),
      .s_wdata  (s0_axi_wdata),
      .s_wstrb  (s0_axi_wstrb),
      .s_wlast  (s0_axi_wlast),
      .m_wvalid (device_wvalid[0]),
      .m_wready (m0_axi_wready),
      .m_wdata  (m0_axi_wdata),
      .m_wstrb  (m0_axi_wstrb),
      .m_wlast  (m0_axi_wlast),
      .wout     (wout_bus[1]),
      .drop_done(drop_done[0]),
      .owed     (w_owed[0])
  );

  bg_iommu_wdata u_camera_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wvalid (s1_axi_wvalid),
      .s_wready (device_wready[1]),
      .s_wdata  (s1_axi_wdata),
      .s_wstrb  (s1_axi_wstrb),
      .s_wlast  (s1_axi_wlast),
      .m_wvalid (device_wvalid[1]),
      .m_wready (m1_axi_wready),
      .m_wdata  (m1_axi_wdata),
      .m_wstrb  (m1_axi_wstrb),
      .m_wlast  (m1_axi_wlast),
      .wout     (wout_bus[3]),
      .drop_done(drop_done[1]),
      .owed     (w_owed[1])
  );

  // RESPONSES
  bg_iommu_resp #(
      .ID_WIDTH(ID_WIDTH)
  ) u_display_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_rvalid (m0_axi_rvalid),
      .m_rready (device_rready[0]),
      .m_rid    (m0_axi_rid),
      .m_rdata  (m0_axi_rdata),
      .m_rresp  (m0_axi_rresp),
      .m_rlast  (m0_axi_rlast),
      .s_rvalid (device_rvalid[0]),
      .s_rready (s0_axi_rready),
      .s_rid    (s0_axi_rid),
      .s_rdata  (s0_axi_rdata),
      .s_rresp  (s0_axi_rresp),
      .s_rlast  (s0_axi_rlast),
      .m_bvalid (m0_axi_bvalid),
      .m_bready (device_bready[0]),
      .m_bid    (m0_axi_bid),
      .m_bresp  (m0_axi_bresp),
      .s_bvalid (device_bvalid[0]),
      .s_bready (s0_axi_bready),
      .s_bid    (s0_axi_bid),
      .s_bresp  (s0_axi_bresp),
      .rd       (chan_bus[0]),
      .wr       (chan_bus[1]),
      .drop_done(drop_done[0])
  );

  bg_iommu_resp #(
      .ID_WIDTH(ID_WIDTH)
  ) u_camera_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_rvalid (m1_axi_rvalid),
      .m_rready (device_rready[1]),
      .m_rid    (m1_axi_rid),
      .m_rdata  (m1_axi_rdata),
      .m_rresp  (m1_axi_rresp),
      .m_rlast  (m1_axi_rlast),
      .s_rvalid (device_rvalid[1]),
      .s_rready (s1_axi_rready),
      .s_rid    (s1_axi_rid),
      .s_rdata  (s1_axi_rdata),
      .s_rresp  (s1_axi_rresp),
      .s_rlast  (s1_axi_rlast),
      .m_bvalid (m1_axi_bvalid),
      .m_bready (device_bready[1]),
      .m_bid    (m1_axi_bid),
      .m_bresp  (m1_axi_bresp),
      .s_bvalid (device_bvalid[1]),
      .s_bready (s1_axi_bready),
      .s_bid    (s1_axi_bid),
      .s_bresp  (s1_axi_bresp),
      .rd       (chan_bus[2]),
      .wr       (chan_bus[3]),
      .drop_done(drop_done[1])
  );

  // TRANSLATION CORE
  // The translation block's own units, with walker d tied to the ports of device d.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign core_rsp_fault[port] = fault_e'(core_rsp_fault_bits[port]);

    bg_port #(
        .UTLB_ENTRIES(UTLB_ENTRIES),
        .PORT_INDEX  (port)
    ) u_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .req_valid (core_req_valid[port]),
        .req_ready (port_req_ready[port]),
        .req_vaddr (core_req_vaddr[port]),
        .req_access(core_req_access[port]),
        .req_priv  (core_req_priv[port]),
        .req_sum   (core_req_sum[port]),
        .req_mxr   (core_req_mxr[port]),
        .rsp_valid (port_rsp_valid[port]),
        .rsp_ready (core_rsp_ready[port]),
        .rsp_paddr (core_rsp_paddr[port]),
        .rsp_fault (core_rsp_fault_bits[port]),
        .satp      (dev_satp[port/2]),
        .closed    (ports_closed),
        .slot      (slot_bus[port]),
        .inval     (inval_bus),
        .empty     (port_empty[port]),
        .fence_hold(port_fence_hold[port])
    );

    // The core's handshakes stay inside the block, so they need no reset gate.
    assign core_req_ready[port] = port_req_ready[port];
    assign core_rsp_valid[port] = port_rsp_valid[port];
  end

  bg_miss_tracker #(
      .NUM_WALKERS    (NUM_WALKERS),
      .WALKER_PER_HART(1'b1)
  ) u_miss_tracker (
      .clk     (clk),
      .rst_n   (rst_n),
      .satp    (dev_satp),
      .slot    (slot_bus),
      .lookup  (lookup_bus),
      .wc_probe(wc_probe_bus),
      .walk    (walk_bus),
      .inval   (inval_bus)
  );

  bg_stlb #(
      .SETS       (STLB_SETS),
      .WAYS       (STLB_WAYS),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_stlb (
      .clk    (clk),
      .rst_n  (rst_n),
      .lookup (lookup_bus),
      .install(install_bus),
      .inval  (inval_bus),
      .busy   (stlb_busy)
  );

  bg_walk_cache #(
      .ENTRIES    (WC_ENTRIES),
      .NUM_WALKERS(NUM_WALKERS)
  ) u_walk_cache (
      .clk    (clk),
      .rst_n  (rst_n),
      .probe  (wc_probe_bus),
      .install(install_bus),
      .inval  (inval_bus)
  );

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_walker
    bg_ptw #(
        .WALKER_INDEX(walker)
    ) u_ptw (
        .clk    (clk),
        .rst_n  (rst_n),
        .walk   (walk_bus[walker]),
        .install(install_bus[walker]),
        .axi    (axi_bus[walker]),
        .inval  (inval_bus)
    );

    assign walker_busy[walker]  = walk_bus[walker].busy;
    assign walker_stale[walker] = walk_bus[walker].stale;
  end

  bg_axi_rd #(
      .NUM_WALKERS(NUM_WALKERS)
  ) u_axi_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .walker       (axi_bus),
      .m_axi_arvalid(axi_arvalid),
      .m_axi_arready(pte_axi_arready),
      .m_axi_arid   (pte_axi_arid),
      .m_axi_araddr (pte_axi_araddr),
      .m_axi_arlen  (pte_axi_arlen),
      .m_axi_arsize (pte_axi_arsize),
      .m_axi_arburst(pte_axi_arburst),
      .m_axi_arlock (pte_axi_arlock),
      .m_axi_arcache(pte_axi_arcache),
      .m_axi_arprot (pte_axi_arprot),
      .m_axi_rvalid (pte_axi_rvalid),
      .m_axi_rready (axi_rready),
      .m_axi_rid    (pte_axi_rid),
      .m_axi_rdata  (pte_axi_rdata),
      .m_axi_rresp  (pte_axi_rresp),
      .m_axi_rlast  (pte_axi_rlast)
  );

  // Commands use the first fence port, and a fence takes effect for both devices.
  bg_fence u_fence (
      .clk            (clk),
      .rst_n          (rst_n),
      .fence_valid    (fence_valid),
      .fence_ready    (fence_ready),
      .fence_use_vaddr(fence_use_vaddr),
      .fence_vaddr    (fence_vaddr),
      .fence_use_asid (fence_use_asid),
      .fence_asid     (fence_asid),
      .fence_done     (fence_done),
      .closed         (ports_closed),
      .hold           (|port_fence_hold),
      .stale_walk     (|walker_stale),
      .wake_clear     (wake_clear),
      .inval          (inval_bus),
      .idle           (fence_idle)
  );

  // COMMANDS
  bg_iommu_cmd u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (cmd_start),
      .use_vaddr      (cmd_use_vaddr),
      .vaddr          (cmd_vaddr),
      .use_pscid      (cmd_use_pscid),
      .pscid          (cmd_pscid),
      .fence_valid    (fence_valid[0]),
      .fence_ready    (fence_ready[0]),
      .fence_use_vaddr(fence_use_vaddr[0]),
      .fence_vaddr    (fence_vaddr[0]),
      .fence_use_asid (fence_use_asid[0]),
      .fence_asid     (fence_asid[0]),
      .fence_done     (fence_done[0]),
      .drain          (drain_bus),
      .busy           (cmd_busy),
      .done           (cmd_done)
  );

  // The second fence port, and the W outcome of each AR channel, are left unused.
  logic unused_outputs;
  assign unused_outputs = fence_ready[1] || fence_done[1] || wout_bus[0].aw_accept ||
      wout_bus[0].push || wout_bus[0].drop || (|wout_bus[0].len) || wout_bus[2].aw_accept ||
      wout_bus[2].push || wout_bus[2].drop || (|wout_bus[2].len);

  assign fence_valid[1] = 1'b0;
  assign fence_use_vaddr[1] = 1'b0;
  assign fence_vaddr[1] = '0;
  assign fence_use_asid[1] = 1'b0;
  assign fence_asid[1] = '0;

  // REGISTERS AND FAULT QUEUE
  bg_iommu_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (register_pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .closed           (ports_closed),
      .dev_config       (dev_config),
      .dev_satp         (dev_satp),
      .dev_busy         (dev_busy),
      .fq_head_valid    (fq_head_valid),
      .fq_head          (fq_head),
      .fq_count         (fq_count),
      .fq_overflow      (fq_overflow),
      .fq_pop           (fq_pop),
      .fq_overflow_clear(fq_overflow_clear),
      .cmd_start        (cmd_start),
      .cmd_use_vaddr    (cmd_use_vaddr),
      .cmd_vaddr        (cmd_vaddr),
      .cmd_use_pscid    (cmd_use_pscid),
      .cmd_pscid        (cmd_pscid),
      .cmd_busy         (cmd_busy),
      .cmd_done         (cmd_done),
      .irq              (irq)
  );

  bg_iommu_faultq #(
      .DEPTH(FAULT_QUEUE_DEPTH)
  ) u_faultq (
      .clk           (clk),
      .rst_n         (rst_n),
      .fault         (fault_bus),
      .pop           (fq_pop),
      .overflow_clear(fq_overflow_clear),
      .head_valid    (fq_head_valid),
      .head          (fq_head),
      .count         (fq_count),
      .overflow      (fq_overflow)
  );

  for (genvar device = 0; device < NUM_DEVICES; device++) begin : g_device_busy
    assign dev_busy[device] = channel_open[2*device] || channel_open[2*device+1];
  end

  // RESET GATE
  // Every handshake output comes from a flop that takes the reset one edge late, so the gate keeps
  // it low in every cycle with rst_n low, the first one included.
  assign s0_axi_arready = channel_axready[0] && rst_n;
  assign s0_axi_awready = channel_axready[1] && rst_n;
  assign s1_axi_arready = channel_axready[2] && rst_n;
  assign s1_axi_awready = channel_axready[3] && rst_n;
  assign m0_axi_arvalid = channel_axvalid[0] && rst_n;
  assign m0_axi_awvalid = channel_axvalid[1] && rst_n;
  assign m1_axi_arvalid = channel_axvalid[2] && rst_n;
  assign m1_axi_awvalid = channel_axvalid[3] && rst_n;
  assign s0_axi_wready = device_wready[0] && rst_n;
  assign s1_axi_wready = device_wready[1] && rst_n;
  assign m0_axi_wvalid = device_wvalid[0] && rst_n;
  assign m1_axi_wvalid = device_wvalid[1] && rst_n;
  assign s0_axi_rvalid = device_rvalid[0] && rst_n;
  assign s1_axi_rvalid = device_rvalid[1] && rst_n;
  assign m0_axi_rready = device_rready[0] && rst_n;
  assign m1_axi_rready = device_rready[1] && rst_n;
  assign s0_axi_bvalid = device_bvalid[0] && rst_n;
  assign s1_axi_bvalid = device_bvalid[1] && rst_n;
  assign m0_axi_bready = device_bready[0] && rst_n;
  assign m1_axi_bready = device_bready[1] && rst_n;
  assign pready = register_pready && rst_n;
  assign pte_axi_arvalid = axi_arvalid && rst_n;
  assign pte_axi_rready = axi_rready && rst_n;

  // Q-CHANNEL
  assign activity = s0_axi_arvalid || s0_axi_awvalid || s0_axi_wvalid || s1_axi_arvalid ||
      s1_axi_awvalid || s1_axi_wvalid || psel;

  assign quiescent = !activity && !(|channel_open) && !(|w_owed) && !cmd_busy && (&port_empty) &&
      !(|walker_busy) && !stlb_busy && fence_idle;

  bg_qchannel u_qchannel (
      .clk       (clk),
      .rst_n     (rst_n),
      .qreq_n    (qreq_n),
      .qaccept_n (qaccept_n),
      .qdeny     (qdeny),
      .qactive   (qactive),
      .quiescent (quiescent),
      .activity  (activity),
      .closed    (ports_closed),
      .wake_clear(wake_clear)
  );

endmodule

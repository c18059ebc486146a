// One read channel with a free upstream master, core port, downstream subordinate and command.
module bg_iommu_channel_formal
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH   = 1,
    parameter int unsigned OPEN_BOUND = 4,
    parameter int unsigned MAX_LEN    = 1,
    parameter int unsigned PPN_BITS   = 2,
    parameter int unsigned DATA_BITS  = 2,
    parameter int unsigned LEN_BITS   = $clog2(MAX_LEN + 1),

    // Response bound, in cycles not blocked by a neighbour
    parameter bit          CHECK_BOUND = 1'b0,
    parameter int unsigned STEP_BASE   = 3
) (
    input logic clk,
    input logic rst_n,

    // UPSTREAM MASTER
    input logic                     ar_valid,
    input logic [     ID_WIDTH-1:0] ar_id,
    input logic [PAGE_4K_WIDTH-1:0] ar_offset,
    input logic [     LEN_BITS-1:0] ar_len,
    input logic [              2:0] ar_size,
    input logic [              1:0] ar_burst,
    input logic [              2:0] ar_prot,
    input logic                     r_ready,
    input logic [              1:0] mode,
    input logic                     priv_s,
    input logic                     sum,
    input logic                     closed,

    // CORE
    input logic                req_ready,
    input logic                rsp_valid,
    input logic [PPN_BITS-1:0] rsp_ppn,
    input logic [         1:0] rsp_fault,
    input logic                rsp_stale,

    // DOWNSTREAM SUBORDINATE
    input logic                 down_ar_ready,
    input logic                 down_r_valid,
    input logic [ ID_WIDTH-1:0] down_r_id,
    input logic [          1:0] down_r_resp,
    input logic [DATA_BITS-1:0] down_r_data,

    // COMMAND
    input logic fence_accept,
    input logic drain_start
);

  localparam int unsigned NUM_IDS = 2 ** ID_WIDTH;
  localparam int unsigned OPEN_WIDTH = $clog2(OPEN_BOUND + 1);
  localparam int unsigned CORE_DEPTH = 2;

  typedef enum logic [1:0] {
    COMMAND_IDLE     = 2'd0,
    COMMAND_FENCE    = 2'd1,  // fence accepted, core not done
    COMMAND_DRAINING = 2'd2   // after cycle D, older transactions open
  } command_state_e;

  bg_iommu_chan_if #(.ID_WIDTH(ID_WIDTH)) rd_bus ();
  bg_iommu_chan_if #(.ID_WIDTH(ID_WIDTH)) wr_bus ();
  bg_iommu_wout_if wout_bus ();
  bg_iommu_drain_if drain_bus ();
  bg_iommu_fault_if fault_bus ();

  // UNIT PORTS
  logic                             s_axready;
  logic                             m_axvalid;
  logic                             m_axready;
  logic        [      ID_WIDTH-1:0] m_axid;
  logic        [MEM_ADDR_WIDTH-1:0] m_axaddr;
  logic        [ AXI_LEN_WIDTH-1:0] m_axlen;
  logic        [               2:0] m_axsize;
  logic        [               1:0] m_axburst;
  logic                             m_axlock;
  logic        [               3:0] m_axcache;
  logic        [               2:0] m_axprot;
  logic        [               3:0] m_axqos;
  logic                             core_req_valid;
  logic                             core_req_ready;
  logic        [   VADDR_WIDTH-1:0] core_req_vaddr;
  access_e                          core_req_access;
  priv_e                            core_req_priv;
  logic                             core_req_sum;
  logic                             core_req_mxr;
  logic                             core_rsp_valid;
  logic                             core_rsp_ready;
  logic        [   PADDR_WIDTH-1:0] core_rsp_paddr;
  fault_e                           core_rsp_fault;
  logic                             channel_open;
  logic                             m_rvalid;
  logic                             m_rready;
  logic        [DMA_DATA_WIDTH-1:0] m_rdata;
  logic                             m_rlast;
  logic                             s_rvalid;
  logic        [      ID_WIDTH-1:0] s_rid;
  logic        [DMA_DATA_WIDTH-1:0] s_rdata;
  logic        [               1:0] s_rresp;
  logic                             s_rlast;
  logic                             m_bready;
  logic                             s_bvalid;
  logic        [      ID_WIDTH-1:0] s_bid;
  logic        [               1:0] s_bresp;
  dev_config_t                      dev_config;

  logic                             accept;
  logic                             up_last;
  logic                             issue;
  logic                             down_beat;

  assign accept    = ar_valid && s_axready;
  assign up_last   = s_rvalid && r_ready && s_rlast;
  assign issue     = m_axvalid && m_axready;
  assign down_beat = m_rvalid && m_rready;

  // RESET IN THE FIRST CYCLE
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  always_comb begin
    if (!initialized_q) assume (!rst_n);
  end

  // UPSTREAM MASTER
  // AR is held with a stable payload until ready, and opens at most OPEN_BOUND transactions.
  logic [   OPEN_WIDTH-1:0] open_q;
  logic                     past_ar_waiting_q;
  logic [     ID_WIDTH-1:0] past_ar_id_q;
  logic [PAGE_4K_WIDTH-1:0] past_ar_offset_q;
  logic [     LEN_BITS-1:0] past_ar_len_q;
  logic [              2:0] past_ar_size_q;
  logic [              1:0] past_ar_burst_q;
  logic [              2:0] past_ar_prot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q            <= '0;
      past_ar_waiting_q <= 1'b0;
    end else begin
      open_q            <= open_q + OPEN_WIDTH'(accept) - OPEN_WIDTH'(up_last);
      past_ar_waiting_q <= ar_valid && !s_axready;
    end
    past_ar_id_q     <= ar_id;
    past_ar_offset_q <= ar_offset;
    past_ar_len_q    <= ar_len;
    past_ar_size_q   <= ar_size;
    past_ar_burst_q  <= ar_burst;
    past_ar_prot_q   <= ar_prot;
  end

  always_comb begin
    assume (ar_len <= LEN_BITS'(MAX_LEN));
    if (ar_valid) assume (open_q < OPEN_WIDTH'(OPEN_BOUND));
    if (rst_n && past_ar_waiting_q) begin
      assume (ar_valid);
      assume (ar_id == past_ar_id_q);
      assume (ar_offset == past_ar_offset_q);
      assume (ar_len == past_ar_len_q);
      assume (ar_size == past_ar_size_q);
      assume (ar_burst == past_ar_burst_q);
      assume (ar_prot == past_ar_prot_q);
    end
  end

  assign dev_config.mode   = dev_mode_e'(mode);
  assign dev_config.priv_s = priv_s;
  assign dev_config.sum    = sum;

  // CORE PORT
  // In order, at most two requests unanswered, answered from the next cycle on. A response not
  // taken may change or be withdrawn, as a fence acceptance can do in the core.
  logic [1:0] core_count_q;
  logic       core_take;
  logic       stale_allowed;

  assign core_req_ready = req_ready && (core_count_q < 2'(CORE_DEPTH));
  assign core_rsp_valid = rsp_valid && (core_count_q != '0);
  assign core_rsp_paddr = PADDR_WIDTH'({rsp_ppn, PAGE_4K_WIDTH'(0)});
  assign core_rsp_fault = fault_e'(rsp_fault);
  assign core_take      = core_rsp_valid && core_rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_count_q <= '0;
    end else begin
      core_count_q <= core_count_q + 2'(core_req_valid && core_req_ready) - 2'(core_take);
    end
  end

  always_comb begin
    assume (rsp_fault != 2'd3);
    if (rsp_stale) assume (stale_allowed);
  end

  // COMMAND
  // One command at a time: fence acceptance, the core's done in cycle D, then the drain.
  command_state_e command_q;
  logic           fresh_q;  // after D, before the next fence acceptance

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_q <= COMMAND_IDLE;
      fresh_q   <= 1'b0;
    end else begin
      unique case (command_q)
        COMMAND_IDLE:  if (fence_accept) command_q <= COMMAND_FENCE;
        COMMAND_FENCE: if (drain_start) command_q <= COMMAND_DRAINING;
        default:       if (drain_bus.old_zero) command_q <= COMMAND_IDLE;
      endcase
      if (drain_start) fresh_q <= 1'b1;
      else if (fence_accept) fresh_q <= 1'b0;
    end
  end

  // The core may return translations from before the fence up to and including cycle D.
  assign stale_allowed = !fresh_q || fence_accept;

  always_comb begin
    if (fence_accept) assume (command_q == COMMAND_IDLE);
    if (drain_start) assume (command_q == COMMAND_FENCE);
  end

  assign drain_bus.start = drain_start;

  // DOWNSTREAM SUBORDINATE
  // Bursts of one ID are answered in issue order, and IDs and their beats may interleave.
  logic [  NUM_IDS-1:0][OPEN_BOUND-1:0][LEN_BITS-1:0] down_len_q;
  logic [  NUM_IDS-1:0][OPEN_WIDTH-1:0]               down_count_q;
  logic [  NUM_IDS-1:0][  LEN_BITS-1:0]               down_beat_q;
  logic                                               past_r_waiting_q;
  logic [ ID_WIDTH-1:0]                               past_r_id_q;
  logic [          1:0]                               past_r_resp_q;
  logic [DATA_BITS-1:0]                               past_r_data_q;

  assign m_axready = down_ar_ready;
  assign m_rvalid  = down_r_valid && (down_count_q[down_r_id] != '0);
  assign m_rlast   = down_beat_q[down_r_id] == down_len_q[down_r_id][0];
  assign m_rdata   = DMA_DATA_WIDTH'(down_r_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      down_count_q     <= '0;
      down_beat_q      <= '0;
      past_r_waiting_q <= 1'b0;
    end else begin
      if (down_beat && m_rlast) begin
        for (int entry = 0; entry < OPEN_BOUND - 1; entry++) begin
          down_len_q[down_r_id][entry] <= down_len_q[down_r_id][entry+1];
        end
        down_beat_q[down_r_id] <= '0;
      end else if (down_beat) begin
        down_beat_q[down_r_id] <= down_beat_q[down_r_id] + 1'b1;
      end
      if (issue) begin
        down_len_q[m_axid][down_count_q[m_axid]-OPEN_WIDTH'(down_beat && m_rlast &&
                                                             (down_r_id == m_axid))] <= m_axlen[LEN_BITS-1:0];
      end
      for (int id = 0; id < NUM_IDS; id++) begin
        down_count_q[id] <= down_count_q[id] +
            OPEN_WIDTH'(issue && (m_axid == ID_WIDTH'(id))) -
            OPEN_WIDTH'(down_beat && m_rlast && (down_r_id == ID_WIDTH'(id)));
      end
      past_r_waiting_q <= m_rvalid && !m_rready;
    end
    past_r_id_q   <= down_r_id;
    past_r_resp_q <= down_r_resp;
    past_r_data_q <= down_r_data;
  end

  always_comb begin
    if (rst_n && past_r_waiting_q) begin
      assume (down_r_valid);
      assume (down_r_id == past_r_id_q);
      assume (down_r_resp == past_r_resp_q);
      assume (down_r_data == past_r_data_q);
    end
  end

  // WRITE SIDE OF THE RESPONSE UNIT, IDLE
  assign wr_bus.err_valid = 1'b0;
  assign wr_bus.err_id    = '0;
  assign wr_bus.err_len   = '0;

  // UNITS
  bg_iommu_addr #(
      .ID_WIDTH(ID_WIDTH),
      .IS_WRITE(1'b0),
      .DEVICE  (0)
  ) u_ar (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axvalid      (ar_valid),
      .s_axready      (s_axready),
      .s_axid         (ar_id),
      .s_axaddr       (DMA_ADDR_WIDTH'(ar_offset)),
      .s_axlen        (AXI_LEN_WIDTH'(ar_len)),
      .s_axsize       (ar_size),
      .s_axburst      (ar_burst),
      .s_axlock       (1'b0),
      .s_axcache      (4'd0),
      .s_axprot       (ar_prot),
      .s_axqos        (4'd0),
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
      .core_req_access(core_req_access),
      .core_req_priv  (core_req_priv),
      .core_req_sum   (core_req_sum),
      .core_req_mxr   (core_req_mxr),
      .core_rsp_valid (core_rsp_valid),
      .core_rsp_ready (core_rsp_ready),
      .core_rsp_paddr (core_rsp_paddr),
      .core_rsp_fault (core_rsp_fault),
      .dev_config     (dev_config),
      .closed         (closed),
      .chan           (rd_bus),
      .wout           (wout_bus),
      .drain          (drain_bus),
      .fault          (fault_bus),
      .open           (channel_open)
  );

  bg_iommu_resp #(
      .ID_WIDTH(ID_WIDTH)
  ) u_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_rvalid (m_rvalid),
      .m_rready (m_rready),
      .m_rid    (down_r_id),
      .m_rdata  (m_rdata),
      .m_rresp  (down_r_resp),
      .m_rlast  (m_rlast),
      .s_rvalid (s_rvalid),
      .s_rready (r_ready),
      .s_rid    (s_rid),
      .s_rdata  (s_rdata),
      .s_rresp  (s_rresp),
      .s_rlast  (s_rlast),
      .m_bvalid (1'b0),
      .m_bready (m_bready),
      .m_bid    ('0),
      .m_bresp  (2'd0),
      .s_bvalid (s_bvalid),
      .s_bready (1'b1),
      .s_bid    (s_bid),
      .s_bresp  (s_bresp),
      .rd       (rd_bus),
      .wr       (wr_bus),
      .drop_done(1'b0)
  );

  // ORDER CHECKS
  bg_iommu_order_checker #(
      .ID_WIDTH        (ID_WIDTH),
      .DEPTH           (OPEN_BOUND),
      .PPN_CHECK_WIDTH (PPN_BITS),
      .DATA_CHECK_WIDTH(DATA_BITS),
      .LEN_WIDTH       (LEN_BITS)
  ) u_order_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axvalid     (ar_valid),
      .s_axready     (s_axready),
      .s_axid        (ar_id),
      .s_axoffset    (ar_offset),
      .s_axlen       (AXI_LEN_WIDTH'(ar_len)),
      .s_axsize      (ar_size),
      .s_axburst     (ar_burst),
      .dev_mode      (dev_config.mode),
      .core_req_valid(core_req_valid),
      .core_req_ready(core_req_ready),
      .core_rsp_valid(core_rsp_valid),
      .core_rsp_ready(core_rsp_ready),
      .core_rsp_ppn  (rsp_ppn),
      .core_rsp_fault(core_rsp_fault),
      .core_rsp_stale(rsp_stale),
      .m_axvalid     (m_axvalid),
      .m_axready     (m_axready),
      .m_axid        (m_axid),
      .m_axppn       (m_axaddr[PAGE_4K_WIDTH+:PPN_BITS]),
      .m_axlen       (m_axlen),
      .m_rvalid      (m_rvalid),
      .m_rready      (m_rready),
      .m_rid         (down_r_id),
      .m_rdata       (down_r_data),
      .m_rresp       (down_r_resp),
      .m_rlast       (m_rlast),
      .s_rvalid      (s_rvalid),
      .s_rready      (r_ready),
      .s_rid         (s_rid),
      .s_rdata       (s_rdata),
      .s_rresp       (s_rresp),
      .s_rlast       (s_rlast),
      .err_valid     (rd_bus.err_valid),
      .err_id        (rd_bus.err_id),
      .err_len       (rd_bus.err_len),
      .err_done      (rd_bus.err_done),
      .complete      (rd_bus.complete),
      .drain_start   (drain_start),
      .old_zero      (drain_bus.old_zero),
      .open          (channel_open)
  );

  // RESPONSE BOUND
  // Every neighbour is free. The burst check only decides between an error and a translation,
  // as a mode or a fault does, so the bound job fixes the burst to one that never crosses its
  // page.
  if (CHECK_BOUND) begin : g_bound
    always_comb begin
      assume ((ar_offset == '0) && (ar_size == '0) && (ar_burst == AXI_BURST_INCR));
    end

    bg_iommu_bound_checker #(
        .ID_WIDTH  (ID_WIDTH),
        .IS_WRITE  (1'b0),
        .DEPTH     (OPEN_BOUND),
        .LEN_WIDTH (LEN_BITS),
        .AGE_WIDTH (7),
        .STEP_BASE (STEP_BASE)
    ) u_bound_checker (
        .clk           (clk),
        .rst_n         (rst_n),
        .s_axvalid     (ar_valid),
        .s_axready     (s_axready),
        .s_axid        (ar_id),
        .s_axlen       (AXI_LEN_WIDTH'(ar_len)),
        .core_rsp_valid(core_rsp_valid),
        .core_rsp_ready(core_rsp_ready),
        .core_rsp_error(u_ar.take_error),
        .m_axvalid     (m_axvalid),
        .m_axready     (m_axready),
        .m_valid       (m_rvalid),
        .m_ready       (m_rready),
        .m_id          (down_r_id),
        .m_last        (m_rlast),
        .s_valid       (s_rvalid),
        .s_ready       (r_ready),
        .s_id          (s_rid),
        .s_last        (s_rlast),
        .s_wvalid      (1'b0),
        .s_wready      (1'b0),
        .s_wlast       (1'b0),
        .m_wvalid      (1'b0),
        .m_wready      (1'b0),
        .m_wlast       (1'b0)
    );
  end

  // REACHABILITY
  // A newer translation waits behind the drain and issues after the command completes.
  logic new_waiting;
  logic new_waited_q;

  assign new_waiting = !drain_bus.old_zero && u_order_checker.head.taken &&
      !u_order_checker.head.old;

  always_ff @(posedge clk) begin
    if (!rst_n) new_waited_q <= 1'b0;
    else if (new_waiting) new_waited_q <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (rd_bus.err_done && (open_q == OPEN_WIDTH'(2)));
      cover (core_take && rsp_stale && drain_start);
      cover (new_waiting && (down_count_q != '0));
      cover (new_waited_q && drain_bus.old_zero && issue);
      cover (up_last && (s_rid == '0) && (u_order_checker.issued_count_q[1] != '0));
      cover (s_rvalid && r_ready && !s_rlast && rd_bus.err_valid && (open_q == OPEN_WIDTH'(2)));
    end
  end

endmodule

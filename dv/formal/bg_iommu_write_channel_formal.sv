// One write channel and its W router with a free master, core port, subordinate and command.
module bg_iommu_write_channel_formal
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH   = 1,
    parameter int unsigned OPEN_BOUND = 4,
    parameter int unsigned MAX_LEN    = 1,
    parameter int unsigned PPN_BITS   = 2,
    parameter int unsigned DATA_BITS  = 2,
    parameter int unsigned LEN_BITS   = $clog2(MAX_LEN + 1)
) (
    input logic clk,
    input logic rst_n,

    // UPSTREAM MASTER
    input logic                     aw_valid,
    input logic [     ID_WIDTH-1:0] aw_id,
    input logic [PAGE_4K_WIDTH-1:0] aw_offset,
    input logic [     LEN_BITS-1:0] aw_len,
    input logic [              2:0] aw_size,
    input logic [              1:0] aw_burst,
    input logic                     w_valid,
    input logic [    DATA_BITS-1:0] w_data,
    input logic                     b_ready,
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
    input logic                down_aw_ready,
    input logic                down_w_ready,
    input logic                down_b_valid,
    input logic [ID_WIDTH-1:0] down_b_id,
    input logic [         1:0] down_b_resp,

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
  logic                             s_wready;
  logic                             s_wlast;
  logic                             m_wvalid;
  logic        [DMA_DATA_WIDTH-1:0] m_wdata;
  logic        [DMA_STRB_WIDTH-1:0] m_wstrb;
  logic                             m_wlast;
  logic                             drop_done;
  logic                             w_owed;
  logic                             m_rready;
  logic                             s_rvalid;
  logic        [      ID_WIDTH-1:0] s_rid;
  logic        [DMA_DATA_WIDTH-1:0] s_rdata;
  logic        [               1:0] s_rresp;
  logic                             s_rlast;
  logic                             m_bvalid;
  logic                             m_bready;
  logic                             s_bvalid;
  logic        [      ID_WIDTH-1:0] s_bid;
  logic        [               1:0] s_bresp;
  dev_config_t                      dev_config;

  logic                             accept;
  logic                             up_w;
  logic                             up_b;
  logic                             issue;
  logic                             down_w;
  logic                             down_b;

  assign accept = aw_valid && s_axready;
  assign up_w   = w_valid && s_wready;
  assign up_b   = s_bvalid && b_ready;
  assign issue  = m_axvalid && m_axready;
  assign down_w = m_wvalid && down_w_ready;
  assign down_b = m_bvalid && m_bready;

  // RESET IN THE FIRST CYCLE
  logic initialized_q = 1'b0;

  always_ff @(posedge clk) initialized_q <= 1'b1;

  always_comb begin
    if (!initialized_q) assume (!rst_n);
  end

  // UPSTREAM MASTER
  // AW is held with a stable payload until ready, and opens at most OPEN_BOUND transactions.
  // W beats follow their AW's acceptance, in AW order, each held until ready.
  logic [   OPEN_WIDTH-1:0]               open_q;
  logic                                   past_aw_waiting_q;
  logic [     ID_WIDTH-1:0]               past_aw_id_q;
  logic [PAGE_4K_WIDTH-1:0]               past_aw_offset_q;
  logic [     LEN_BITS-1:0]               past_aw_len_q;
  logic [              2:0]               past_aw_size_q;
  logic [              1:0]               past_aw_burst_q;
  logic [   OPEN_BOUND-1:0][LEN_BITS-1:0] owed_len_q;
  logic [   OPEN_WIDTH-1:0]               owed_count_q;
  logic [     LEN_BITS-1:0]               owed_beat_q;
  logic                                   past_w_waiting_q;
  logic [    DATA_BITS-1:0]               past_w_data_q;

  assign s_wlast = owed_beat_q == owed_len_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q            <= '0;
      past_aw_waiting_q <= 1'b0;
      owed_count_q      <= '0;
      owed_beat_q       <= '0;
      past_w_waiting_q  <= 1'b0;
    end else begin
      open_q            <= open_q + OPEN_WIDTH'(accept) - OPEN_WIDTH'(up_b);
      past_aw_waiting_q <= aw_valid && !s_axready;
      past_w_waiting_q  <= w_valid && !s_wready;
      if (up_w && s_wlast) begin
        for (int entry = 0; entry < OPEN_BOUND - 1; entry++) begin
          owed_len_q[entry] <= owed_len_q[entry+1];
        end
        owed_beat_q <= '0;
      end else if (up_w) begin
        owed_beat_q <= owed_beat_q + 1'b1;
      end
      if (accept) owed_len_q[owed_count_q-OPEN_WIDTH'(up_w&&s_wlast)] <= aw_len;
      owed_count_q <= owed_count_q + OPEN_WIDTH'(accept) - OPEN_WIDTH'(up_w && s_wlast);
    end
    past_aw_id_q     <= aw_id;
    past_aw_offset_q <= aw_offset;
    past_aw_len_q    <= aw_len;
    past_aw_size_q   <= aw_size;
    past_aw_burst_q  <= aw_burst;
    past_w_data_q    <= w_data;
  end

  always_comb begin
    assume (aw_len <= LEN_BITS'(MAX_LEN));
    if (aw_valid) assume (open_q < OPEN_WIDTH'(OPEN_BOUND));
    if (w_valid) assume (owed_count_q != '0);
    if (rst_n && past_aw_waiting_q) begin
      assume (aw_valid);
      assume (aw_id == past_aw_id_q);
      assume (aw_offset == past_aw_offset_q);
      assume (aw_len == past_aw_len_q);
      assume (aw_size == past_aw_size_q);
      assume (aw_burst == past_aw_burst_q);
    end
    if (rst_n && past_w_waiting_q) begin
      assume (w_valid);
      assume (w_data == past_w_data_q);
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
  // Each W burst belongs to the next AW in issue order, and may come before it. A B is given
  // once both are in, in issue order per ID, and IDs may be reordered.
  logic [OPEN_BOUND-1:0][  ID_WIDTH-1:0] wait_id_q;  // issued AWs whose W burst is not in
  logic [OPEN_WIDTH-1:0]                 wait_count_q;
  logic [OPEN_WIDTH-1:0]                 ahead_q;  // W bursts in before their AW
  logic [   NUM_IDS-1:0][OPEN_WIDTH-1:0] ready_q;  // B owed per ID
  logic                                  w_burst_end;
  logic                                  past_b_waiting_q;
  logic [  ID_WIDTH-1:0]                 past_b_id_q;
  logic [           1:0]                 past_b_resp_q;

  assign w_burst_end = down_w && m_wlast;
  assign m_axready   = down_aw_ready;
  assign m_bvalid    = down_b_valid && (ready_q[down_b_id] != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count_q     <= '0;
      ahead_q          <= '0;
      ready_q          <= '0;
      past_b_waiting_q <= 1'b0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        ready_q[id] <= ready_q[id] - OPEN_WIDTH'(down_b && (down_b_id == ID_WIDTH'(id))) +
            OPEN_WIDTH'(w_burst_end && (wait_count_q != '0) && (wait_id_q[0] == ID_WIDTH'(id))) +
            OPEN_WIDTH'(issue && (m_axid == ID_WIDTH'(id)) &&
                        ((ahead_q != '0) || (w_burst_end && (wait_count_q == '0))));
      end

      if (w_burst_end && (wait_count_q != '0)) begin
        for (int entry = 0; entry < OPEN_BOUND - 1; entry++) begin
          wait_id_q[entry] <= wait_id_q[entry+1];
        end
      end
      if (issue && (ahead_q == '0) && !(w_burst_end && (wait_count_q == '0))) begin
        wait_id_q[wait_count_q-OPEN_WIDTH'(w_burst_end&&(wait_count_q!='0))] <= m_axid;
      end
      wait_count_q <= wait_count_q -
          OPEN_WIDTH'(w_burst_end && (wait_count_q != '0)) +
          OPEN_WIDTH'(issue && (ahead_q == '0) && !(w_burst_end && (wait_count_q == '0)));
      ahead_q <= ahead_q + OPEN_WIDTH'(w_burst_end && (wait_count_q == '0)) -
          OPEN_WIDTH'(issue && ((ahead_q != '0) || (w_burst_end && (wait_count_q == '0))));

      past_b_waiting_q <= m_bvalid && !m_bready;
    end
    past_b_id_q   <= down_b_id;
    past_b_resp_q <= down_b_resp;
  end

  always_comb begin
    if (rst_n && past_b_waiting_q) begin
      assume (down_b_valid);
      assume (down_b_id == past_b_id_q);
      assume (down_b_resp == past_b_resp_q);
    end
  end

  // READ SIDE OF THE RESPONSE UNIT, IDLE
  assign rd_bus.err_valid = 1'b0;
  assign rd_bus.err_id    = '0;
  assign rd_bus.err_len   = '0;

  // UNITS
  bg_iommu_addr #(
      .ID_WIDTH(ID_WIDTH),
      .IS_WRITE(1'b1),
      .DEVICE  (0)
  ) u_aw (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axvalid      (aw_valid),
      .s_axready      (s_axready),
      .s_axid         (aw_id),
      .s_axaddr       (DMA_ADDR_WIDTH'(aw_offset)),
      .s_axlen        (AXI_LEN_WIDTH'(aw_len)),
      .s_axsize       (aw_size),
      .s_axburst      (aw_burst),
      .s_axlock       (1'b0),
      .s_axcache      (4'd0),
      .s_axprot       (3'd0),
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
      .chan           (wr_bus),
      .wout           (wout_bus),
      .drain          (drain_bus),
      .fault          (fault_bus),
      .open           (channel_open)
  );

  bg_iommu_wdata u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_wvalid (w_valid),
      .s_wready (s_wready),
      .s_wdata  (DMA_DATA_WIDTH'(w_data)),
      .s_wstrb  ('1),
      .s_wlast  (s_wlast),
      .m_wvalid (m_wvalid),
      .m_wready (down_w_ready),
      .m_wdata  (m_wdata),
      .m_wstrb  (m_wstrb),
      .m_wlast  (m_wlast),
      .wout     (wout_bus),
      .drop_done(drop_done),
      .owed     (w_owed)
  );

  bg_iommu_resp #(
      .ID_WIDTH(ID_WIDTH)
  ) u_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .m_rvalid (1'b0),
      .m_rready (m_rready),
      .m_rid    ('0),
      .m_rdata  ('0),
      .m_rresp  (2'd0),
      .m_rlast  (1'b0),
      .s_rvalid (s_rvalid),
      .s_rready (1'b1),
      .s_rid    (s_rid),
      .s_rdata  (s_rdata),
      .s_rresp  (s_rresp),
      .s_rlast  (s_rlast),
      .m_bvalid (m_bvalid),
      .m_bready (m_bready),
      .m_bid    (down_b_id),
      .m_bresp  (down_b_resp),
      .s_bvalid (s_bvalid),
      .s_bready (b_ready),
      .s_bid    (s_bid),
      .s_bresp  (s_bresp),
      .rd       (rd_bus),
      .wr       (wr_bus),
      .drop_done(drop_done)
  );

  // ORDER CHECKS
  bg_iommu_write_order_checker #(
      .ID_WIDTH        (ID_WIDTH),
      .DEPTH           (OPEN_BOUND),
      .PPN_CHECK_WIDTH (PPN_BITS),
      .DATA_CHECK_WIDTH(DATA_BITS),
      .LEN_WIDTH       (LEN_BITS)
  ) u_order_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axvalid     (aw_valid),
      .s_axready     (s_axready),
      .s_axid        (aw_id),
      .s_axoffset    (aw_offset),
      .s_axlen       (AXI_LEN_WIDTH'(aw_len)),
      .s_axsize      (aw_size),
      .s_axburst     (aw_burst),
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
      .s_wvalid      (w_valid),
      .s_wready      (s_wready),
      .s_wdata       (w_data),
      .m_wvalid      (m_wvalid),
      .m_wready      (down_w_ready),
      .m_wdata       (m_wdata[DATA_BITS-1:0]),
      .m_wlast       (m_wlast),
      .m_bvalid      (m_bvalid),
      .m_bready      (m_bready),
      .m_bid         (down_b_id),
      .m_bresp       (down_b_resp),
      .s_bvalid      (s_bvalid),
      .s_bready      (b_ready),
      .s_bid         (s_bid),
      .s_bresp       (s_bresp),
      .err_valid     (wr_bus.err_valid),
      .err_id        (wr_bus.err_id),
      .err_len       (wr_bus.err_len),
      .err_done      (wr_bus.err_done),
      .complete      (wr_bus.complete),
      .drain_start   (drain_start),
      .old_zero      (drain_bus.old_zero),
      .open          (channel_open)
  );

  // REACHABILITY
  logic dropped_q;  // a dropped burst has passed

  always_ff @(posedge clk) begin
    if (!rst_n) dropped_q <= 1'b0;
    else if (drop_done) dropped_q <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (wr_bus.err_done && (open_q == OPEN_WIDTH'(2)));
      cover (dropped_q && w_burst_end && (m_wdata[DATA_BITS-1:0] != '0));
      cover (w_burst_end && (wait_count_q == '0) && !issue);
      cover (up_b && (s_bid == '0) && (u_order_checker.issued_count_q[1] != '0));
      cover (!drain_bus.old_zero && core_take && (wait_count_q != '0));
    end
  end

endmodule

// AXI4 protocol assertions on one interface, seen from either side of the block.
module bg_axi_checker #(
    parameter int unsigned ID_WIDTH = 4,
    parameter int unsigned ADDR_WIDTH = 39,
    parameter int unsigned DATA_WIDTH = 64,
    parameter bit HAS_READ = 1'b1,
    parameter bit HAS_WRITE = 1'b1,
    parameter bit BLOCK_IS_MANAGER = 1'b0,  // downstream and PTE views
    parameter bit PTE_READS = 1'b0,  // single-beat 8-byte reads with fixed ARCACHE and ARPROT
    parameter logic [3:0] PTE_ARCACHE = 4'd0,
    parameter logic [2:0] PTE_ARPROT = 3'd0,
    parameter int unsigned MAX_READS_PER_ID = 0,  // 0 is no limit
    parameter int unsigned DEPTH = 32  // transactions tracked per ID and W bursts ahead
) (
    // A view without a write channel or without a read limit leaves some ports and
    // tracking unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,

    // READ ADDRESS
    input logic                  arvalid,
    input logic                  arready,
    input logic [  ID_WIDTH-1:0] arid,
    input logic [ADDR_WIDTH-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arlock,
    input logic [           3:0] arcache,
    input logic [           2:0] arprot,
    input logic [           3:0] arqos,

    // READ DATA
    input logic                  rvalid,
    input logic                  rready,
    input logic [  ID_WIDTH-1:0] rid,
    input logic [DATA_WIDTH-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,

    // WRITE ADDRESS
    input logic                  awvalid,
    input logic                  awready,
    input logic [  ID_WIDTH-1:0] awid,
    input logic [ADDR_WIDTH-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awlock,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic [           3:0] awqos,

    // WRITE DATA
    input logic                    wvalid,
    input logic                    wready,
    input logic [  DATA_WIDTH-1:0] wdata,
    input logic [DATA_WIDTH/8-1:0] wstrb,
    input logic                    wlast,

    // WRITE RESPONSE
    input logic                bvalid,
    input logic                bready,
    input logic [ID_WIDTH-1:0] bid,
    input logic [         1:0] bresp
);

  localparam int unsigned IDS = 1 << ID_WIDTH;
  localparam int unsigned PTR_WIDTH = $clog2(DEPTH);
  localparam int unsigned COUNT_WIDTH = PTR_WIDTH + 1;
  localparam int unsigned BEAT_WIDTH = 9;

  logic ar_handshake;
  logic r_handshake;
  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic r_last_handshake;
  logic w_last_handshake;

  assign ar_handshake     = HAS_READ && arvalid && arready;
  assign r_handshake      = HAS_READ && rvalid && rready;
  assign aw_handshake     = HAS_WRITE && awvalid && awready;
  assign w_handshake      = HAS_WRITE && wvalid && wready;
  assign b_handshake      = HAS_WRITE && bvalid && bready;
  assign r_last_handshake = r_handshake && rlast;
  assign w_last_handshake = w_handshake && wlast;

  // READS PER ID
  logic [            7:0] read_len_q        [IDS] [DEPTH];
  logic [  PTR_WIDTH-1:0] read_head_q       [IDS];
  logic [  PTR_WIDTH-1:0] read_tail_q       [IDS];
  logic [COUNT_WIDTH-1:0] read_open_q       [IDS];
  logic [ BEAT_WIDTH-1:0] read_beat_q       [IDS];

  logic [            7:0] r_expected_len;
  logic [COUNT_WIDTH-1:0] r_open;
  logic [COUNT_WIDTH-1:0] ar_open;
  logic                   ar_retire_same_id;

  assign r_expected_len    = read_len_q[rid][read_head_q[rid]];
  assign r_open            = read_open_q[rid];
  assign ar_open           = read_open_q[arid];
  assign ar_retire_same_id = r_last_handshake && (rid == arid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        read_head_q[id] <= '0;
        read_tail_q[id] <= '0;
        read_open_q[id] <= '0;
        read_beat_q[id] <= '0;
      end
    end else begin
      if (ar_handshake) begin
        read_len_q[arid][read_tail_q[arid]] <= arlen;
        read_tail_q[arid] <= read_tail_q[arid] + 1'b1;
      end

      if (r_handshake) begin
        read_beat_q[rid] <= rlast ? '0 : read_beat_q[rid] + 1'b1;
      end

      if (r_last_handshake) begin
        read_head_q[rid] <= read_head_q[rid] + 1'b1;
      end

      for (int id = 0; id < IDS; id++) begin
        read_open_q[id] <= read_open_q[id]
            + COUNT_WIDTH'(ar_handshake && (arid == ID_WIDTH'(id)))
            - COUNT_WIDTH'(r_last_handshake && (rid == ID_WIDTH'(id)));
      end
    end
  end

  // WRITE ADDRESSES AWAITING THEIR DATA
  // W beats may run ahead of their AW. Bursts whose AW is known wait in the address FIFO,
  // and finished W bursts whose AW has not come yet wait with their beat counts.
  logic [            7:0] aw_len_q          [DEPTH];
  logic [   ID_WIDTH-1:0] aw_id_q           [DEPTH];
  logic [  PTR_WIDTH-1:0] aw_head_q;
  logic [  PTR_WIDTH-1:0] aw_tail_q;
  logic [COUNT_WIDTH-1:0] aw_count_q;

  logic [ BEAT_WIDTH-1:0] early_beats_q     [DEPTH];
  logic [  PTR_WIDTH-1:0] early_head_q;
  logic [  PTR_WIDTH-1:0] early_tail_q;
  logic [COUNT_WIDTH-1:0] early_count_q;

  logic [ BEAT_WIDTH-1:0] w_beat_q;
  logic [ BEAT_WIDTH-1:0] w_beats;
  logic                   current_aw_known;
  logic [            7:0] current_len;
  logic [   ID_WIDTH-1:0] current_id;
  logic                   aw_push;
  logic                   aw_pop;
  logic                   early_push;
  logic                   early_pop;
  logic                   write_complete;
  logic [   ID_WIDTH-1:0] write_complete_id;

  assign w_beats = w_beat_q + 1'b1;
  assign current_aw_known = (early_count_q == '0) && ((aw_count_q != '0) || aw_handshake);
  assign current_len = (aw_count_q != '0) ? aw_len_q[aw_head_q] : awlen;
  assign current_id = (aw_count_q != '0) ? aw_id_q[aw_head_q] : awid;

  assign aw_push = aw_handshake && (early_count_q == '0)
      && !(w_last_handshake && (aw_count_q == '0));
  assign aw_pop = w_last_handshake && current_aw_known && (aw_count_q != '0);
  assign early_push = w_last_handshake && !current_aw_known;
  assign early_pop = aw_handshake && (early_count_q != '0);

  assign write_complete = (w_last_handshake && current_aw_known) || early_pop;
  assign write_complete_id = early_pop ? awid : current_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head_q     <= '0;
      aw_tail_q     <= '0;
      aw_count_q    <= '0;
      early_head_q  <= '0;
      early_tail_q  <= '0;
      early_count_q <= '0;
      w_beat_q      <= '0;
    end else begin
      if (aw_push) begin
        aw_len_q[aw_tail_q] <= awlen;
        aw_id_q[aw_tail_q]  <= awid;
        aw_tail_q           <= aw_tail_q + 1'b1;
      end

      if (aw_pop) begin
        aw_head_q <= aw_head_q + 1'b1;
      end

      aw_count_q <= aw_count_q + COUNT_WIDTH'(aw_push) - COUNT_WIDTH'(aw_pop);

      if (early_push) begin
        early_beats_q[early_tail_q] <= w_beats;
        early_tail_q                <= early_tail_q + 1'b1;
      end

      if (early_pop) begin
        early_head_q <= early_head_q + 1'b1;
      end

      early_count_q <= early_count_q + COUNT_WIDTH'(early_push) - COUNT_WIDTH'(early_pop);

      if (w_handshake) begin
        w_beat_q <= wlast ? '0 : w_beats;
      end
    end
  end

  // WRITES PER ID
  logic [COUNT_WIDTH-1:0] write_open_q    [IDS];
  logic [COUNT_WIDTH-1:0] write_complete_q[IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        write_open_q[id]     <= '0;
        write_complete_q[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        write_open_q[id] <= write_open_q[id]
            + COUNT_WIDTH'(aw_handshake && (awid == ID_WIDTH'(id)))
            - COUNT_WIDTH'(b_handshake && (bid == ID_WIDTH'(id)));
        write_complete_q[id] <= write_complete_q[id]
            + COUNT_WIDTH'(write_complete && (write_complete_id == ID_WIDTH'(id)))
            - COUNT_WIDTH'(b_handshake && (bid == ID_WIDTH'(id)));
      end
    end
  end

  logic [COUNT_WIDTH-1:0] b_open;
  logic [COUNT_WIDTH-1:0] b_complete;
  logic [COUNT_WIDTH-1:0] aw_open;

  assign b_open     = write_open_q[bid];
  assign b_complete = write_complete_q[bid];
  assign aw_open    = write_open_q[awid];

  /* verilator lint_on UNUSEDSIGNAL */

  default clocking @(posedge clk);
  endclocking

  // RESET
  // These run in reset too. Every handshake output of the block is low in every cycle with
  // rst_n low, the first one included.
  if (BLOCK_IS_MANAGER) begin : g_reset_manager
    if (HAS_READ) begin : g_reset_read
      block_arvalid_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !arvalid);

      block_rready_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !rready);
    end

    if (HAS_WRITE) begin : g_reset_write
      block_awvalid_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !awvalid);

      block_wvalid_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !wvalid);

      block_bready_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !bready);
    end
  end else begin : g_reset_subordinate
    if (HAS_READ) begin : g_reset_read
      block_arready_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !arready);

      block_rvalid_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !rvalid);
    end

    if (HAS_WRITE) begin : g_reset_write
      block_awready_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !awready);

      block_wready_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !wready);

      block_bvalid_low_in_reset :
      assert property (disable iff ($time == 0) !rst_n |-> !bvalid);
    end
  end

  // READ CHANNELS
  if (HAS_READ) begin : g_read
    handshakes_known_read :
    assert property (disable iff (!rst_n || ($time == 0)) !$isunknown(
        {arvalid, arready, rvalid, rready}
    ));

    arvalid_held_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) arvalid && !arready |=> arvalid);

    ar_payload_stable_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) arvalid && !arready |=> $stable(
        {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
    ));

    rvalid_held_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) rvalid && !rready |=> rvalid);

    r_payload_stable_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) rvalid && !rready |=> $stable(
        {rid, rdata, rresp, rlast}
    ));

    r_only_for_open_read :
    assert property (disable iff (!rst_n || ($time == 0)) rvalid |-> r_open != '0);

    rlast_on_last_beat :
    assert property (disable iff (!rst_n || ($time == 0))
        rvalid && (r_open != '0) |-> rlast == (read_beat_q[rid] == BEAT_WIDTH'(r_expected_len)));

    read_tracking_capacity :
    assert property (disable iff (!rst_n || ($time == 0))
        ar_handshake |-> ar_open < COUNT_WIDTH'(DEPTH));

    if (PTE_READS) begin : g_pte_reads
      ar_single_beat :
      assert property (disable iff (!rst_n || ($time == 0))
          arvalid |-> arlen == 8'd0 && arsize == 3'd3);

      ar_cache_prot_fixed :
      assert property (disable iff (!rst_n || ($time == 0))
          arvalid |-> arcache == PTE_ARCACHE && arprot == PTE_ARPROT);
    end

    if (MAX_READS_PER_ID != 0) begin : g_read_limit
      reads_per_id_limit :
      assert property (disable iff (!rst_n || ($time == 0))
          ar_handshake |-> ar_open - COUNT_WIDTH'(ar_retire_same_id)
              < COUNT_WIDTH'(MAX_READS_PER_ID));
    end
  end

  // WRITE CHANNELS
  if (HAS_WRITE) begin : g_write
    handshakes_known_write :
    assert property (disable iff (!rst_n || ($time == 0)) !$isunknown(
        {awvalid, awready, wvalid, wready, bvalid, bready}
    ));

    awvalid_held_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) awvalid && !awready |=> awvalid);

    aw_payload_stable_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) awvalid && !awready |=> $stable(
        {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
    ));

    wvalid_held_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) wvalid && !wready |=> wvalid);

    w_payload_stable_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) wvalid && !wready |=> $stable(
        {wdata, wstrb, wlast}
    ));

    bvalid_held_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) bvalid && !bready |=> bvalid);

    b_payload_stable_until_ready :
    assert property (disable iff (!rst_n || ($time == 0)) bvalid && !bready |=> $stable(
        {bid, bresp}
    ));

    w_beats_within_burst :
    assert property (disable iff (!rst_n || ($time == 0))
        w_handshake && current_aw_known |-> w_beats <= BEAT_WIDTH'(current_len) + 1'b1);

    wlast_on_last_beat :
    assert property (disable iff (!rst_n || ($time == 0))
        w_handshake && current_aw_known
            |-> wlast == (w_beats == BEAT_WIDTH'(current_len) + 1'b1));

    early_w_burst_matches_aw :
    assert property (disable iff (!rst_n || ($time == 0))
        early_pop |-> early_beats_q[early_head_q] == BEAT_WIDTH'(awlen) + 1'b1);

    b_only_for_open_write :
    assert property (disable iff (!rst_n || ($time == 0)) bvalid |-> b_open != '0);

    b_after_last_w :
    assert property (disable iff (!rst_n || ($time == 0)) bvalid |-> b_complete != '0);

    write_tracking_capacity :
    assert property (disable iff (!rst_n || ($time == 0))
        !(aw_push && (aw_count_q == COUNT_WIDTH'(DEPTH)))
            && !(early_push && (early_count_q == COUNT_WIDTH'(DEPTH)))
            && !(aw_handshake && (aw_open == COUNT_WIDTH'(DEPTH))));
  end

endmodule

// Assertions on one walker: handshakes, stale walks and clock gating.
module bg_ptw_checker
  import bg_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic  [LEVEL_WIDTH-1:0] start_level,
    input logic                    busy,
    input logic                    stale,
    input logic                    done,
    input logic                    held,
    input fault_e                  fault,
    input leaf_t                   leaf,
    input logic                    fence_accept,
    input logic                    ar_valid,
    input logic                    ar_ready,
    input logic  [PADDR_WIDTH-1:0] ar_addr,
    input logic                    r_valid,
    input logic                    read_outstanding,
    input logic                    ar_pending,
    input logic                    wc_pending,
    input logic                    install_pending,
    input logic                    stale_flag,
    input logic                    stlb_valid,
    input logic                    stlb_ready,
    input leaf_t                   stlb_leaf,
    input logic  [  NUM_HARTS-1:0] stlb_harts,
    input logic                    wc_valid,
    input logic  [  NUM_HARTS-1:0] wc_harts,
    input logic                    clock_enable,
    input logic                    state_changes
);

  localparam logic [LEVEL_WIDTH-1:0] TOP_LEVEL = 2'd2;

  logic work_pending;

  assign work_pending = ar_pending || read_outstanding || wc_pending || install_pending ||
      stale_flag;

  // FENCE GHOST TAG
  // A walk that is busy when a fence is accepted read its PTEs, or its start point, before
  // the acceptance. The tag counts while the walker stays busy, and a new walk may start in
  // the cycle the tag is dropped.
  logic overtaken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) overtaken_q <= 1'b0;
    else overtaken_q <= busy && (overtaken_q || fence_accept);
  end

`ifdef FORMAL

  logic past_valid_q;
  logic past_ar_waiting_q;
  logic [PADDR_WIDTH-1:0] past_ar_addr_q;
  logic past_install_waiting_q;
  leaf_t past_stlb_leaf_q;
  logic [NUM_HARTS-1:0] past_stlb_harts_q;
  logic wc_offer_q;
  logic past_done_q;
  logic past_held_q;
  logic past_release_q;
  leaf_t past_leaf_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q           <= 1'b0;
      past_ar_waiting_q      <= 1'b0;
      past_ar_addr_q         <= '0;
      past_install_waiting_q <= 1'b0;
      past_stlb_leaf_q       <= '0;
      past_stlb_harts_q      <= '0;
      wc_offer_q             <= 1'b0;
      past_done_q            <= 1'b0;
      past_held_q            <= 1'b0;
      past_release_q         <= 1'b0;
      past_leaf_q            <= '0;
    end else begin
      past_valid_q           <= 1'b1;
      past_ar_waiting_q      <= ar_valid && !ar_ready;
      past_ar_addr_q         <= ar_addr;
      past_install_waiting_q <= stlb_valid && !stlb_ready;
      past_stlb_leaf_q       <= stlb_leaf;
      past_stlb_harts_q      <= stlb_harts;
      wc_offer_q             <= wc_valid;
      past_done_q            <= done;
      past_held_q            <= held;
      past_release_q         <= (stlb_valid && stlb_ready) || fence_accept;
      past_leaf_q            <= leaf;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (!start || (!busy && !fence_accept));
      assert (!read_outstanding || busy);
      assert (!(read_outstanding && ar_pending));
      assert (!r_valid || read_outstanding);
      assert (!ar_ready || ar_valid);
      assert (!done || (!stale && !fence_accept));
      assert (!stlb_valid || (!stale && !fence_accept && (stlb_harts != '0)));
      assert (!wc_valid || (!stale && !fence_accept && (wc_harts != '0)));
      assert (clock_enable || !state_changes);
      assert (!(overtaken_q && busy) || !(done || stlb_valid || wc_valid || ar_valid));
      assert (!(overtaken_q && busy) || stale);
      assert (!wc_offer_q || !wc_valid);
      assert (!work_pending || busy);
      assert (!install_pending || !(read_outstanding || ar_pending || stale));
      assert (!past_valid_q || !past_ar_waiting_q || fence_accept ||
              (ar_valid && (ar_addr == past_ar_addr_q)));
      assert (!past_valid_q || !past_install_waiting_q || fence_accept ||
              (stlb_valid && (stlb_leaf == past_stlb_leaf_q) &&
               (stlb_harts == past_stlb_harts_q)));
      assert (!held || past_held_q || (past_done_q && (leaf == past_leaf_q)));
      assert (!past_held_q || held || past_release_q);
      assert (!(past_held_q && held) || (leaf == past_leaf_q));
      assert (!held || ((fault == FAULT_NONE) && (leaf == stlb_leaf) && busy && !done));
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0));

  // WALK START
  start_when_idle :
  assert property (start |-> !busy && !fence_accept);

  start_level_valid :
  assert property (start |-> start_level <= TOP_LEVEL);

  // AR HANDSHAKE
  ar_ready_with_valid :
  assert property (ar_ready |-> ar_valid);

  ar_held_until_ready :
  assert property (ar_valid && !ar_ready |=> fence_accept || (ar_valid && $stable(ar_addr)));

  // READS
  busy_while_read :
  assert property (read_outstanding |-> busy);

  busy_while_pending :
  assert property (work_pending |-> busy);

  install_after_reads :
  assert property (install_pending |-> !(read_outstanding || ar_pending || stale));

  one_read_at_a_time :
  assert property (!(read_outstanding && ar_pending));

  r_beat_expected :
  assert property (r_valid |-> read_outstanding);

  // STALE WALKS
  stale_only_while_busy :
  assert property (stale |-> busy);

  no_done_when_stale :
  assert property (done |-> !stale && !fence_accept);

  no_stlb_install_when_stale :
  assert property (stlb_valid |-> !stale && !fence_accept);

  no_wc_install_when_stale :
  assert property (wc_valid |-> !stale && !fence_accept);

  // FENCE ORDER
  overtaken_walk_silent :
  assert property (overtaken_q && busy |-> !(done || stlb_valid || wc_valid || ar_valid));

  overtaken_walk_stale :
  assert property (overtaken_q && busy |-> stale);

  // INSTALLS
  wc_offer_once :
  assert property (wc_valid |=> !wc_valid);

  stlb_install_has_harts :
  assert property (stlb_valid |-> stlb_harts != '0);

  wc_install_has_harts :
  assert property (wc_valid |-> wc_harts != '0);

  stlb_install_held :
  assert property (stlb_valid && !stlb_ready |=> fence_accept || (stlb_valid && $stable(
      stlb_leaf
  ) && $stable(
      stlb_harts
  )));

  // HELD RESULT
  // The leaf of a finished walk stays on offer to the miss tracker until its shared-TLB write.
  held_after_done :
  assert property (held && !$past(held) |-> $past(done) && $stable(leaf));

  held_until_taken :
  assert property (held && !(stlb_valid && stlb_ready) && !fence_accept |=> held);

  held_leaf_stable :
  assert property (held && $past(held) |-> $stable(leaf));

  held_is_install :
  assert property (held |-> fault == FAULT_NONE && leaf == stlb_leaf);

  busy_while_held :
  assert property (held |-> busy && !done);

  // CLOCK GATE
  gate_open_for_change :
  assert property (!clock_enable |-> !state_changes);

`endif

endmodule

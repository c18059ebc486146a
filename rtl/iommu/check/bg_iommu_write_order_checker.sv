// Transaction order of one write channel, from its upstream AW and W to its upstream B.
module bg_iommu_write_order_checker
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH         = 4,
    parameter int unsigned DEPTH            = MAX_OPEN,        // open transactions tracked
    parameter int unsigned BEATS            = 4,               // W beats or B held in a path
    parameter int unsigned PPN_CHECK_WIDTH  = PPN_WIDTH,
    parameter int unsigned DATA_CHECK_WIDTH = DMA_DATA_WIDTH,
    parameter int unsigned LEN_WIDTH        = AXI_LEN_WIDTH    // burst lengths seen
) (
    input logic clk,
    input logic rst_n,

    // UPSTREAM AW
    input logic                          s_axvalid,
    input logic                          s_axready,
    input logic      [     ID_WIDTH-1:0] s_axid,
    input logic      [PAGE_4K_WIDTH-1:0] s_axoffset,
    input logic      [AXI_LEN_WIDTH-1:0] s_axlen,
    input logic      [              2:0] s_axsize,
    input logic      [              1:0] s_axburst,
    input dev_mode_e                     dev_mode,

    // CORE PORT
    input logic core_req_valid,
    input logic core_req_ready,
    input logic core_rsp_valid,
    input logic core_rsp_ready,
    input logic [PPN_CHECK_WIDTH-1:0] core_rsp_ppn,
    input fault_e core_rsp_fault,
    input logic core_rsp_stale,  // translation from before the running fence

    // DOWNSTREAM AW
    input logic                       m_axvalid,
    input logic                       m_axready,
    input logic [       ID_WIDTH-1:0] m_axid,
    input logic [PPN_CHECK_WIDTH-1:0] m_axppn,
    input logic [  AXI_LEN_WIDTH-1:0] m_axlen,

    // UPSTREAM W
    input logic                        s_wvalid,
    input logic                        s_wready,
    input logic [DATA_CHECK_WIDTH-1:0] s_wdata,

    // DOWNSTREAM W
    input logic                        m_wvalid,
    input logic                        m_wready,
    input logic [DATA_CHECK_WIDTH-1:0] m_wdata,
    input logic                        m_wlast,

    // DOWNSTREAM B
    input logic                m_bvalid,
    input logic                m_bready,
    input logic [ID_WIDTH-1:0] m_bid,
    input logic [         1:0] m_bresp,

    // UPSTREAM B
    input logic                s_bvalid,
    input logic                s_bready,
    input logic [ID_WIDTH-1:0] s_bid,
    input logic [         1:0] s_bresp,

    // CHANNEL TO RESPONSE UNIT
    input logic                     err_valid,
    input logic [     ID_WIDTH-1:0] err_id,
    input logic [AXI_LEN_WIDTH-1:0] err_len,
    input logic                     err_done,
    input logic                     complete,

    // DRAIN
    input logic drain_start,
    input logic old_zero,

    input logic open
);

  localparam int unsigned NUM_IDS = 2 ** ID_WIDTH;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned BEAT_COUNT_WIDTH = $clog2(BEATS + 1);
  localparam int unsigned TOTAL_WIDTH = $clog2(DEPTH * (NUM_IDS + 1) + MAX_OPEN + 1);
  localparam int unsigned CHECK_LAST_WIDTH = PAGE_4K_WIDTH + AXI_LEN_WIDTH + 8;

  // Accepted, not yet issued downstream nor answered with an error, in acceptance order
  typedef struct packed {
    logic [ID_WIDTH-1:0]        id;
    logic [LEN_WIDTH-1:0]       len;
    logic                       check_error;  // failed the acceptance checks
    logic                       taken;
    logic                       fault;
    logic                       old;
    logic                       stale;
    logic [PPN_CHECK_WIDTH-1:0] ppn;
  } pending_t;

  // Issued downstream, waiting for its B upstream
  typedef struct packed {
    logic old;
    logic stale;
  } issued_t;

  // Accepted, W beats still owed, in acceptance order
  typedef struct packed {
    logic [LEN_WIDTH-1:0] len;
    logic                 taken;
    logic                 drop;
  } owed_t;

  // W beat passed on and not yet seen downstream
  typedef struct packed {
    logic [DATA_CHECK_WIDTH-1:0] data;
    logic                        last;
  } forward_t;

  // Downstream B not yet passed upstream
  typedef struct packed {
    logic [ID_WIDTH-1:0] id;
    logic [1:0]          resp;
  } response_t;

  // HANDSHAKES
  logic accept;
  logic core_request;
  logic take;
  logic issue;
  logic up_w;
  logic down_w;
  logic down_b;
  logic up_b;

  assign accept       = s_axvalid && s_axready;
  assign core_request = core_req_valid && core_req_ready;
  assign take         = core_rsp_valid && core_rsp_ready;
  assign issue        = m_axvalid && m_axready;
  assign up_w         = s_wvalid && s_wready;
  assign down_w       = m_wvalid && m_wready;
  assign down_b       = m_bvalid && m_bready;
  assign up_b         = s_bvalid && s_bready;

  // ACCEPTANCE CHECKS
  logic [CHECK_LAST_WIDTH-1:0] first_byte;
  logic [CHECK_LAST_WIDTH-1:0] last_byte;
  logic                        crossing;
  logic                        check_error;

  assign first_byte = CHECK_LAST_WIDTH'(s_axoffset) & ~((CHECK_LAST_WIDTH'(1) << s_axsize) - 1'b1);
  assign last_byte = first_byte + ((CHECK_LAST_WIDTH'(s_axlen) + 1'b1) << s_axsize) - 1'b1;
  assign crossing = (s_axburst == AXI_BURST_INCR) && ((last_byte >> PAGE_4K_WIDTH) != '0);
  assign check_error = (dev_mode == DEV_OFF) || (dev_mode == DEV_RESERVED) || crossing;

  // SHADOW STATE
  pending_t [DEPTH-1:0] pending_q;
  pending_t [DEPTH-1:0] pending_d;
  logic [COUNT_WIDTH-1:0] pending_count_q;
  logic [COUNT_WIDTH-1:0] pending_count_d;
  logic [COUNT_WIDTH-1:0] taken_count_q;  // taken entries lead the pending list
  logic [COUNT_WIDTH-1:0] taken_count_d;

  issued_t [NUM_IDS-1:0][DEPTH-1:0] issued_q;
  issued_t [NUM_IDS-1:0][DEPTH-1:0] issued_d;
  logic [NUM_IDS-1:0][COUNT_WIDTH-1:0] issued_count_q;
  logic [NUM_IDS-1:0][COUNT_WIDTH-1:0] issued_count_d;

  owed_t [DEPTH-1:0] owed_q;
  owed_t [DEPTH-1:0] owed_d;
  logic [COUNT_WIDTH-1:0] owed_count_q;
  logic [COUNT_WIDTH-1:0] owed_count_d;
  logic [COUNT_WIDTH-1:0] owed_taken_q;  // taken entries lead the owed list
  logic [COUNT_WIDTH-1:0] owed_taken_d;
  logic [LEN_WIDTH-1:0] owed_beats_q;  // beats of the owed head taken upstream

  forward_t [BEATS-1:0] forward_q;
  forward_t [BEATS-1:0] forward_d;
  logic [BEAT_COUNT_WIDTH-1:0] forward_count_q;
  logic [BEAT_COUNT_WIDTH-1:0] forward_count_d;

  response_t [BEATS-1:0] response_q;
  response_t [BEATS-1:0] response_d;
  logic [BEAT_COUNT_WIDTH-1:0] response_count_q;
  logic [BEAT_COUNT_WIDTH-1:0] response_count_d;

  // VIEW OF THE SHADOW
  // Heads are seen with this cycle's take applied, so that an AW driven straight from the core's
  // response flops, or a W beat let through in the take cycle, finds its outcome.
  pending_t head;
  logic take_drop;  // the AW taken in this cycle is an error
  logic head_valid;
  logic head_error;
  owed_t owed_head;
  logic owed_valid;
  logic owed_last;
  forward_t up_beat;
  forward_t down_expected;
  logic down_expected_valid;
  logic [NUM_IDS-1:0] id_issued;
  logic any_issued;
  logic error_b;
  logic old_open;
  logic stale_open;
  logic [TOTAL_WIDTH-1:0] total_open;

  always_comb begin
    take_drop = core_rsp_fault != FAULT_NONE;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if ((COUNT_WIDTH'(entry) == taken_count_q) && pending_q[entry].check_error) take_drop = 1'b1;
    end

    head = pending_q[0];
    if (take && (taken_count_q == '0)) begin
      head.taken = 1'b1;
      head.fault = core_rsp_fault != FAULT_NONE;
      head.stale = core_rsp_stale;
      head.ppn   = core_rsp_ppn;
    end
    if (drain_start) head.old = head.taken;

    owed_head = owed_q[0];
    if (take && (owed_taken_q == '0)) begin
      owed_head.taken = 1'b1;
      owed_head.drop  = take_drop;
    end
  end

  assign head_valid = pending_count_q != '0;
  assign head_error = head_valid && head.taken && (head.check_error || head.fault);
  assign owed_valid = owed_count_q != '0;
  assign owed_last = owed_beats_q == owed_head.len;

  assign up_beat.data = s_wdata;
  assign up_beat.last = owed_last;

  // A beat may pass through in the cycle it is taken upstream.
  assign down_expected_valid = (forward_count_q != '0) || (up_w && !owed_head.drop);
  assign down_expected = (forward_count_q != '0) ? forward_q[0] : up_beat;

  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) id_issued[id] = issued_count_q[id] != '0;
  end

  assign any_issued = |id_issued;

  // A B of an ID with nothing issued can only be an error response.
  assign error_b = up_b && !id_issued[s_bid];

  always_comb begin
    old_open   = 1'b0;
    stale_open = 1'b0;
    total_open = TOTAL_WIDTH'(pending_count_q);
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (COUNT_WIDTH'(entry) < pending_count_q) begin
        if (pending_q[entry].old) old_open = 1'b1;
        if (pending_q[entry].old && pending_q[entry].stale) stale_open = 1'b1;
      end
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      total_open = total_open + TOTAL_WIDTH'(issued_count_q[id]);
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (COUNT_WIDTH'(entry) < issued_count_q[id]) begin
          if (issued_q[id][entry].old) old_open = 1'b1;
          if (issued_q[id][entry].old && issued_q[id][entry].stale) stale_open = 1'b1;
        end
      end
    end
  end

  // PENDING LIST
  always_comb begin
    logic     pop;
    pending_t incoming;

    pop             = issue || error_b;
    pending_d       = pending_q;
    pending_count_d = pending_count_q;
    taken_count_d   = taken_count_q;

    if (take) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (COUNT_WIDTH'(entry) == taken_count_q) begin
          pending_d[entry].taken = 1'b1;
          pending_d[entry].fault = core_rsp_fault != FAULT_NONE;
          pending_d[entry].stale = core_rsp_stale;
          pending_d[entry].ppn   = core_rsp_ppn;
        end
      end
      taken_count_d = taken_count_d + 1'b1;
    end

    if (pop) begin
      for (int entry = 0; entry < DEPTH - 1; entry++) pending_d[entry] = pending_d[entry+1];
      pending_count_d = pending_count_d - 1'b1;
      taken_count_d   = taken_count_d - 1'b1;
    end

    incoming             = '0;
    incoming.id          = s_axid;
    incoming.len         = s_axlen[LEN_WIDTH-1:0];
    incoming.check_error = check_error;
    if (accept) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (COUNT_WIDTH'(entry) == pending_count_d) pending_d[entry] = incoming;
      end
      pending_count_d = pending_count_d + 1'b1;
    end

    if (drain_start) begin
      for (int entry = 0; entry < DEPTH; entry++) pending_d[entry].old = pending_d[entry].taken;
    end
  end

  // ISSUED LISTS, ONE PER ID
  always_comb begin
    issued_t incoming;

    issued_d       = issued_q;
    issued_count_d = issued_count_q;

    if (up_b && !error_b) begin
      for (int entry = 0; entry < DEPTH - 1; entry++) begin
        issued_d[s_bid][entry] = issued_d[s_bid][entry+1];
      end
      issued_count_d[s_bid] = issued_count_d[s_bid] - 1'b1;
    end

    incoming.old   = head.old;
    incoming.stale = head.stale;
    if (issue) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (COUNT_WIDTH'(entry) == issued_count_d[m_axid]) issued_d[m_axid][entry] = incoming;
      end
      issued_count_d[m_axid] = issued_count_d[m_axid] + 1'b1;
    end

    if (drain_start) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        for (int entry = 0; entry < DEPTH; entry++) issued_d[id][entry].old = 1'b1;
      end
    end
  end

  // OWED W BURSTS
  always_comb begin
    owed_t incoming;

    owed_d       = owed_q;
    owed_count_d = owed_count_q;
    owed_taken_d = owed_taken_q;

    if (take) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (COUNT_WIDTH'(entry) == owed_taken_q) begin
          owed_d[entry].taken = 1'b1;
          owed_d[entry].drop  = take_drop;
        end
      end
      owed_taken_d = owed_taken_d + 1'b1;
    end

    if (up_w && owed_last) begin
      for (int entry = 0; entry < DEPTH - 1; entry++) owed_d[entry] = owed_d[entry+1];
      owed_count_d = owed_count_d - 1'b1;
      owed_taken_d = owed_taken_d - 1'b1;
    end

    incoming     = '0;
    incoming.len = s_axlen[LEN_WIDTH-1:0];
    if (accept) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (COUNT_WIDTH'(entry) == owed_count_d) owed_d[entry] = incoming;
      end
      owed_count_d = owed_count_d + 1'b1;
    end
  end

  // FORWARDED W BEATS AND DOWNSTREAM B, IN ORDER
  always_comb begin
    response_t incoming;

    forward_d        = forward_q;
    forward_count_d  = forward_count_q;
    response_d       = response_q;
    response_count_d = response_count_q;

    if (down_w && (forward_count_q != '0)) begin
      for (int entry = 0; entry < BEATS - 1; entry++) forward_d[entry] = forward_d[entry+1];
      forward_count_d = forward_count_d - 1'b1;
    end
    if (up_w && !owed_head.drop && !(down_w && (forward_count_q == '0))) begin
      for (int entry = 0; entry < BEATS; entry++) begin
        if (BEAT_COUNT_WIDTH'(entry) == forward_count_d) forward_d[entry] = up_beat;
      end
      forward_count_d = forward_count_d + 1'b1;
    end

    if (up_b && !error_b) begin
      for (int entry = 0; entry < BEATS - 1; entry++) response_d[entry] = response_d[entry+1];
      response_count_d = response_count_d - 1'b1;
    end
    incoming.id   = m_bid;
    incoming.resp = m_bresp;
    if (down_b) begin
      for (int entry = 0; entry < BEATS; entry++) begin
        if (BEAT_COUNT_WIDTH'(entry) == response_count_d) response_d[entry] = incoming;
      end
      response_count_d = response_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_count_q  <= '0;
      taken_count_q    <= '0;
      issued_count_q   <= '0;
      owed_count_q     <= '0;
      owed_taken_q     <= '0;
      owed_beats_q     <= '0;
      forward_count_q  <= '0;
      response_count_q <= '0;
    end else begin
      pending_count_q  <= pending_count_d;
      taken_count_q    <= taken_count_d;
      issued_count_q   <= issued_count_d;
      owed_count_q     <= owed_count_d;
      owed_taken_q     <= owed_taken_d;
      forward_count_q  <= forward_count_d;
      response_count_q <= response_count_d;
      if (up_w && owed_last) owed_beats_q <= '0;
      else if (up_w) owed_beats_q <= owed_beats_q + 1'b1;
    end
  end

  // Entries beyond the counts are never read, so the lists need no reset.
  always_ff @(posedge clk) begin
    pending_q  <= pending_d;
    issued_q   <= issued_d;
    owed_q     <= owed_d;
    forward_q  <= forward_d;
    response_q <= response_d;
  end

  // EXPECTED BEHAVIOUR
  logic issue_ok;
  logic error_ok;
  logic error_b_ok;
  logic pass_b_ok;
  logic up_w_ok;
  logic down_w_ok;

  // The presented AW is the pending head, translated and free of errors.
  assign issue_ok = head_valid && head.taken && !head.check_error && !head.fault &&
      (m_axid == head.id) && (m_axlen == AXI_LEN_WIDTH'(head.len)) && (m_axppn == head.ppn);

  // The error hand-off waits until every issued transaction of the channel has completed.
  assign error_ok = head_error && (err_id == head.id) &&
      (err_len == AXI_LEN_WIDTH'(head.len)) && !any_issued;

  // An error B answers the pending head after every earlier transaction and after its own W
  // beats, which are then no longer owed.
  assign error_b_ok = head_error && (s_bid == head.id) && !any_issued && err_valid &&
      (s_bresp == AXI_RESP_SLVERR) && (owed_count_q < pending_count_q);

  // A pass-through B is the oldest downstream B.
  assign pass_b_ok = (response_count_q != '0) && (response_q[0].id == s_bid) &&
      (response_q[0].resp == s_bresp);

  // W beats are taken only for an AW whose outcome is known.
  assign up_w_ok = owed_valid && owed_head.taken;

  // Downstream W beats are the forwarded beats in order, with WLAST on each burst's last.
  assign down_w_ok = down_expected_valid && (m_wdata == down_expected.data) &&
      (m_wlast == down_expected.last);

`ifdef FORMAL

  logic                        past_aw_waiting_q;
  logic [        ID_WIDTH-1:0] past_m_axid_q;
  logic [ PPN_CHECK_WIDTH-1:0] past_m_axppn_q;
  logic [   AXI_LEN_WIDTH-1:0] past_m_axlen_q;
  logic                        past_w_waiting_q;
  logic [DATA_CHECK_WIDTH-1:0] past_m_wdata_q;
  logic                        past_m_wlast_q;
  logic                        past_err_waiting_q;
  logic [        ID_WIDTH-1:0] past_err_id_q;
  logic [   AXI_LEN_WIDTH-1:0] past_err_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_aw_waiting_q  <= 1'b0;
      past_w_waiting_q   <= 1'b0;
      past_err_waiting_q <= 1'b0;
    end else begin
      past_aw_waiting_q  <= m_axvalid && !m_axready;
      past_w_waiting_q   <= m_wvalid && !m_wready;
      past_err_waiting_q <= err_valid && !err_done;
    end
    past_m_axid_q  <= m_axid;
    past_m_axppn_q <= m_axppn;
    past_m_axlen_q <= m_axlen;
    past_m_wdata_q <= m_wdata;
    past_m_wlast_q <= m_wlast;
    past_err_id_q  <= err_id;
    past_err_len_q <= err_len;
  end

  always_comb begin
    if (rst_n) begin
      // acceptance and take
      aw_accept_is_core_request : assert (accept == core_request);
      aw_accept_tracked : assert (!accept || (TOTAL_WIDTH'(pending_count_q) < TOTAL_WIDTH'(DEPTH)));
      aw_take_of_accepted : assert (!take || (taken_count_q < pending_count_q));
      aw_open_within_limit : assert (total_open <= TOTAL_WIDTH'(MAX_OPEN));

      // downstream issue
      aw_issue_in_order : assert (!m_axvalid || issue_ok);
      aw_issue_held_until_ready :
      assert (!past_aw_waiting_q || (m_axvalid && (m_axid == past_m_axid_q) &&
                                     (m_axppn == past_m_axppn_q) && (m_axlen == past_m_axlen_q)));

      // W routing
      w_taken_after_outcome : assert (!up_w || up_w_ok);
      w_forwarded_in_order : assert (!m_wvalid || down_w_ok);
      w_held_until_ready :
      assert (!past_w_waiting_q || (m_wvalid && (m_wdata == past_m_wdata_q) &&
                                    (m_wlast == past_m_wlast_q)));
      w_path_depth : assert (!up_w || (forward_count_q < BEAT_COUNT_WIDTH'(BEATS)));

      // error hand-off and B
      aw_error_after_issued_complete : assert (!err_valid || error_ok);
      aw_error_held_until_done :
      assert (!past_err_waiting_q || (err_valid && (err_id == past_err_id_q) &&
                                      (err_len == past_err_len_q)));
      aw_error_done_on_b : assert (err_done == error_b);
      aw_complete_on_b : assert (complete == up_b);
      error_b_in_order : assert (!error_b || error_b_ok);
      pass_b_in_order : assert (!(up_b && !error_b) || pass_b_ok);
      b_path_depth : assert (!down_b || (response_count_q < BEAT_COUNT_WIDTH'(BEATS)));
      aw_open_seen : assert ((total_open == '0) || open);

      // drain
      aw_old_zero_exact : assert (old_zero == !old_open);
      aw_one_drain_at_a_time : assert (!drain_start || old_zero);
      aw_new_issue_held : assert (old_zero || !m_axvalid || head.old);
      aw_new_error_held : assert (old_zero || !err_valid || head.old);
      aw_no_stale_after_drain : assert (!old_zero || !stale_open);
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0));

  // ACCEPTANCE AND TAKE
  aw_accept_is_core_request :
  assert property (accept == core_request);

  aw_accept_tracked :
  assert property (accept |-> pending_count_q < COUNT_WIDTH'(DEPTH));

  aw_take_of_accepted :
  assert property (take |-> taken_count_q < pending_count_q);

  aw_open_within_limit :
  assert property (total_open <= TOTAL_WIDTH'(MAX_OPEN));

  // DOWNSTREAM ISSUE
  aw_issue_in_order :
  assert property (m_axvalid |-> issue_ok);

  aw_issue_held_until_ready :
  assert property (m_axvalid && !m_axready |=> m_axvalid && $stable(
      m_axid
  ) && $stable(
      m_axppn
  ) && $stable(
      m_axlen
  ));

  // W ROUTING
  w_taken_after_outcome :
  assert property (up_w |-> up_w_ok);

  w_forwarded_in_order :
  assert property (m_wvalid |-> down_w_ok);

  w_held_until_ready :
  assert property (m_wvalid && !m_wready |=> m_wvalid && $stable(m_wdata) && $stable(m_wlast));

  w_path_depth :
  assert property (up_w |-> forward_count_q < BEAT_COUNT_WIDTH'(BEATS));

  // ERROR HAND-OFF AND B
  aw_error_after_issued_complete :
  assert property (err_valid |-> error_ok);

  aw_error_held_until_done :
  assert property (err_valid && !err_done |=> err_valid && $stable(err_id) && $stable(err_len));

  aw_error_done_on_b :
  assert property (err_done == error_b);

  aw_complete_on_b :
  assert property (complete == up_b);

  error_b_in_order :
  assert property (error_b |-> error_b_ok);

  pass_b_in_order :
  assert property (up_b && !error_b |-> pass_b_ok);

  b_path_depth :
  assert property (down_b |-> response_count_q < BEAT_COUNT_WIDTH'(BEATS));

  aw_open_seen :
  assert property (total_open != '0 |-> open);

  // DRAIN
  aw_old_zero_exact :
  assert property (old_zero == !old_open);

  aw_one_drain_at_a_time :
  assert property (drain_start |-> old_zero);

  aw_new_issue_held :
  assert property (!old_zero && m_axvalid |-> head.old);

  aw_new_error_held :
  assert property (!old_zero && err_valid |-> head.old);

  aw_no_stale_after_drain :
  assert property (old_zero |-> !stale_open);

`endif

endmodule

// Transaction order of one read channel, from its upstream AR to its upstream R.
module bg_iommu_order_checker
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH         = 4,
    parameter int unsigned DEPTH            = MAX_OPEN,        // open transactions tracked
    parameter int unsigned BEATS            = 4,               // downstream beats in the R path
    parameter int unsigned PPN_CHECK_WIDTH  = PPN_WIDTH,
    parameter int unsigned DATA_CHECK_WIDTH = DMA_DATA_WIDTH,
    parameter int unsigned LEN_WIDTH        = AXI_LEN_WIDTH    // burst lengths seen
) (
    input logic clk,
    input logic rst_n,

    // UPSTREAM AR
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

    // DOWNSTREAM AR
    input logic                       m_axvalid,
    input logic                       m_axready,
    input logic [       ID_WIDTH-1:0] m_axid,
    input logic [PPN_CHECK_WIDTH-1:0] m_axppn,
    input logic [  AXI_LEN_WIDTH-1:0] m_axlen,

    // DOWNSTREAM R
    input logic                        m_rvalid,
    input logic                        m_rready,
    input logic [        ID_WIDTH-1:0] m_rid,
    input logic [DATA_CHECK_WIDTH-1:0] m_rdata,
    input logic [                 1:0] m_rresp,
    input logic                        m_rlast,

    // UPSTREAM R
    input logic                      s_rvalid,
    input logic                      s_rready,
    input logic [      ID_WIDTH-1:0] s_rid,
    input logic [DMA_DATA_WIDTH-1:0] s_rdata,
    input logic [               1:0] s_rresp,
    input logic                      s_rlast,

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

  // Issued downstream, waiting for its last upstream R beat
  typedef struct packed {
    logic [LEN_WIDTH-1:0] len;
    logic                 old;
    logic                 stale;
  } issued_t;

  // Downstream R beat not yet passed upstream
  typedef struct packed {
    logic [ID_WIDTH-1:0]         id;
    logic [1:0]                  resp;
    logic                        last;
    logic [DATA_CHECK_WIDTH-1:0] data;
  } beat_t;

  // HANDSHAKES
  logic accept;
  logic core_request;
  logic take;
  logic issue;
  logic down_beat;
  logic up_beat;
  logic up_last;

  assign accept       = s_axvalid && s_axready;
  assign core_request = core_req_valid && core_req_ready;
  assign take         = core_rsp_valid && core_rsp_ready;
  assign issue        = m_axvalid && m_axready;
  assign down_beat    = m_rvalid && m_rready;
  assign up_beat      = s_rvalid && s_rready;
  assign up_last      = up_beat && s_rlast;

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
  logic [NUM_IDS-1:0][LEN_WIDTH-1:0] issued_beats_q;  // beats of the ID's head passed up
  logic [NUM_IDS-1:0][LEN_WIDTH-1:0] issued_beats_d;

  beat_t [BEATS-1:0] beat_q;
  beat_t [BEATS-1:0] beat_d;
  logic [BEAT_COUNT_WIDTH-1:0] beat_count_q;
  logic [BEAT_COUNT_WIDTH-1:0] beat_count_d;

  logic [LEN_WIDTH-1:0] error_beats_q;  // error beats of the pending head passed up

  // VIEW OF THE SHADOW
  pending_t head;
  logic head_valid;
  logic head_error;
  logic [NUM_IDS-1:0] id_issued;
  logic any_issued;
  logic any_burst_open;
  logic error_beat;
  logic error_last;
  logic old_open;
  logic stale_open;
  logic [TOTAL_WIDTH-1:0] total_open;
  beat_t beat_head;
  logic [LEN_WIDTH-1:0] rid_head_len;

  // The head as seen in this cycle, so that an AR driven straight from the core's response
  // flops in its take cycle finds its translation.
  always_comb begin
    head = pending_q[0];
    if (take && (taken_count_q == '0)) begin
      head.taken = 1'b1;
      head.fault = core_rsp_fault != FAULT_NONE;
      head.stale = core_rsp_stale;
      head.ppn   = core_rsp_ppn;
    end
    if (drain_start) head.old = head.taken;
  end

  assign head_valid = pending_count_q != '0;
  assign head_error = head_valid && head.taken && (head.check_error || head.fault);
  assign beat_head = beat_q[0];
  assign rid_head_len = issued_q[s_rid][0].len;

  always_comb begin
    any_burst_open = 1'b0;
    for (int id = 0; id < NUM_IDS; id++) begin
      id_issued[id] = issued_count_q[id] != '0;
      if (issued_beats_q[id] != '0) any_burst_open = 1'b1;
    end
  end

  assign any_issued = |id_issued;

  // A beat of an ID with nothing issued can only be an error response.
  assign error_beat = up_beat && !id_issued[s_rid];
  assign error_last = error_beat && s_rlast;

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
  // The take marks the oldest untaken entry, issue or the last error beat pops the head, and
  // the acceptance appends. A command marks every entry taken up to its cycle D as old.
  always_comb begin
    logic pop;
    pending_t incoming;

    pop = issue || error_last;
    pending_d = pending_q;
    pending_count_d = pending_count_q;
    taken_count_d = taken_count_q;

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
    issued_beats_d = issued_beats_q;

    if (up_beat && !error_beat) begin
      if (s_rlast) begin
        for (int entry = 0; entry < DEPTH - 1; entry++) begin
          issued_d[s_rid][entry] = issued_d[s_rid][entry+1];
        end
        issued_count_d[s_rid] = issued_count_d[s_rid] - 1'b1;
        issued_beats_d[s_rid] = '0;
      end else begin
        issued_beats_d[s_rid] = issued_beats_d[s_rid] + 1'b1;
      end
    end

    incoming.len   = head.len;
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

  // DOWNSTREAM BEATS IN ARRIVAL ORDER
  always_comb begin
    beat_t incoming;

    beat_d       = beat_q;
    beat_count_d = beat_count_q;

    if (up_beat && !error_beat) begin
      for (int entry = 0; entry < BEATS - 1; entry++) beat_d[entry] = beat_d[entry+1];
      beat_count_d = beat_count_d - 1'b1;
    end

    incoming.id   = m_rid;
    incoming.resp = m_rresp;
    incoming.last = m_rlast;
    incoming.data = m_rdata;
    if (down_beat) begin
      for (int entry = 0; entry < BEATS; entry++) begin
        if (BEAT_COUNT_WIDTH'(entry) == beat_count_d) beat_d[entry] = incoming;
      end
      beat_count_d = beat_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_count_q <= '0;
      taken_count_q   <= '0;
      issued_count_q  <= '0;
      issued_beats_q  <= '0;
      beat_count_q    <= '0;
      error_beats_q   <= '0;
    end else begin
      pending_count_q <= pending_count_d;
      taken_count_q   <= taken_count_d;
      issued_count_q  <= issued_count_d;
      issued_beats_q  <= issued_beats_d;
      beat_count_q    <= beat_count_d;
      if (error_last) error_beats_q <= '0;
      else if (error_beat) error_beats_q <= error_beats_q + 1'b1;
    end
  end

  // Entries beyond the counts are never read, so the lists need no reset.
  always_ff @(posedge clk) begin
    pending_q <= pending_d;
    issued_q  <= issued_d;
    beat_q    <= beat_d;
  end

  // EXPECTED BEHAVIOUR
  logic issue_ok;
  logic error_ok;
  logic error_beat_ok;
  logic pass_beat_ok;

  // The presented AR is the pending head, translated and free of errors.
  assign issue_ok = head_valid && head.taken && !head.check_error && !head.fault &&
      (m_axid == head.id) && (m_axlen == AXI_LEN_WIDTH'(head.len)) &&
      (m_axppn == head.ppn);

  // The error hand-off waits until every issued transaction of the channel has completed.
  assign error_ok = head_error && (err_id == head.id) && (err_len == AXI_LEN_WIDTH'(head.len)) && !any_issued;

  // An error beat answers the pending head after every earlier transaction, between bursts.
  assign error_beat_ok = head_error && (s_rid == head.id) && !any_issued && !any_burst_open &&
      err_valid && (s_rresp == AXI_RESP_SLVERR) && (s_rdata == '0) &&
      (s_rlast == (error_beats_q == head.len));

  // A pass-through beat is the oldest downstream beat and answers its ID's oldest transaction.
  assign pass_beat_ok = (beat_count_q != '0) && (error_beats_q == '0) &&
      (beat_head.id == s_rid) && (beat_head.resp == s_rresp) && (beat_head.last == s_rlast) &&
      (beat_head.data == s_rdata[DATA_CHECK_WIDTH-1:0]) &&
      (s_rlast == (issued_beats_q[s_rid] == rid_head_len));

`ifdef FORMAL

  logic                       past_ar_waiting_q;
  logic [       ID_WIDTH-1:0] past_m_axid_q;
  logic [PPN_CHECK_WIDTH-1:0] past_m_axppn_q;
  logic [  AXI_LEN_WIDTH-1:0] past_m_axlen_q;
  logic                       past_err_waiting_q;
  logic [       ID_WIDTH-1:0] past_err_id_q;
  logic [  AXI_LEN_WIDTH-1:0] past_err_len_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_ar_waiting_q  <= 1'b0;
      past_err_waiting_q <= 1'b0;
    end else begin
      past_ar_waiting_q  <= m_axvalid && !m_axready;
      past_err_waiting_q <= err_valid && !err_done;
    end
    past_m_axid_q  <= m_axid;
    past_m_axppn_q <= m_axppn;
    past_m_axlen_q <= m_axlen;
    past_err_id_q  <= err_id;
    past_err_len_q <= err_len;
  end

  always_comb begin
    if (rst_n) begin
      // acceptance and take
      accept_is_core_request : assert (accept == core_request);
      accept_tracked : assert (!accept || (TOTAL_WIDTH'(pending_count_q) < TOTAL_WIDTH'(DEPTH)));
      take_of_accepted : assert (!take || (taken_count_q < pending_count_q));
      open_within_limit : assert (total_open <= TOTAL_WIDTH'(MAX_OPEN));

      // downstream issue
      issue_in_order : assert (!m_axvalid || issue_ok);
      issue_held_until_ready :
      assert (!past_ar_waiting_q || (m_axvalid && (m_axid == past_m_axid_q) &&
                                     (m_axppn == past_m_axppn_q) &&
                                     (m_axlen == past_m_axlen_q)));

      // error hand-off
      error_after_issued_complete : assert (!err_valid || error_ok);
      error_held_until_done :
      assert (!past_err_waiting_q || (err_valid && (err_id == past_err_id_q) &&
                                      (err_len == past_err_len_q)));
      error_done_on_last_beat : assert (err_done == error_last);
      complete_on_last_beat : assert (complete == up_last);

      // upstream R
      error_beat_in_order : assert (!error_beat || error_beat_ok);
      pass_beat_in_order : assert (!(up_beat && !error_beat) || pass_beat_ok);
      r_path_depth : assert (!down_beat || (beat_count_q < BEAT_COUNT_WIDTH'(BEATS)));
      open_seen : assert ((total_open == '0) || open);

      // drain
      old_zero_exact : assert (old_zero == !old_open);
      one_drain_at_a_time : assert (!drain_start || old_zero);
      new_issue_held : assert (old_zero || !m_axvalid || head.old);
      new_error_held : assert (old_zero || !err_valid || head.old);
      no_stale_after_drain : assert (!old_zero || !stale_open);
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0));

  // ACCEPTANCE AND TAKE
  accept_is_core_request :
  assert property (accept == core_request);

  accept_tracked :
  assert property (accept |-> pending_count_q < COUNT_WIDTH'(DEPTH));

  take_of_accepted :
  assert property (take |-> taken_count_q < pending_count_q);

  open_within_limit :
  assert property (total_open <= TOTAL_WIDTH'(MAX_OPEN));

  // DOWNSTREAM ISSUE
  issue_in_order :
  assert property (m_axvalid |-> issue_ok);

  issue_held_until_ready :
  assert property (m_axvalid && !m_axready |=> m_axvalid && $stable(
      m_axid
  ) && $stable(
      m_axppn
  ) && $stable(
      m_axlen
  ));

  // ERROR HAND-OFF
  error_after_issued_complete :
  assert property (err_valid |-> error_ok);

  error_held_until_done :
  assert property (err_valid && !err_done |=> err_valid && $stable(err_id) && $stable(err_len));

  error_done_on_last_beat :
  assert property (err_done == error_last);

  complete_on_last_beat :
  assert property (complete == up_last);

  // UPSTREAM R
  error_beat_in_order :
  assert property (error_beat |-> error_beat_ok);

  pass_beat_in_order :
  assert property (up_beat && !error_beat |-> pass_beat_ok);

  r_path_depth :
  assert property (down_beat |-> beat_count_q < BEAT_COUNT_WIDTH'(BEATS));

  open_seen :
  assert property (total_open != '0 |-> open);

  // DRAIN
  old_zero_exact :
  assert property (old_zero == !old_open);

  one_drain_at_a_time :
  assert property (drain_start |-> old_zero);

  new_issue_held :
  assert property (!old_zero && m_axvalid |-> head.old);

  new_error_held :
  assert property (!old_zero && err_valid |-> head.old);

  no_stale_after_drain :
  assert property (old_zero |-> !stale_open);

`endif

endmodule

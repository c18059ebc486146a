// Response bound of one address channel, counted for its oldest open transaction.
module bg_iommu_bound_checker
  import bg_iommu_pkg::*;
#(
    parameter int unsigned ID_WIDTH   = 4,
    parameter bit          IS_WRITE   = 1'b0,
    parameter int unsigned DEPTH      = MAX_OPEN,       // open transactions tracked
    parameter int unsigned LEN_WIDTH  = AXI_LEN_WIDTH,  // burst lengths seen
    parameter int unsigned AGE_WIDTH  = 12,
    parameter int unsigned STEP_BASE  = 3,              // one step, in cycles not blocked
    parameter string       NAME       = "channel"
) (
    input logic clk,
    input logic rst_n,

    // UPSTREAM ADDRESS
    input logic                     s_axvalid,
    input logic                     s_axready,
    input logic [     ID_WIDTH-1:0] s_axid,
    input logic [AXI_LEN_WIDTH-1:0] s_axlen,

    // CORE PORT
    input logic core_rsp_valid,
    input logic core_rsp_ready,
    input logic core_rsp_error,  // the take makes an error transaction

    // DOWNSTREAM ADDRESS
    input logic m_axvalid,
    input logic m_axready,

    // DOWNSTREAM RESPONSE, R or B
    input logic                m_valid,
    input logic                m_ready,
    input logic [ID_WIDTH-1:0] m_id,
    input logic                m_last,

    // UPSTREAM RESPONSE, R or B
    input logic                s_valid,
    input logic                s_ready,
    input logic [ID_WIDTH-1:0] s_id,
    input logic                s_last,

    // W BEATS, writes only
    input logic s_wvalid,
    input logic s_wready,
    input logic s_wlast,
    input logic m_wvalid,
    input logic m_wready,
    input logic m_wlast
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [AGE_WIDTH-1:0] AGE_MAX = '1;

  // Open transaction, oldest first
  typedef struct packed {
    logic [ID_WIDTH-1:0]  id;
    logic [LEN_WIDTH-1:0] len;
    logic                 taken;
    logic                 error;
    logic                 issued;
    logic                 down_done;  // last R beat or B received downstream
    logic                 w_up_done;  // last W beat taken upstream
    logic                 w_down_done;  // last W beat sent downstream
  } entry_t;

  // HANDSHAKES
  logic accept;
  logic take;
  logic issue;
  logic down_last;
  logic up_last;
  logic w_up_last;
  logic w_down_last;

  assign accept      = s_axvalid && s_axready;
  assign take        = core_rsp_valid && core_rsp_ready;
  assign issue       = m_axvalid && m_axready;
  assign down_last   = m_valid && m_ready && m_last;
  assign up_last     = s_valid && s_ready && s_last;
  assign w_up_last   = IS_WRITE && s_wvalid && s_wready && s_wlast;
  assign w_down_last = IS_WRITE && m_wvalid && m_wready && m_wlast;

  // OPEN LIST
  entry_t [DEPTH-1:0] entry_q;
  entry_t [DEPTH-1:0] entry_d;
  logic [COUNT_WIDTH-1:0] count_q;
  logic [COUNT_WIDTH-1:0] count_d;
  logic up_last_open;  // the response found an open transaction of its ID
  logic front_done;
  logic [COUNT_WIDTH-1:0] answered;

  always_comb begin
    logic   found_take;
    logic   found_issue;
    logic   found_down;
    logic   found_up;
    logic   found_w_up;
    logic   found_w_down;
    entry_t incoming;

    entry_d = entry_q;
    count_d = count_q;
    found_take = 1'b0;
    found_issue = 1'b0;
    found_down = 1'b0;
    found_up = 1'b0;
    found_w_up = 1'b0;
    found_w_down = 1'b0;
    answered = '0;

    // Each event belongs to the oldest entry that still waits for it.
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (COUNT_WIDTH'(entry) < count_q) begin
        if (take && !found_take && !entry_q[entry].taken) begin
          entry_d[entry].taken = 1'b1;
          entry_d[entry].error = core_rsp_error;
          found_take = 1'b1;
        end
        if (issue && !found_issue && !entry_q[entry].issued && !entry_q[entry].error) begin
          entry_d[entry].issued = 1'b1;
          found_issue = 1'b1;
        end
        if (down_last && !found_down && (entry_q[entry].id == m_id) && entry_q[entry].issued &&
            !entry_q[entry].down_done) begin
          entry_d[entry].down_done = 1'b1;
          found_down = 1'b1;
        end
        if (up_last && !found_up && (entry_q[entry].id == s_id)) begin
          answered = COUNT_WIDTH'(entry);
          found_up = 1'b1;
        end
        if (w_up_last && !found_w_up && !entry_q[entry].w_up_done) begin
          entry_d[entry].w_up_done = 1'b1;
          found_w_up = 1'b1;
        end
        if (w_down_last && !found_w_down && entry_q[entry].taken && !entry_q[entry].error &&
            !entry_q[entry].w_down_done) begin
          entry_d[entry].w_down_done = 1'b1;
          found_w_down = 1'b1;
        end
      end
    end
    up_last_open = found_up;

    // The answered entry leaves, and the younger ones move up.
    front_done = found_up && (answered == '0);
    if (found_up) begin
      for (int entry = 0; entry < DEPTH - 1; entry++) begin
        if (COUNT_WIDTH'(entry) >= answered) entry_d[entry] = entry_d[entry+1];
      end
      count_d = count_d - 1'b1;
    end

    incoming     = '0;
    incoming.id  = s_axid;
    incoming.len = s_axlen[LEN_WIDTH-1:0];
    if (accept) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (COUNT_WIDTH'(entry) == count_d) entry_d[entry] = incoming;
      end
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_d;
  end

  // Entries beyond the count are never read, so the list needs no reset.
  always_ff @(posedge clk) entry_q <= entry_d;

  // BLOCKED CYCLES OF THE OLDEST
  // A cycle is left out of the free count when the oldest transaction waits on a neighbour:
  // the core's response, AxREADY, its own downstream response, W beats from upstream, WREADY
  // downstream, or RREADY or BREADY upstream.
  entry_t front;
  logic   front_valid;
  logic   core_wait;
  logic   issue_wait;
  logic   down_wait;
  logic   up_wait;
  logic   w_up_wait;
  logic   w_down_wait;
  logic   stall_q;
  logic   blocked;

  assign front       = entry_q[0];
  assign front_valid = count_q != '0;
  assign core_wait   = !front.taken && !core_rsp_valid;
  assign issue_wait  = !front.error && !front.issued && m_axvalid && !m_axready;
  assign down_wait   = front.issued && !front.down_done && (!IS_WRITE || front.w_down_done) &&
      !(m_valid && (m_id == front.id));
  assign up_wait     = s_valid && !s_ready;
  assign w_up_wait   = IS_WRITE && !front.w_up_done && !s_wvalid;
  assign w_down_wait = IS_WRITE && !front.error && !front.w_down_done && m_wvalid && !m_wready;
  assign blocked     = core_wait || issue_wait || down_wait || up_wait || w_up_wait || w_down_wait ||
      stall_q;

  // The R, B and W register slices take no beat in the cycle after their output stalls, because
  // their input ready is a flop, so that cycle is counted with the stall.
  always_ff @(posedge clk) begin
    if (!rst_n) stall_q <= 1'b0;
    else stall_q <= up_wait || w_down_wait;
  end

  // STEPS OF THE OLDEST
  // A step ends at one of the oldest transaction's own events (take, issue, last downstream
  // response beat, last W beat upstream or downstream), so a read has at most four steps and a
  // write six.
  logic [5:0] step;
  logic [5:0] step_q;
  logic       step_changed;

  assign step = {front.taken, front.error, front.issued, front.down_done, front.w_up_done,
                 front.w_down_done};

  always_ff @(posedge clk) step_q <= step;

  assign step_changed = step != step_q;

  // AGES OF THE OLDEST
  // Each counts from the cycle after the transaction became the oldest open one, and the step
  // age from the cycle its step began.
  logic [AGE_WIDTH-1:0] step_age_q;
  logic [AGE_WIDTH-1:0] step_age;
  logic [AGE_WIDTH-1:0] free_age_q;
  logic [AGE_WIDTH-1:0] raw_age_q;
  logic [AGE_WIDTH-1:0] step_limit;
  logic [AGE_WIDTH-1:0] free_limit;
  logic                 fresh_q;  // first cycle as the oldest

  assign step_age = (fresh_q || step_changed) ? '0 : step_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !front_valid || front_done) begin
      step_age_q <= '0;
      free_age_q <= '0;
      raw_age_q  <= '0;
      fresh_q    <= 1'b1;
    end else begin
      fresh_q <= 1'b0;
      if (!blocked && (step_age != AGE_MAX)) step_age_q <= step_age + 1'b1;
      else step_age_q <= step_age;
      if (!blocked && (free_age_q != AGE_MAX)) free_age_q <= free_age_q + 1'b1;
      if (raw_age_q != AGE_MAX) raw_age_q <= raw_age_q + 1'b1;
    end
  end

  assign step_limit = AGE_WIDTH'(STEP_BASE) + AGE_WIDTH'(front.len) + 1'b1;
  assign free_limit = AGE_WIDTH'(IS_WRITE ? 6 : 4) * (step_limit + 1'b1);

`ifdef FORMAL

  always_comb begin
    if (rst_n) begin
      bound_open_response : assert (!up_last || up_last_open);
      bound_tracked : assert (!accept || (count_q < COUNT_WIDTH'(DEPTH)));
      bound_step : assert (!front_valid || (step_age <= step_limit));
    end
  end

`else

  default clocking @(posedge clk);
  endclocking

  // Random initial state can show a clock edge at time zero, before reset is applied.
  default disable iff (!rst_n || ($time == 0));

  bound_open_response :
  assert property (up_last |-> up_last_open);

  bound_tracked :
  assert property (accept |-> count_q < COUNT_WIDTH'(DEPTH));

  bound_step :
  assert property (front_valid |-> step_age <= step_limit);

  bound_free :
  assert property (front_valid |-> free_age_q <= free_limit);

  // WORST CASE
  // The transaction with the least slack, and the longest wait in cycles of any oldest one.
  // These are kept over every reset of the run, so they are set once at time zero.
  int worst_age;
  int worst_limit;
  int worst_raw;

  initial begin
    worst_age   = -1;
    worst_limit = 0;
    worst_raw   = 0;
  end

  always @(posedge clk) begin
    if (rst_n && front_valid && front_done) begin
      if ((worst_age < 0) || (int'(free_limit) - int'(free_age_q) < worst_limit - worst_age)) begin
        worst_age   <= int'(free_age_q);
        worst_limit <= int'(free_limit);
      end
      if (int'(raw_age_q) > worst_raw) worst_raw <= int'(raw_age_q);
    end
  end

  final begin
    if (worst_age < 0) $display("BOUND iommu %s worst none", NAME);
    else $display("BOUND iommu %s worst %0d of %0d, longest in cycles %0d", NAME, worst_age,
                  worst_limit, worst_raw);
  end

`endif

endmodule

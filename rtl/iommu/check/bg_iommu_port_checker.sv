// Ordering assertions between one upstream address channel and its downstream copy.
module bg_iommu_port_checker #(
    parameter int unsigned ID_WIDTH = 4,
    parameter int unsigned PAGE_OFFSET = 12,
    parameter int unsigned DATA_WIDTH = 64,
    parameter int unsigned DEPTH = 16,  // open transactions tracked per ID
    parameter int unsigned SEQ_WIDTH = 8,  // channel order window, twice the span checked
    parameter int unsigned ARRIVALS = 16  // downstream beats waiting to be passed up
) (
    input logic clk,
    input logic rst_n,

    // UPSTREAM ADDRESS
    input logic                   up_valid,
    input logic                   up_ready,
    input logic [   ID_WIDTH-1:0] up_id,
    input logic [PAGE_OFFSET-1:0] up_offset,
    input logic [            7:0] up_len,
    input logic [            2:0] up_size,
    input logic [            1:0] up_burst,
    input logic                   up_lock,
    input logic [            3:0] up_cache,
    input logic [            2:0] up_prot,
    input logic [            3:0] up_qos,

    // DOWNSTREAM ADDRESS
    input logic                   down_valid,
    input logic                   down_ready,
    input logic [   ID_WIDTH-1:0] down_id,
    input logic [PAGE_OFFSET-1:0] down_offset,
    input logic [            7:0] down_len,
    input logic [            2:0] down_size,
    input logic [            1:0] down_burst,
    input logic                   down_lock,
    input logic [            3:0] down_cache,
    input logic [            2:0] down_prot,
    input logic [            3:0] down_qos,

    // UPSTREAM RESPONSE (R, or B with last tied high)
    input logic                  up_resp_valid,
    input logic                  up_resp_ready,
    input logic [  ID_WIDTH-1:0] up_resp_id,
    input logic [DATA_WIDTH-1:0] up_resp_data,
    input logic [           1:0] up_resp_code,
    input logic                  up_resp_last,

    // DOWNSTREAM RESPONSE
    input logic                down_resp_valid,
    input logic                down_resp_ready,
    input logic [ID_WIDTH-1:0] down_resp_id,
    input logic [         1:0] down_resp_code,
    input logic                down_resp_last
);

  localparam int unsigned IDS = 1 << ID_WIDTH;
  localparam int unsigned PTR_WIDTH = $clog2(DEPTH);
  localparam int unsigned SEQS = 1 << SEQ_WIDTH;
  localparam int unsigned SPAN = SEQS / 2;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct packed {
    logic [7:0]             len;
    logic [2:0]             size;
    logic [1:0]             burst;
    logic                   lock;
    logic [3:0]             cache;
    logic [2:0]             prot;
    logic [3:0]             qos;
    logic [PAGE_OFFSET-1:0] offset;
  } request_t;

  logic up_handshake;
  logic down_handshake;
  logic up_resp_handshake;
  logic up_resp_done;
  logic down_resp_handshake;
  logic down_resp_done;

  assign up_handshake        = up_valid && up_ready;
  assign down_handshake      = down_valid && down_ready;
  assign up_resp_handshake   = up_resp_valid && up_resp_ready;
  assign up_resp_done        = up_resp_handshake && up_resp_last;
  assign down_resp_handshake = down_resp_valid && down_resp_ready;
  assign down_resp_done      = down_resp_handshake && down_resp_last;

  // PER-ID QUEUES
  // Entries from head to received are issued and answered downstream, from received to
  // issue are issued and waiting downstream, and from issue to tail are not yet issued.
  request_t request_q[IDS][DEPTH];
  logic [SEQ_WIDTH-1:0] seq_q[IDS][DEPTH];
  logic [1:0] code_q[IDS][DEPTH];  // last downstream response code

  logic [PTR_WIDTH:0] head_q[IDS];
  logic [PTR_WIDTH:0] received_q[IDS];
  logic [PTR_WIDTH:0] issue_q[IDS];
  logic [PTR_WIDTH:0] tail_q[IDS];
  logic [8:0] down_beats_q[IDS];  // downstream beats of the received entry
  logic [8:0] up_beats_q[IDS];  // upstream beats of the head entry

  // CHANNEL ORDER WINDOW
  logic [SEQ_WIDTH-1:0] seq_next_q;
  logic [SEQS-1:0] open_q;
  logic [SEQS-1:0] issued_q;

  // DOWNSTREAM ARRIVAL ORDER
  localparam int unsigned ARRIVAL_PTR_WIDTH = $clog2(ARRIVALS);
  logic [ID_WIDTH-1:0] arrival_id_q[ARRIVALS];
  logic [ARRIVAL_PTR_WIDTH-1:0] arrival_head_q;
  logic [ARRIVAL_PTR_WIDTH-1:0] arrival_tail_q;
  logic [ARRIVAL_PTR_WIDTH:0] arrival_count_q;
  logic [IDS-1:0] pass_open_q;  // pass-through burst started upstream, RLAST not yet given

  // UPSTREAM REQUEST
  request_t up_request;
  logic [PTR_WIDTH:0] up_open;

  assign up_request = '{
          len: up_len,
          size: up_size,
          burst: up_burst,
          lock: up_lock,
          cache: up_cache,
          prot: up_prot,
          qos: up_qos,
          offset: up_offset
      };
  assign up_open = tail_q[up_id] - head_q[up_id];

  // RESPONSE AT THE HEAD
  logic [PTR_WIDTH:0] head;
  logic head_open;
  logic head_issued;
  logic head_received;
  logic [8:0] head_down_beats;
  logic [1:0] head_down_code;
  logic [SEQ_WIDTH-1:0] head_seq;
  logic error_done;

  assign head = head_q[up_resp_id];
  assign head_open = tail_q[up_resp_id] != head;
  assign head_issued = issue_q[up_resp_id] != head;
  assign head_received = received_q[up_resp_id] != head;
  assign head_down_beats = down_beats_q[up_resp_id]
      + 9'(down_resp_handshake && (down_resp_id == up_resp_id));
  assign head_down_code = head_received ? code_q[up_resp_id][head[PTR_WIDTH-1:0]] : down_resp_code;
  assign head_seq = seq_q[up_resp_id][head[PTR_WIDTH-1:0]];
  assign error_done = up_resp_done && head_open && !head_issued;

  // PASS-THROUGH ORDER
  // Responses are passed up in the order they arrive downstream. A beat passed up in its
  // arrival cycle does not wait in the FIFO.
  logic pass_beat;
  logic arrival_waiting;
  logic [ID_WIDTH-1:0] arrival_next_id;
  logic arrival_push;
  logic arrival_pop;

  assign pass_beat = up_resp_handshake && head_open && head_issued;
  assign arrival_waiting = arrival_count_q != '0;
  assign arrival_next_id = arrival_waiting ? arrival_id_q[arrival_head_q] : down_resp_id;
  assign arrival_push = down_resp_handshake && !(pass_beat && !arrival_waiting);
  assign arrival_pop = pass_beat && arrival_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrival_head_q  <= '0;
      arrival_tail_q  <= '0;
      arrival_count_q <= '0;
      pass_open_q     <= '0;
    end else begin
      if (arrival_push) begin
        arrival_id_q[arrival_tail_q] <= down_resp_id;
        arrival_tail_q <= arrival_tail_q + 1'b1;
      end

      if (arrival_pop) begin
        arrival_head_q <= arrival_head_q + 1'b1;
      end

      arrival_count_q <= arrival_count_q + (ARRIVAL_PTR_WIDTH + 1)'(arrival_push)
          - (ARRIVAL_PTR_WIDTH + 1)'(arrival_pop);

      if (pass_beat) begin
        pass_open_q[up_resp_id] <= !up_resp_last;
      end
    end
  end

  // DOWNSTREAM REQUEST
  logic [PTR_WIDTH:0] down_issue;
  logic down_pending;
  request_t down_expected;
  request_t down_request;

  assign down_issue = issue_q[down_id] + (PTR_WIDTH + 1)'(error_done && (up_resp_id == down_id));
  assign down_pending = tail_q[down_id] != down_issue;
  assign down_expected = request_q[down_id][down_issue[PTR_WIDTH-1:0]];
  assign down_request = '{
          len: down_len,
          size: down_size,
          burst: down_burst,
          lock: down_lock,
          cache: down_cache,
          prot: down_prot,
          qos: down_qos,
          offset: down_offset
      };

  // DOWNSTREAM RESPONSE
  logic down_resp_expected;

  assign down_resp_expected = received_q[down_resp_id] != issue_q[down_resp_id];

  // CHANNEL ORDER AROUND AN ERROR RESPONSE
  logic older_open;
  logic younger_issued;

  always_comb begin
    older_open     = 1'b0;
    younger_issued = 1'b0;
    for (int index = 0; index < SEQS; index++) begin
      logic [SEQ_WIDTH-1:0] older_distance;
      logic [SEQ_WIDTH-1:0] younger_distance;
      older_distance   = head_seq - SEQ_WIDTH'(index);
      younger_distance = SEQ_WIDTH'(index) - head_seq;
      if (open_q[index] && (older_distance != '0) && (older_distance < SEQ_WIDTH'(SPAN))) begin
        older_open = 1'b1;
      end
      if (issued_q[index] && (younger_distance != '0) && (younger_distance < seq_next_q - head_seq)) begin
        younger_issued = 1'b1;
      end
    end
  end

  // TRACKING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        head_q[id]       <= '0;
        received_q[id]   <= '0;
        issue_q[id]      <= '0;
        tail_q[id]       <= '0;
        down_beats_q[id] <= '0;
        up_beats_q[id]   <= '0;
      end
      seq_next_q <= '0;
      open_q     <= '0;
      issued_q   <= '0;
    end else begin
      if (up_handshake) begin
        request_q[up_id][tail_q[up_id][PTR_WIDTH-1:0]] <= up_request;
        seq_q[up_id][tail_q[up_id][PTR_WIDTH-1:0]] <= seq_next_q;
        tail_q[up_id] <= tail_q[up_id] + 1'b1;
        open_q[seq_next_q] <= 1'b1;
        issued_q[seq_next_q] <= 1'b0;
        seq_next_q <= seq_next_q + 1'b1;
      end

      for (int id = 0; id < IDS; id++) begin
        issue_q[id] <= issue_q[id]
            + (PTR_WIDTH + 1)'(down_handshake && (down_id == ID_WIDTH'(id)))
            + (PTR_WIDTH + 1)'(error_done && (up_resp_id == ID_WIDTH'(id)));
        received_q[id] <= received_q[id]
            + (PTR_WIDTH + 1)'(down_resp_done && (down_resp_id == ID_WIDTH'(id)))
            + (PTR_WIDTH + 1)'(error_done && (up_resp_id == ID_WIDTH'(id)));
      end

      if (down_handshake) begin
        issued_q[seq_q[down_id][down_issue[PTR_WIDTH-1:0]]] <= 1'b1;
      end

      if (down_resp_handshake) begin
        down_beats_q[down_resp_id] <= down_resp_last ? '0 : down_beats_q[down_resp_id] + 1'b1;
        code_q[down_resp_id][received_q[down_resp_id][PTR_WIDTH-1:0]] <= down_resp_code;
      end

      if (up_resp_handshake) begin
        up_beats_q[up_resp_id] <= up_resp_last ? '0 : up_beats_q[up_resp_id] + 1'b1;
      end

      if (up_resp_done) begin
        head_q[up_resp_id] <= head + 1'b1;
        open_q[head_seq]   <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || ($time == 0));

  // UPSTREAM ACCEPTANCE
  tracking_capacity :
  assert property (up_handshake |-> up_open < (PTR_WIDTH + 1)'(DEPTH) && !open_q[seq_next_q]
      && !open_q[seq_next_q+SEQ_WIDTH'(SPAN)]);

  // DOWNSTREAM ISSUE
  // A downstream address is matched to the oldest transaction of its ID that is neither
  // issued nor answered, so a faulted transaction still waiting for its error response
  // blocks every later one of that ID.
  down_for_waiting_transaction :
  assert property (down_valid |-> down_pending);

  down_fields_pass_through :
  assert property (down_valid && down_pending |-> down_request == down_expected);

  // DOWNSTREAM RESPONSE
  down_response_for_issued :
  assert property (down_resp_valid |-> down_resp_expected);

  // UPSTREAM RESPONSE
  response_for_open :
  assert property (up_resp_valid |-> head_open);

  // A pass-through beat leaves no earlier than the downstream beat that it carries.
  read_beat_after_downstream :
  assert property (up_resp_valid && head_open && head_issued && !head_received
      |-> up_beats_q[up_resp_id] < head_down_beats);

  write_response_after_downstream :
  assert property (up_resp_valid && up_resp_last && head_open && head_issued
      |-> head_received || (down_resp_done && (down_resp_id == up_resp_id)));

  response_code_passes_through :
  assert property (up_resp_valid && up_resp_last && head_open && head_issued
      && (head_received || (down_resp_done && (down_resp_id == up_resp_id)))
      |-> up_resp_code == head_down_code);

  error_response_slverr :
  assert property (up_resp_valid && head_open && !head_issued
      |-> up_resp_code == RESP_SLVERR && up_resp_data == '0);

  pass_through_in_arrival_order :
  assert property (pass_beat |-> (arrival_waiting || down_resp_handshake)
      && up_resp_id == arrival_next_id);

  arrival_capacity :
  assert property (arrival_push |-> arrival_count_q < (ARRIVAL_PTR_WIDTH + 1)'(ARRIVALS));

  // AXI4 lets R beats of different IDs interleave, and the block passes downstream
  // interleaving up. Its own error beats never fall inside a passed-through burst.
  error_beat_outside_bursts :
  assert property (up_resp_valid && head_open && !head_issued |-> pass_open_q == '0);

  error_after_older_responses :
  assert property (up_resp_valid && head_open && !head_issued |-> !older_open);

  younger_held_behind_error :
  assert property (up_resp_valid && head_open && !head_issued |-> !younger_issued);

endmodule

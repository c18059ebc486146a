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

  localparam int unsigned FIFO_DEPTH = 2;  // beside the core's port queue
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned FILL_WIDTH = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned SIZE_SHIFT_MAX = 7;  // AxSIZE of 128 bytes
  localparam int unsigned SPAN_WIDTH = AXI_LEN_WIDTH + 1 + SIZE_SHIFT_MAX;  // (len + 1) << size
  localparam int unsigned END_WIDTH = SPAN_WIDTH + 1;

  // Upstream fields that wait beside the core's translation
  typedef struct packed {
    logic [ID_WIDTH-1:0]       id;
    logic [DMA_ADDR_WIDTH-1:0] addr;
    logic [AXI_LEN_WIDTH-1:0]  len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic                      lock;
    logic [3:0]                cache;
    logic [2:0]                prot;
    logic [3:0]                qos;
    check_e                    check;
  } fields_t;

  // Taken transaction waiting for downstream issue or error hand-off
  typedef struct packed {
    logic [MEM_ADDR_WIDTH-1:0] addr;
    logic [ID_WIDTH-1:0]       id;
    logic [AXI_LEN_WIDTH-1:0]  len;
    logic [2:0]                size;
    logic [1:0]                burst;
    logic                      lock;
    logic [3:0]                cache;
    logic [2:0]                prot;
    logic [3:0]                qos;
  } entry_t;

  // ACCEPTANCE
  logic                           can_accept;
  logic                           accept;
  logic                           mode_off;
  logic    [   PAGE_4K_WIDTH-1:0] aligned_offset;
  logic    [      SPAN_WIDTH-1:0] burst_span;
  logic    [       END_WIDTH-1:0] last_offset;
  logic                           crossing;
  check_e                         incoming_check;
  fields_t                        incoming_fields;

  // FIELD FIFO
  fields_t [      FIFO_DEPTH-1:0] fifo_entry_q;
  logic                           fifo_write_q;
  logic                           fifo_read_q;
  logic    [      FILL_WIDTH-1:0] fifo_count_q;
  fields_t                        fifo_head;

  // TAKE
  logic                           take;
  logic                           take_error;
  logic                           take_new;
  logic    [     CAUSE_WIDTH-1:0] take_cause;
  entry_t                         take_entry;

  // OUTPUT QUEUE
  entry_t  [     QUEUE_DEPTH-1:0] queue_entry_q;
  logic    [     QUEUE_DEPTH-1:0] queue_error_q;
  logic    [     QUEUE_DEPTH-1:0] queue_new_q;  // taken after cycle D
  logic                           queue_write_q;
  logic                           queue_read_q;
  logic    [      FILL_WIDTH-1:0] queue_count_q;
  logic                           queue_empty;
  entry_t                         head;
  logic                           head_error;
  logic                           head_blocked;
  logic                           head_issue;
  logic                           bypass;
  logic                           issue;
  logic                           queue_push;
  logic                           queue_pop;
  logic                           error_done;
  entry_t                         presented;

  // COUNTS AND DRAIN
  logic    [OPEN_COUNT_WIDTH-1:0] open_count_q;
  logic    [OPEN_COUNT_WIDTH-1:0] issued_count_q;
  logic    [OPEN_COUNT_WIDTH-1:0] old_left_q;
  logic    [OPEN_COUNT_WIDTH-1:0] old_left_next;
  logic    [OPEN_COUNT_WIDTH-1:0] taken_left;
  logic                           hold_q;
  logic                           issued_complete;

  // ACCEPTANCE CHECKS
  assign can_accept = (fifo_count_q != FILL_WIDTH'(FIFO_DEPTH)) &&
      (open_count_q < OPEN_COUNT_WIDTH'(MAX_OPEN)) && !closed;
  assign s_axready = core_req_ready && can_accept;
  assign core_req_valid = s_axvalid && can_accept;
  assign accept = s_axvalid && s_axready;

  assign mode_off = (dev_config.mode == DEV_OFF) || (dev_config.mode == DEV_RESERVED);

  always_comb begin
    aligned_offset = s_axaddr[PAGE_4K_WIDTH-1:0] & ~((PAGE_4K_WIDTH'(1) << s_axsize) - 1'b1);
    burst_span     = (SPAN_WIDTH'(s_axlen) + 1'b1) << s_axsize;
    last_offset    = END_WIDTH'(aligned_offset) + END_WIDTH'(burst_span) - 1'b1;
  end

  assign crossing = (s_axburst == AXI_BURST_INCR) &&
      (last_offset >= END_WIDTH'(2 ** PAGE_4K_WIDTH));

  always_comb begin
    if (mode_off) incoming_check = CHECK_OFF;
    else if (crossing) incoming_check = CHECK_CROSSING;
    else incoming_check = CHECK_PASS;
  end

  // CORE REQUEST
  // A failed check and a Bare device both go as M-mode requests, which the core answers
  // without a lookup. Bare is sent this way too so that no context MODE can translate it.
  assign core_req_vaddr = s_axaddr;
  assign core_req_sum   = dev_config.sum;
  assign core_req_mxr   = 1'b0;

  always_comb begin
    if (IS_WRITE) core_req_access = ACCESS_WRITE;
    else if (s_axprot[AXI_PROT_INSTRUCTION]) core_req_access = ACCESS_EXECUTE;
    else core_req_access = ACCESS_READ;

    if ((incoming_check != CHECK_PASS) || (dev_config.mode == DEV_BARE)) core_req_priv = PRIV_M;
    else if (dev_config.priv_s) core_req_priv = PRIV_S;
    else core_req_priv = PRIV_U;
  end

  // FIELD FIFO
  always_comb begin
    incoming_fields.id    = s_axid;
    incoming_fields.addr  = s_axaddr;
    incoming_fields.len   = s_axlen;
    incoming_fields.size  = s_axsize;
    incoming_fields.burst = s_axburst;
    incoming_fields.lock  = s_axlock;
    incoming_fields.cache = s_axcache;
    incoming_fields.prot  = s_axprot;
    incoming_fields.qos   = s_axqos;
    incoming_fields.check = incoming_check;
  end

  assign fifo_head = fifo_entry_q[fifo_read_q];

  always_ff @(posedge clk) begin
    if (accept) fifo_entry_q[fifo_write_q] <= incoming_fields;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_write_q <= 1'b0;
      fifo_read_q  <= 1'b0;
      fifo_count_q <= '0;
    end else begin
      if (accept) fifo_write_q <= !fifo_write_q;
      if (take) fifo_read_q <= !fifo_read_q;
      fifo_count_q <= fifo_count_q + FILL_WIDTH'(accept) - FILL_WIDTH'(take);
    end
  end

  // TAKE
  assign core_rsp_ready = queue_count_q != FILL_WIDTH'(QUEUE_DEPTH);
  assign take = core_rsp_valid && core_rsp_ready;
  assign take_error = (fifo_head.check != CHECK_PASS) || (core_rsp_fault != FAULT_NONE);

  // An entry taken in cycle D belongs to the older side of the command.
  assign take_new = hold_q && !drain.start;

  always_comb begin
    logic execute;
    execute = !IS_WRITE && fifo_head.prot[AXI_PROT_INSTRUCTION];
    if (fifo_head.check == CHECK_OFF) take_cause = CAUSE_DISALLOWED;
    else if (fifo_head.check == CHECK_CROSSING) take_cause = CAUSE_TYPE_DISALLOWED;
    else if (core_rsp_fault == FAULT_PAGE) begin
      if (IS_WRITE) take_cause = CAUSE_WRITE_PAGE;
      else if (execute) take_cause = CAUSE_EXEC_PAGE;
      else take_cause = CAUSE_READ_PAGE;
    end else begin
      if (IS_WRITE) take_cause = CAUSE_WRITE_ACCESS;
      else if (execute) take_cause = CAUSE_EXEC_ACCESS;
      else take_cause = CAUSE_READ_ACCESS;
    end
  end

  always_comb begin
    take_entry.addr  = core_rsp_paddr;
    take_entry.id    = fifo_head.id;
    take_entry.len   = fifo_head.len;
    take_entry.size  = fifo_head.size;
    take_entry.burst = fifo_head.burst;
    take_entry.lock  = fifo_head.lock;
    take_entry.cache = fifo_head.cache;
    take_entry.prot  = fifo_head.prot;
    take_entry.qos   = fifo_head.qos;
  end

  // FAULT RECORD
  assign fault.valid = take && take_error;
  assign fault.record.cause = take_cause;
  assign fault.record.device = 1'(DEVICE);
  assign fault.record.write = IS_WRITE;
  assign fault.record.id = FQ_ID_FIELD_WIDTH'(fifo_head.id);
  assign fault.record.addr = fifo_head.addr;

  // W OUTCOME
  if (IS_WRITE) begin : g_write_outcome
    assign wout.aw_accept = accept;
    assign wout.push      = take;
    assign wout.drop      = take_error;
    assign wout.len       = fifo_head.len;
  end else begin : g_no_write_outcome
    assign wout.aw_accept = 1'b0;
    assign wout.push      = 1'b0;
    assign wout.drop      = 1'b0;
    assign wout.len       = '0;
  end

  // DOWNSTREAM ISSUE
  assign queue_empty = queue_count_q == '0;
  assign head = queue_entry_q[queue_read_q];
  assign head_error = queue_error_q[queue_read_q];
  assign head_blocked = queue_new_q[queue_read_q] && hold_q;
  assign head_issue = !queue_empty && !head_error && !head_blocked;

  // With an empty queue the translation goes out from the core's response flops in its take
  // cycle, which saves the cycle a registered queue would add to every hit.
  assign bypass = queue_empty && take && !take_error && !take_new;

  assign m_axvalid = head_issue || bypass;
  assign issue = m_axvalid && m_axready;
  assign presented = queue_empty ? take_entry : head;

  assign m_axid = presented.id;
  assign m_axaddr = presented.addr;
  assign m_axlen = presented.len;
  assign m_axsize = presented.size;
  assign m_axburst = presented.burst;
  assign m_axlock = presented.lock;
  assign m_axcache = presented.cache;
  assign m_axprot = presented.prot;
  assign m_axqos = presented.qos;

  // ERROR HAND-OFF
  // The error entry waits at the head until every issued transaction has completed, so its
  // response comes after theirs whatever their IDs.
  assign chan.err_valid = !queue_empty && head_error && !head_blocked && (issued_count_q == '0);
  assign chan.err_id = head.id;
  assign chan.err_len = head.len;
  assign error_done = chan.err_valid && chan.err_done;

  // OUTPUT QUEUE
  assign queue_push = take && !(bypass && m_axready);
  assign queue_pop = (head_issue && m_axready) || error_done;

  always_ff @(posedge clk) begin
    if (queue_push) queue_entry_q[queue_write_q] <= take_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write_q <= 1'b0;
      queue_read_q  <= 1'b0;
      queue_count_q <= '0;
      queue_error_q <= '0;
      queue_new_q   <= '0;
    end else begin
      if (queue_push) queue_write_q <= !queue_write_q;
      if (queue_pop) queue_read_q <= !queue_read_q;
      queue_count_q <= queue_count_q + FILL_WIDTH'(queue_push) - FILL_WIDTH'(queue_pop);

      // Every entry held at D is older than the command.
      if (drain.start) queue_new_q <= '0;
      if (queue_push) begin
        queue_error_q[queue_write_q] <= take_error;
        queue_new_q[queue_write_q]   <= take_new;
      end
    end
  end

  // OPEN AND ISSUED COUNTS
  assign issued_complete = chan.complete && !chan.err_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_count_q   <= '0;
      issued_count_q <= '0;
    end else begin
      open_count_q <= open_count_q + OPEN_COUNT_WIDTH'(accept) - OPEN_COUNT_WIDTH'(chan.complete);
      issued_count_q <= issued_count_q + OPEN_COUNT_WIDTH'(issue) -
          OPEN_COUNT_WIDTH'(issued_complete);
    end
  end

  assign open = open_count_q != '0;

  // DRAIN OF OLDER TRANSACTIONS
  // Taken and not completed is what the channel holds past the core, so it is the open count
  // less the field FIFO, with the take and the completion of cycle D counted.
  assign taken_left = open_count_q - OPEN_COUNT_WIDTH'(fifo_count_q) + OPEN_COUNT_WIDTH'(take) -
      OPEN_COUNT_WIDTH'(chan.complete);

  always_comb begin
    old_left_next = old_left_q;
    if (drain.start) old_left_next = taken_left;
    else if (hold_q && chan.complete) old_left_next = old_left_q - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_left_q <= '0;
      hold_q     <= 1'b0;
    end else begin
      old_left_q <= old_left_next;
      hold_q     <= old_left_next != '0;
    end
  end

  assign drain.old_zero = !hold_q;

endmodule

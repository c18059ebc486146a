// Cover points of the IOMMU test plan for bg_iommu_top.
module bg_iommu_cover
  import bg_pkg::*;
  import bg_iommu_pkg::*;
#(
    parameter int unsigned NUM_WALKERS = NUM_DEVICES
) (
    input logic clk,
    input logic rst_n,

    // ADDRESS CHANNELS
    input logic [NUM_CHANNELS-1:0]                    fault_valid,
    input logic [NUM_CHANNELS-1:0][  CAUSE_WIDTH-1:0] fault_cause,
    input logic [NUM_CHANNELS-1:0]                    take,
    input logic [NUM_CHANNELS-1:0]                    bypass,
    input logic [NUM_CHANNELS-1:0]                    down_valid,
    input logic [NUM_CHANNELS-1:0]                    down_ready,
    input logic [NUM_CHANNELS-1:0]                    queue_empty,
    input logic [NUM_CHANNELS-1:0]                    queue_full,
    input logic [NUM_CHANNELS-1:0]                    field_full,
    input logic [NUM_CHANNELS-1:0]                    head_error,
    input logic [NUM_CHANNELS-1:0]                    head_blocked,
    input logic [NUM_CHANNELS-1:0]                    issued_any,    // downstream, not completed
    input logic [NUM_CHANNELS-1:0]                    error_valid,
    input logic [NUM_CHANNELS-1:0][AXI_LEN_WIDTH-1:0] error_len,
    input logic                                       drain_start,

    // W ROUTERS
    input logic [NUM_DEVICES-1:0] w_valid,
    input logic [NUM_DEVICES-1:0] w_ready,
    input logic [NUM_DEVICES-1:0] w_owed,
    input logic [NUM_DEVICES-1:0] w_head_known,
    input logic [NUM_DEVICES-1:0] w_head_drop,
    input logic [NUM_DEVICES-1:0] down_w_valid,

    // FAULT QUEUE AND COMMANDS
    input logic fq_pop,
    input logic fq_head_valid,
    input logic fq_dropped,
    input logic command_write,
    input logic cmd_busy,

    // QUIESCENCE
    input logic                    qdeny,
    input logic                    activity,
    input logic [NUM_CHANNELS-1:0] channel_open,
    input logic [   NUM_PORTS-1:0] port_empty,
    input logic [ NUM_WALKERS-1:0] walker_busy,
    input logic                    stlb_busy,
    input logic                    fence_idle
);

  localparam int unsigned CHANNEL_DISPLAY_AR = 0;
  localparam int unsigned CHANNEL_DISPLAY_AW = 1;
  localparam int unsigned CHANNEL_CAMERA_AR = 2;
  localparam int unsigned CHANNEL_CAMERA_AW = 3;

  localparam int unsigned DEVICE_DISPLAY = 0;
  localparam int unsigned DEVICE_CAMERA = 1;

  // FAULT RECORDS
  // No cause is zero, so a channel without a record reads zero.
  logic [NUM_CHANNELS-1:0][CAUSE_WIDTH-1:0] fault;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_fault
    assign fault[channel] = fault_valid[channel] ? fault_cause[channel] : '0;
  end

  // W BEATS
  // A write's error entry leaves its address channel only once its B is taken, after the last
  // dropped beat. A dropped beat with a translated entry at the head of the AW queue therefore
  // belongs to an AW still behind it.
  logic [NUM_DEVICES-1:0] w_take;
  logic [NUM_DEVICES-1:0] w_drop;
  logic [NUM_DEVICES-1:0] aw_error_at_head;
  logic [NUM_DEVICES-1:0] down_aw_waiting;

  for (genvar device = 0; device < NUM_DEVICES; device++) begin : g_device
    localparam int unsigned AW_CHANNEL = 2 * device + 1;

    assign w_take[device] = w_valid[device] && w_ready[device];
    assign w_drop[device] = w_take[device] && w_head_drop[device];
    assign aw_error_at_head[device] = !queue_empty[AW_CHANNEL] && head_error[AW_CHANNEL];
    assign down_aw_waiting[device] = down_valid[AW_CHANNEL] && !down_ready[AW_CHANNEL];
  end

  // ERROR HAND-OFF
  logic [NUM_CHANNELS-1:0] error_behind_issued;

  assign error_behind_issued = ~queue_empty & head_error & ~head_blocked & issued_any;

  // COMMAND BOUNDARY
  logic boundary_core;
  logic boundary_queued;
  logic boundary_presented;
  logic boundary_outstanding;

  assign boundary_core        = drain_start && (|take);
  assign boundary_queued      = drain_start && (|(~queue_empty & ~head_error));
  assign boundary_presented   = drain_start && (|(down_valid & ~down_ready));
  assign boundary_outstanding = drain_start && (|issued_any);

  // Q-CHANNEL DENY CAUSES
  // The decision is taken one cycle before QDENY rises, so the causes are kept for a cycle.
  typedef struct packed {
    logic read_open;
    logic write_open;
    logic w_owed;
    logic walk;
    logic command;
    logic presented;
    logic core_port;
    logic stlb;
    logic fence;
  } busy_cause_t;

  busy_cause_t busy_cause;
  busy_cause_t busy_cause_q;
  logic        past_qdeny_q;
  logic        deny_rise;

  always_comb begin
    busy_cause.read_open  = channel_open[CHANNEL_DISPLAY_AR] || channel_open[CHANNEL_CAMERA_AR];
    busy_cause.write_open = channel_open[CHANNEL_DISPLAY_AW] || channel_open[CHANNEL_CAMERA_AW];
    busy_cause.w_owed     = |w_owed;
    busy_cause.walk       = |walker_busy;
    busy_cause.command    = cmd_busy;
    busy_cause.presented  = activity;
    busy_cause.core_port  = !(&port_empty);
    busy_cause.stlb       = stlb_busy;
    busy_cause.fence      = !fence_idle;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_cause_q <= '0;
      past_qdeny_q <= 1'b0;
    end else begin
      busy_cause_q <= busy_cause;
      past_qdeny_q <= qdeny;
    end
  end

  assign deny_rise = qdeny && !past_qdeny_q;

  // FAULT CAUSES BY CHANNEL
  cp_display_ar_fault_256 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_DISPLAY_AR] == CAUSE_DISALLOWED);
  cp_display_ar_fault_260 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_DISPLAY_AR] == CAUSE_TYPE_DISALLOWED);
  cp_display_ar_fault_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_DISPLAY_AR] == CAUSE_EXEC_ACCESS);
  cp_display_ar_fault_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_DISPLAY_AR] == CAUSE_READ_ACCESS);
  cp_display_ar_fault_12 :
  cover property (@(posedge clk) disable iff (!rst_n) fault[CHANNEL_DISPLAY_AR] == CAUSE_EXEC_PAGE);
  cp_display_ar_fault_13 :
  cover property (@(posedge clk) disable iff (!rst_n) fault[CHANNEL_DISPLAY_AR] == CAUSE_READ_PAGE);

  cp_display_aw_fault_256 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_DISPLAY_AW] == CAUSE_DISALLOWED);
  cp_display_aw_fault_260 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_DISPLAY_AW] == CAUSE_TYPE_DISALLOWED);
  cp_display_aw_fault_7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_DISPLAY_AW] == CAUSE_WRITE_ACCESS);
  cp_display_aw_fault_15 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_DISPLAY_AW] == CAUSE_WRITE_PAGE);

  cp_camera_ar_fault_256 :
  cover property (@(posedge clk) disable iff (!rst_n) fault[CHANNEL_CAMERA_AR] == CAUSE_DISALLOWED);
  cp_camera_ar_fault_260 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_CAMERA_AR] == CAUSE_TYPE_DISALLOWED);
  cp_camera_ar_fault_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_CAMERA_AR] == CAUSE_EXEC_ACCESS);
  cp_camera_ar_fault_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_CAMERA_AR] == CAUSE_READ_ACCESS);
  cp_camera_ar_fault_12 :
  cover property (@(posedge clk) disable iff (!rst_n) fault[CHANNEL_CAMERA_AR] == CAUSE_EXEC_PAGE);
  cp_camera_ar_fault_13 :
  cover property (@(posedge clk) disable iff (!rst_n) fault[CHANNEL_CAMERA_AR] == CAUSE_READ_PAGE);

  cp_camera_aw_fault_256 :
  cover property (@(posedge clk) disable iff (!rst_n) fault[CHANNEL_CAMERA_AW] == CAUSE_DISALLOWED);
  cp_camera_aw_fault_260 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_CAMERA_AW] == CAUSE_TYPE_DISALLOWED);
  cp_camera_aw_fault_7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      fault[CHANNEL_CAMERA_AW] == CAUSE_WRITE_ACCESS);
  cp_camera_aw_fault_15 :
  cover property (@(posedge clk) disable iff (!rst_n) fault[CHANNEL_CAMERA_AW] == CAUSE_WRITE_PAGE);

  // OUTPUT QUEUE, FIELD FIFO AND BYPASS
  cp_display_ar_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full[CHANNEL_DISPLAY_AR]);
  cp_display_ar_field_full :
  cover property (@(posedge clk) disable iff (!rst_n) field_full[CHANNEL_DISPLAY_AR]);
  cp_display_ar_bypass_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      bypass[CHANNEL_DISPLAY_AR] && !down_ready[CHANNEL_DISPLAY_AR]);
  cp_display_ar_error_behind_issued :
  cover property (@(posedge clk) disable iff (!rst_n) error_behind_issued[CHANNEL_DISPLAY_AR]);

  cp_display_aw_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full[CHANNEL_DISPLAY_AW]);
  cp_display_aw_field_full :
  cover property (@(posedge clk) disable iff (!rst_n) field_full[CHANNEL_DISPLAY_AW]);
  cp_display_aw_bypass_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      bypass[CHANNEL_DISPLAY_AW] && !down_ready[CHANNEL_DISPLAY_AW]);
  cp_display_aw_error_behind_issued :
  cover property (@(posedge clk) disable iff (!rst_n) error_behind_issued[CHANNEL_DISPLAY_AW]);

  cp_camera_ar_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full[CHANNEL_CAMERA_AR]);
  cp_camera_ar_field_full :
  cover property (@(posedge clk) disable iff (!rst_n) field_full[CHANNEL_CAMERA_AR]);
  cp_camera_ar_bypass_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      bypass[CHANNEL_CAMERA_AR] && !down_ready[CHANNEL_CAMERA_AR]);
  cp_camera_ar_error_behind_issued :
  cover property (@(posedge clk) disable iff (!rst_n) error_behind_issued[CHANNEL_CAMERA_AR]);

  cp_camera_aw_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_full[CHANNEL_CAMERA_AW]);
  cp_camera_aw_field_full :
  cover property (@(posedge clk) disable iff (!rst_n) field_full[CHANNEL_CAMERA_AW]);
  cp_camera_aw_bypass_stalled :
  cover property (@(posedge clk) disable iff (!rst_n)
      bypass[CHANNEL_CAMERA_AW] && !down_ready[CHANNEL_CAMERA_AW]);
  cp_camera_aw_error_behind_issued :
  cover property (@(posedge clk) disable iff (!rst_n) error_behind_issued[CHANNEL_CAMERA_AW]);

  cp_error_read_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      (error_valid[CHANNEL_DISPLAY_AR] && (error_len[CHANNEL_DISPLAY_AR] != '0)) ||
      (error_valid[CHANNEL_CAMERA_AR] && (error_len[CHANNEL_CAMERA_AR] != '0)));

  // W ROUTING
  cp_display_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_valid[DEVICE_DISPLAY] && !w_owed[DEVICE_DISPLAY]);
  cp_display_w_before_translation :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_valid[DEVICE_DISPLAY] && w_owed[DEVICE_DISPLAY] && !w_head_known[DEVICE_DISPLAY]);
  cp_display_w_drop_behind_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_drop[DEVICE_DISPLAY] && !aw_error_at_head[DEVICE_DISPLAY]);
  cp_display_w_drop_at_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_drop[DEVICE_DISPLAY] && aw_error_at_head[DEVICE_DISPLAY]);
  cp_display_w_ahead_of_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
      down_w_valid[DEVICE_DISPLAY] && down_aw_waiting[DEVICE_DISPLAY]);

  cp_camera_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_valid[DEVICE_CAMERA] && !w_owed[DEVICE_CAMERA]);
  cp_camera_w_before_translation :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_valid[DEVICE_CAMERA] && w_owed[DEVICE_CAMERA] && !w_head_known[DEVICE_CAMERA]);
  cp_camera_w_drop_behind_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_drop[DEVICE_CAMERA] && !aw_error_at_head[DEVICE_CAMERA]);
  cp_camera_w_drop_at_head :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_drop[DEVICE_CAMERA] && aw_error_at_head[DEVICE_CAMERA]);
  cp_camera_w_ahead_of_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
      down_w_valid[DEVICE_CAMERA] && down_aw_waiting[DEVICE_CAMERA]);

  // COMMANDS
  cp_command_boundary_core :
  cover property (@(posedge clk) disable iff (!rst_n) boundary_core);
  cp_command_boundary_queued :
  cover property (@(posedge clk) disable iff (!rst_n) boundary_queued);
  cp_command_boundary_presented :
  cover property (@(posedge clk) disable iff (!rst_n) boundary_presented);
  cp_command_boundary_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) boundary_outstanding);
  cp_command_newer_held :
  cover property (@(posedge clk) disable iff (!rst_n) |(~queue_empty & head_blocked));
  cp_command_while_busy :
  cover property (@(posedge clk) disable iff (!rst_n) command_write && cmd_busy);

  // FAULT QUEUE
  cp_fq_arrival_at_pop :
  cover property (@(posedge clk) disable iff (!rst_n) (|fault_valid) && fq_pop && fq_head_valid);
  cp_fq_arrivals_several :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(fault_valid) >= 2);
  cp_fq_arrivals_all :
  cover property (@(posedge clk) disable iff (!rst_n) &fault_valid);
  cp_fq_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) fq_dropped);

  // Q-CHANNEL DENY BY CAUSE
  cp_qdeny_read_open :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.read_open);
  cp_qdeny_write_open :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.write_open);
  cp_qdeny_w_owed :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.w_owed);
  cp_qdeny_walk :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.walk);
  cp_qdeny_command :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.command);
  cp_qdeny_presented :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.presented);
  cp_qdeny_core_port :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.core_port);
  cp_qdeny_stlb :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.stlb);
  cp_qdeny_fence :
  cover property (@(posedge clk) disable iff (!rst_n) deny_rise && busy_cause_q.fence);

  // RESET UNDER TRAFFIC
  // Each sequence ends in the first reset cycle, so these points have no disable clause.
  cp_reset_walk :
  cover property (@(posedge clk) (rst_n && (|walker_busy)) ##1 !rst_n);
  cp_reset_downstream :
  cover property (@(posedge clk) (rst_n && (|issued_any)) ##1 !rst_n);
  cp_reset_w_burst :
  cover property (@(posedge clk) (rst_n && (|w_owed)) ##1 !rst_n);
  cp_reset_command :
  cover property (@(posedge clk) (rst_n && cmd_busy) ##1 !rst_n);
  cp_reset_presented :
  cover property (@(posedge clk) rst_n ##1 (!rst_n && activity));
  cp_reset_first_access :
  cover property (@(posedge clk) !rst_n ##1 (rst_n && activity));

endmodule

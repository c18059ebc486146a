// Binds the IOMMU's cover points into its top level.
bind bg_iommu_top bg_iommu_cover #(
    .NUM_WALKERS(NUM_WALKERS)
) u_iommu_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fault_valid({fault_bus[3].valid, fault_bus[2].valid, fault_bus[1].valid, fault_bus[0].valid}),
    .fault_cause({
      fault_bus[3].record.cause,
      fault_bus[2].record.cause,
      fault_bus[1].record.cause,
      fault_bus[0].record.cause
    }),
    .take({u_camera_aw.take, u_camera_ar.take, u_display_aw.take, u_display_ar.take}),
    .bypass({u_camera_aw.bypass, u_camera_ar.bypass, u_display_aw.bypass, u_display_ar.bypass}),
    .down_valid(channel_axvalid),
    .down_ready({m1_axi_awready, m1_axi_arready, m0_axi_awready, m0_axi_arready}),
    .queue_empty({
      u_camera_aw.queue_empty,
      u_camera_ar.queue_empty,
      u_display_aw.queue_empty,
      u_display_ar.queue_empty
    }),
    .queue_full(~core_rsp_ready),
    .field_full({
      u_camera_aw.fifo_count_q == 2'(u_camera_aw.FIFO_DEPTH),
      u_camera_ar.fifo_count_q == 2'(u_camera_ar.FIFO_DEPTH),
      u_display_aw.fifo_count_q == 2'(u_display_aw.FIFO_DEPTH),
      u_display_ar.fifo_count_q == 2'(u_display_ar.FIFO_DEPTH)
    }),
    .head_error({
      u_camera_aw.head_error,
      u_camera_ar.head_error,
      u_display_aw.head_error,
      u_display_ar.head_error
    }),
    .head_blocked({
      u_camera_aw.head_blocked,
      u_camera_ar.head_blocked,
      u_display_aw.head_blocked,
      u_display_ar.head_blocked
    }),
    .issued_any({
      u_camera_aw.issued_count_q != '0,
      u_camera_ar.issued_count_q != '0,
      u_display_aw.issued_count_q != '0,
      u_display_ar.issued_count_q != '0
    }),
    .error_valid({
      chan_bus[3].err_valid, chan_bus[2].err_valid, chan_bus[1].err_valid, chan_bus[0].err_valid
    }),
    .error_len({
      chan_bus[3].err_len, chan_bus[2].err_len, chan_bus[1].err_len, chan_bus[0].err_len
    }),
    .drain_start(drain_bus[0].start),
    .w_valid({s1_axi_wvalid, s0_axi_wvalid}),
    .w_ready(device_wready),
    .w_owed(w_owed),
    .w_head_known({u_camera_w.head_known, u_display_w.head_known}),
    .w_head_drop({u_camera_w.head.drop, u_display_w.head.drop}),
    .down_w_valid(device_wvalid),
    .fq_pop(fq_pop),
    .fq_head_valid(fq_head_valid),
    .fq_dropped(u_faultq.dropped),
    .command_write(u_regs.write_done && (u_regs.offset == bg_iommu_pkg::REG_CMD)),
    .cmd_busy(cmd_busy),
    .qdeny(qdeny),
    .activity(activity),
    .channel_open(channel_open),
    .port_empty(port_empty),
    .walker_busy(walker_busy),
    .stlb_busy(stlb_busy),
    .fence_idle(fence_idle)
);

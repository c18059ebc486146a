// Binds the translation block's top-level checkers and cover points into the IOMMU's core.

// RESPONSE-BOUND TWINS
bind bg_iommu_top bg_bound_checker #(
    .NUM_WALKERS    (NUM_WALKERS),
    .WALKER_PER_HART(1'b1)
) u_bound_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_valid     (core_req_valid),
    .req_ready     (core_req_ready),
    .rsp_valid     (core_rsp_valid),
    .rsp_ready     (core_rsp_ready),
    .m_axi_arvalid (pte_axi_arvalid),
    .m_axi_arready (pte_axi_arready),
    .m_axi_arid    (pte_axi_arid),
    .m_axi_rvalid  (pte_axi_rvalid),
    .m_axi_rid     (pte_axi_rid),
    .pend_valid    (u_miss_tracker.pend_valid),
    .fill_valid    (u_miss_tracker.fill_valid),
    .lookup_request(u_miss_tracker.lookup_request),
    .lookup_grant  (u_miss_tracker.lookup_grant),
    .slot_attached (u_miss_tracker.slot_attached),
    .slot_walker   (u_miss_tracker.slot_walker_q),
    .queued        (u_miss_tracker.queued_q),
    .slot_waiting  (u_miss_tracker.slot_waiting),
    .accept_any    (u_miss_tracker.accept_any),
    .fence_running (u_miss_tracker.fence_running),
    .walk_start    (u_miss_tracker.walk_start),
    .walk_busy     (walker_busy),
    .walk_stale    (walker_stale),
    .walk_done     (u_miss_tracker.walk_done),
    .ar_request    (u_axi_rd.request),
    .ar_take       (u_axi_rd.take),
    .install_valid (u_stlb.install_valid),
    .install_ready (u_stlb.install_ready),
    .grant_scan    (u_stlb.grant_scan),
    .scan_request  (u_stlb.scan_request)
);

// IDLE AND STOPPED ENABLES
bind bg_iommu_top bg_activity_checker #(
    .NUM_WALKERS(NUM_WALKERS)
) u_activity_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .req_valid        (core_req_valid),
    .fence_valid      (fence_valid),
    .port_empty       (port_empty),
    .walker_busy      (walker_busy),
    .stlb_busy        (stlb_busy),
    .fence_idle       (fence_idle),
    .qaccept_n        (qaccept_n),
    .sram_enable      (u_stlb.sram_enable),
    .sram_write_enable(u_stlb.s1_write),
    .wc_probe_valid   (wc_probe_bus.valid),
    .wc_install_write (u_walk_cache.install_write),
    .ar_valid         (pte_axi_arvalid)
);

// CORE COVER POINTS
// Commands use the first fence port only, so the points of the second one are never hit here.
bind bg_iommu_top bg_cover #(
    .NUM_WALKERS(NUM_WALKERS)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fence_valid(fence_valid),
    .fence_accept(u_fence.accept),
    .fence_use_vaddr(fence_use_vaddr),
    .fence_use_asid(fence_use_asid),
    .fence_running(u_fence.running_q),
    .fence_hold(|port_fence_hold),
    .walker_active({
      g_walker[NUM_WALKERS-1].u_ptw.state_q.active, g_walker[0].u_ptw.state_q.active
    }),
    .walker_ar_pending({
      g_walker[NUM_WALKERS-1].u_ptw.state_q.ar_pending, g_walker[0].u_ptw.state_q.ar_pending
    }),
    .walker_read_outstanding({
      g_walker[NUM_WALKERS-1].u_ptw.state_q.read_outstanding,
      g_walker[0].u_ptw.state_q.read_outstanding
    }),
    .walker_install_pending({
      g_walker[NUM_WALKERS-1].u_ptw.state_q.install_pending,
      g_walker[0].u_ptw.state_q.install_pending
    }),
    .walker_level({g_walker[NUM_WALKERS-1].u_ptw.state_q.level, g_walker[0].u_ptw.state_q.level}),
    .walker_r_beat({g_walker[NUM_WALKERS-1].u_ptw.r_beat, g_walker[0].u_ptw.r_beat}),
    .walker_live({g_walker[NUM_WALKERS-1].u_ptw.live, g_walker[0].u_ptw.live}),
    .pte_reserved({g_walker[NUM_WALKERS-1].u_ptw.pte_reserved, g_walker[0].u_ptw.pte_reserved}),
    .pointer_fault({g_walker[NUM_WALKERS-1].u_ptw.pointer_fault, g_walker[0].u_ptw.pointer_fault}),
    .napot_fault({g_walker[NUM_WALKERS-1].u_ptw.napot_fault, g_walker[0].u_ptw.napot_fault}),
    .misaligned({g_walker[NUM_WALKERS-1].u_ptw.misaligned, g_walker[0].u_ptw.misaligned}),
    .access_clear({g_walker[NUM_WALKERS-1].u_ptw.access_clear, g_walker[0].u_ptw.access_clear}),
    .walker_busy(walker_busy),
    .m_axi_arvalid(pte_axi_arvalid),
    .m_axi_arready(pte_axi_arready),
    .m_axi_arid(pte_axi_arid),
    .m_axi_rresp(pte_axi_rresp),
    .slot_attached(u_miss_tracker.slot_attached),
    .slot_walker(u_miss_tracker.slot_walker_q),
    .wc_probe_valid(wc_probe_bus.valid),
    .wc_probe_hit(wc_probe_bus.hit),
    .wc_start_level(wc_probe_bus.start_level),
    .utlb_touch({
      g_port[3].u_port.u_utlb.lookup_touch,
      g_port[2].u_port.u_utlb.lookup_touch,
      g_port[1].u_port.u_utlb.lookup_touch,
      g_port[0].u_port.u_utlb.lookup_touch
    }),
    .utlb_size({
      g_port[3].u_port.utlb_leaf.size,
      g_port[2].u_port.utlb_leaf.size,
      g_port[1].u_port.utlb_leaf.size,
      g_port[0].u_port.utlb_leaf.size
    }),
    .stlb_rsp_valid(lookup_bus.rsp_valid),
    .stlb_rsp_hit(lookup_bus.rsp_hit),
    .stlb_rsp_size(lookup_bus.rsp_leaf.size),
    .rsp_valid(core_rsp_valid),
    .rsp_ready(core_rsp_ready),
    .rsp_passthrough({
      g_port[3].u_port.entry_passthrough_q[0],
      g_port[2].u_port.entry_passthrough_q[0],
      g_port[1].u_port.entry_passthrough_q[0],
      g_port[0].u_port.entry_passthrough_q[0]
    }),
    .qaccept_n(qaccept_n),
    .qdeny(qdeny),
    .wake_clear(wake_clear)
);

// Binds the test-plan cover points into the top level.
bind bg_tlb_top bg_cover #(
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
    // Walker 1 exists only in the large build. The last walker is named by NUM_WALKERS-1, so the
    // small build connects walker 0 twice.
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
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid(m_axi_arid),
    .m_axi_rresp(m_axi_rresp),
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
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready),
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

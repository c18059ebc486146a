bind bg_iommu_addr bg_iommu_addr_checker #(
    .ID_WIDTH   (ID_WIDTH),
    .FIFO_DEPTH (FIFO_DEPTH),
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_addr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axvalid(s_axvalid),
    .s_axready(s_axready),
    .closed(closed),
    .core_req_valid(core_req_valid),
    .core_req_ready(core_req_ready),
    .core_rsp_valid(core_rsp_valid),
    .core_rsp_ready(core_rsp_ready),
    .m_axvalid(m_axvalid),
    .m_axready(m_axready),
    .m_payload({
      m_axid, m_axaddr, m_axlen, m_axsize, m_axburst, m_axlock, m_axcache, m_axprot, m_axqos
    }),
    .err_valid(chan.err_valid),
    .err_id(chan.err_id),
    .err_len(chan.err_len),
    .err_done(chan.err_done),
    .complete(chan.complete),
    .drain_start(drain.start),
    .old_zero(drain.old_zero),
    .open(open),
    .fifo_count_q(fifo_count_q),
    .queue_count_q(queue_count_q),
    .queue_push(queue_push),
    .queue_pop(queue_pop),
    .head_error(head_error),
    .bypass(bypass),
    .hold_q(hold_q),
    .open_count_q(open_count_q),
    .issued_count_q(issued_count_q)
);

bind bg_iommu_top bg_apb_checker #(
    .ADDR_WIDTH(bg_iommu_pkg::APB_ADDR_WIDTH),
    .DATA_WIDTH(bg_iommu_pkg::APB_DATA_WIDTH)
) u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pprot  (pprot),
    .pready (pready),
    .prdata (prdata),
    .pslverr(pslverr)
);

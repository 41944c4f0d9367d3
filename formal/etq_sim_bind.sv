// Simulation checkers

`ifndef SYNTHESIS
bind etq_regs_axi etq_axil_rules u_axil_rules (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_awaddr (i_s_axil_awaddr),
    .i_awvalid(i_s_axil_awvalid),
    .i_awready(o_s_axil_awready),
    .i_wdata  (i_s_axil_wdata),
    .i_wvalid (i_s_axil_wvalid),
    .i_wready (o_s_axil_wready),
    .i_bresp  (o_s_axil_bresp),
    .i_bvalid (o_s_axil_bvalid),
    .i_bready (i_s_axil_bready),
    .i_arvalid(i_s_axil_arvalid),
    .i_arready(o_s_axil_arready),
    .i_rdata  (o_s_axil_rdata),
    .i_rresp  (o_s_axil_rresp),
    .i_rvalid (o_s_axil_rvalid),
    .i_rready (i_s_axil_rready),
    .i_write  (o_write),
    .i_read   (o_read)
);
`endif

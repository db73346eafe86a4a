// =============================================================================
// fu_tb_cover_bind.sv
// Binds the test plan cover points into tb_top
// =============================================================================
bind tb_top fu_tb_cover u_cover (
    .clk(clk),
    .rst_n(bus.rst_n),
    .out_tdata(bus.out_tdata),
    .out_tvalid(bus.out_tvalid),
    .out_tready(bus.out_tready),
    .out_tlast(bus.out_tlast),
    .apb_paddr(bus.apb_paddr),
    .apb_psel(bus.apb_psel),
    .apb_penable(bus.apb_penable),
    .apb_pwrite(bus.apb_pwrite),
    .apb_pstrb(bus.apb_pstrb),
    .apb_prdata(bus.apb_prdata),
    .apb_pready(bus.apb_pready),
    .apb_pslverr(bus.apb_pslverr),
    .irq(bus.irq),
    .link_active(bus.link_tvalid[0] | bus.link_tvalid[1] | bus.link_tvalid[2] | bus.link_tvalid[3] |
                 bus.link_tvalid[4])
);

// Checker binds for the arbiter, code SRAM and register file

bind olt_code_arbiter olt_code_arbiter_sva u_arbiter_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lane_valid_i(lane_valid_i),
    .acq_valid_i (acq_valid_i),
    .apb_valid_i (apb_valid_i),
    .lane_grant_o(lane_grant_o),
    .acq_grant_o (acq_grant_o),
    .apb_grant_o (apb_grant_o)
);

bind olt_codemem olt_codemem_sva u_codemem_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lane_req_i  (lane_req_i),
    .lane_ready_o(lane_ready_o),
    .lane_rsp_o  (lane_rsp_o),
    .acq_req_i   (acq_req_i),
    .acq_ready_o (acq_ready_o),
    .acq_rsp_o   (acq_rsp_o),
    .csr_req_i   (csr_req_i),
    .csr_rsp_o   (csr_rsp_o),
    .apb_grant   (apb_grant)
);

bind olt_regs olt_regs_sva u_regs_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .prdata_o     (prdata_o),
    .pstrb_i      (pstrb_i),
    .pready_o     (pready_o),
    .pslverr_o    (pslverr_o),
    .srst_req_o   (srst_req_o),
    .srst_busy_i  (srst_busy_i),
    .irq_event_i  (irq_event_i),
    .irq_status_q (irq_status_q),
    .irq_enable_q (irq_enable_q),
    .ctrl_enable_q(ctrl_enable_q),
    .unit_valid   (unit_valid)
);

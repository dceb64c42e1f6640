// Checker bind for the hand-off slice

bind olt_handoff_slice olt_handoff_sva u_handoff_sva (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .kill_i            (kill_i),
    .starting_i        (starting_i),
    .active_i          (active_i),
    .csr_req_i         (csr_req_i),
    .csr_rsp_o         (csr_rsp_o),
    .handoff_req_i     (handoff_req_i),
    .handoff_rsp_o     (handoff_rsp_o),
    .shadow_ready_i    (shadow_ready_i),
    .csr_shadow_write_o(csr_shadow_write_o),
    .csr_lane_o        (csr_lane_o),
    .csr_slot_o        (csr_slot_o),
    .handoff_we_o      (handoff_we_o),
    .handoff_channel_o (handoff_channel_o),
    .pool_o            (pool_o),
    .go_pend_o         (go_pend_o),
    .event_valid_o     (event_valid_o),
    .event_channel_o   (event_channel_o)
);

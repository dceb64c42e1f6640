// Checker bind for the requantizer

bind olt_dfe_requant olt_dfe_requant_sva u_requant_sva (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (valid_i),
    .sample_i(sample_i),
    .blank_i (blank_i),
    .valid_o (valid_o),
    .sample_o(sample_o)
);

// Checker bind for the dump queue

bind olt_dump_queue olt_dump_queue_sva u_dump_queue_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lane_valid_i(lane_valid_i),
    .lane_slot_i (lane_slot_i),
    .lane_dump_i (lane_dump_i),
    .dump_valid_o(dump_valid_o),
    .dump_ready_i(dump_ready_i),
    .dump_o      (dump_o),
    .queued_i    (queued_q),
    .head_valid_i(head_valid_q)
);

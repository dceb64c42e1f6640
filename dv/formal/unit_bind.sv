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

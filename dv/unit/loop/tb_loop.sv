// Loop engine unit testbench top

module tb_loop
  import olt_pkg::*;
  import olt_loop_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          srst_i,
    input  logic                          dump_valid_i,
    output logic                          dump_ready_o,
    input  logic [      ChannelWidth-1:0] dump_channel_i,
    input  logic [        CountWidth-1:0] dump_count_i,
    input  logic [NumTaps*2*AccWidth-1:0] dump_corr_i,
    input  logic                          dump_saturated_i,
    input  logic [          GenWidth-1:0] dump_carr_gen_i,
    input  logic [          GenWidth-1:0] dump_code_gen_i,
    input  logic [         RateWidth-1:0] dump_carr_rate_i,
    input  logic [         RateWidth-1:0] dump_code_rate_i,
    input  logic [        EpochWidth-1:0] dump_int_len_i,
    input  logic                          dump_disc_i,
    input  logic                          dump_carr_mode_i,
    input  logic                          dump_code_mode_i,
    input  logic [    CfgSelectWidth-1:0] dump_cfg_select_i,
    input  logic                          dump_commit_i,
    input  logic                          dump_first_i,
    input  logic                          cfg_write_valid_i,
    input  logic [      ChannelWidth-1:0] cfg_write_channel_i,
    input  logic [    CfgSelectWidth-1:0] cfg_write_select_i,
    input  logic [          CfgWidth-1:0] cfg_write_cfg_i,
    output logic                          commit_taken_valid_o,
    output logic [      ChannelWidth-1:0] commit_taken_channel_o,
    output logic                          update_valid_o,
    output logic [      ChannelWidth-1:0] update_channel_o,
    output logic [         RateWidth-1:0] update_carr_rate_o,
    output logic                          update_carr_apply_o,
    output logic [         RateWidth-1:0] update_code_rate_o,
    output logic                          update_code_apply_o,
    output logic [          GenWidth-1:0] update_carr_gen_o,
    output logic [          GenWidth-1:0] update_code_gen_o,
    output logic [                   2:0] update_lock_o,
    output logic [          Cn0Width-1:0] update_cn0_o,
    output logic                          rec_valid_o,
    input  logic                          rec_ready_i,
    output logic [                 511:0] rec_o,
    input  logic                          csr_valid_i,
    input  logic                          csr_write_i,
    input  logic [      ApbAddrWidth-1:0] csr_addr_i,
    input  logic [                  31:0] csr_wdata_i,
    output logic                          csr_ready_o,
    output logic                          csr_err_o,
    output logic [                  31:0] csr_rdata_o,
    output logic                          drop_o
);

  olt_dump_t dump;
  olt_cfg_write_t cfg_write;
  olt_commit_taken_t commit_taken;
  olt_update_t update;
  olt_dump_rec_t rec;
  olt_csr_req_t csr_req;
  olt_csr_rsp_t csr_rsp;

  // Assemble the dump
  always_comb begin
    dump = '0;
    dump.channel = dump_channel_i;
    dump.count = dump_count_i;
    dump.corr = dump_corr_i;
    dump.saturated = dump_saturated_i;
    dump.carr_gen = dump_carr_gen_i;
    dump.code_gen = dump_code_gen_i;
    dump.carr_rate = dump_carr_rate_i;
    dump.code_rate = dump_code_rate_i;
    dump.int_len = dump_int_len_i;
    dump.disc = olt_disc_e'(dump_disc_i);
    dump.carr_mode = olt_loop_mode_e'(dump_carr_mode_i);
    dump.code_mode = olt_loop_mode_e'(dump_code_mode_i);
    dump.cfg_select = dump_cfg_select_i;
    dump.commit = dump_commit_i;
    dump.first = dump_first_i;
  end

  // Assemble the configuration write
  assign cfg_write.valid = cfg_write_valid_i;
  assign cfg_write.channel = cfg_write_channel_i;
  assign cfg_write.select = cfg_write_select_i;
  assign cfg_write.cfg = cfg_write_cfg_i;

  assign csr_req.valid = csr_valid_i;
  assign csr_req.write = csr_write_i;
  assign csr_req.addr = csr_addr_i;
  assign csr_req.wdata = csr_wdata_i;

  olt_loop u_loop (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .srst_req_i    (srst_i),
      .dump_valid_i  (dump_valid_i),
      .dump_ready_o  (dump_ready_o),
      .dump_i        (dump),
      .cfg_write_i   (cfg_write),
      .commit_taken_o(commit_taken),
      .update_valid_o(update_valid_o),
      .update_o      (update),
      .rec_valid_o   (rec_valid_o),
      .rec_ready_i   (rec_ready_i),
      .rec_o         (rec),
      .csr_req_i     (csr_req),
      .csr_rsp_o     (csr_rsp),
      .drop_o        (drop_o)
  );

  // Flatten the results
  assign update_channel_o = update.channel;
  assign update_carr_rate_o = update.carr_rate;
  assign update_carr_apply_o = update.carr_apply;
  assign update_code_rate_o = update.code_rate;
  assign update_code_apply_o = update.code_apply;
  assign update_carr_gen_o = update.carr_gen;
  assign update_code_gen_o = update.code_gen;
  assign update_lock_o = {update.lock.code, update.lock.freq, update.lock.phase};
  assign update_cn0_o = update.cn0;
  assign rec_o = rec;
  assign commit_taken_valid_o = commit_taken.valid;
  assign commit_taken_channel_o = commit_taken.channel;
  assign csr_ready_o = csr_rsp.ready;
  assign csr_err_o = csr_rsp.err;
  assign csr_rdata_o = csr_rsp.rdata;

endmodule

// Tracking engine debug bench

module tb_track;
  import olt_pkg::*;

  localparam int unsigned NumModel = NumChannels;
  localparam int unsigned CodeLatency = 3;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Device under test
  logic srst_req;
  logic srst_busy;
  olt_frame_t frame;
  logic [SlotWidth-1:0] slot;
  olt_csr_req_t csr_req;
  olt_csr_rsp_t csr_rsp;
  olt_code_req_t [NumLanes-1:0] code_req;
  logic [NumLanes-1:0] code_ready;
  olt_code_rsp_t [NumLanes-1:0] code_rsp;
  logic dump_valid;
  logic dump_ready;
  olt_dump_t dump;
  logic update_valid;
  olt_update_t update;
  olt_cfg_write_t cfg_write;
  olt_commit_taken_t commit_taken;
  logic meas_valid;
  olt_meas_hdr_t meas_hdr;
  logic meas_rd_en;
  logic [ChannelWidth-1:0] meas_rd_idx;
  olt_meas_entry_t meas_rd_data;
  logic meas_release;
  olt_handoff_req_t handoff_req;
  olt_handoff_rsp_t handoff_rsp;
  logic late_start;
  logic refused;
  logic epoch_drop;

  olt_ctx u_ctx (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .srst_req_i    (srst_req),
      .srst_busy_o   (srst_busy),
      .frame_i       (frame),
      .slot_i        (slot),
      .csr_req_i     (csr_req),
      .csr_rsp_o     (csr_rsp),
      .code_req_o    (code_req),
      .code_ready_i  (code_ready),
      .code_rsp_i    (code_rsp),
      .dump_valid_o  (dump_valid),
      .dump_ready_i  (dump_ready),
      .dump_o        (dump),
      .update_valid_i(update_valid),
      .update_i      (update),
      .cfg_write_o   (cfg_write),
      .commit_taken_i(commit_taken),
      .meas_valid_o  (meas_valid),
      .meas_hdr_o    (meas_hdr),
      .meas_rd_en_i  (meas_rd_en),
      .meas_rd_idx_i (meas_rd_idx),
      .meas_rd_data_o(meas_rd_data),
      .meas_release_i(meas_release),
      .handoff_req_i (handoff_req),
      .handoff_rsp_o (handoff_rsp),
      .late_start_o  (late_start),
      .refused_o     (refused),
      .epoch_drop_o  (epoch_drop)
  );

  int errors;
  int checks;
  bit stress;
  bit meas_taking;
  bit latch_busy;
  int latency_max_model;
  olt_merge_probe_t probe_expected[$];

  // Frames: slot 0 of frame n starts at cycle FrameBase + 12 n
  localparam longint unsigned FrameBase = 20;
  longint unsigned frame_count;
  olt_sample_t [NumBands-1:0] frame_band;
  logic [NumBands-1:0][5:0] sample_seed;
  longint unsigned epoch_frames[$];

  function automatic logic signed [2:0] draw_sample();
    int value;
    value = $urandom_range(0, 6);
    return 3'(value - 3);
  endfunction

  always_comb begin
    frame = '0;
    frame.valid = cycle >= FrameBase;
    frame.count = frame_count;
    frame.band = frame_band;
    frame.epoch = 1'b0;
    foreach (epoch_frames[i]) begin
      if (epoch_frames[i] == frame_count) frame.epoch = frame.valid;
    end
    slot = cycle >= FrameBase ? SlotWidth'((cycle - FrameBase) % NumSlots) : '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      frame_count <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle + 1 >= FrameBase && (cycle + 1 - FrameBase) % NumSlots == 0) begin
        if (cycle + 1 > FrameBase) frame_count <= frame_count + 1;
        frame_band[0].i <= draw_sample();
        frame_band[0].q <= draw_sample();
        frame_band[1].i <= draw_sample();
        frame_band[1].q <= draw_sample();
      end
    end
  end

  // Code SRAM model with a fixed latency and a lossy grant
  logic [31:0] code_mem[CodeWords];
  typedef struct {
    longint unsigned due;
    logic [SlotWidth-1:0] tag;
    logic [CodeAddrWidth-1:0] addr;
  } code_pending_t;
  code_pending_t code_queue[NumLanes][$];

  always @(posedge clk) begin
    for (int l = 0; l < NumLanes; l++) begin
      code_rsp[l]   <= '0;
      code_ready[l] <= ($urandom_range(0, 3) != 0);
      if (code_req[l].valid && code_ready[l]) begin
        code_queue[l].push_back('{due: cycle + CodeLatency, tag: code_req[l].tag,
                                addr: code_req[l].addr});
      end
      if (code_queue[l].size() > 0 && code_queue[l][0].due <= cycle) begin
        code_rsp[l] <= '{
            valid: 1'b1,
            tag: code_queue[l][0].tag,
            data: code_mem[code_queue[l][0].addr]
        };
        void'(code_queue[l].pop_front());
      end
    end
  end

  // Register access with the timing of the APB bridge: ready ends the transfer, PREADY follows
  longint unsigned last_write_done;

  task automatic csr_access(input logic write, input logic [ApbAddrWidth-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    int guard;
    @(posedge clk);
    csr_req <= '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    guard = 0;
    do begin
      @(posedge clk);
      guard++;
    end while (!csr_rsp.ready && guard < 100);
    if (guard >= 100) begin
      $display("ERROR: register access 0x%05h timed out", addr);
      errors++;
    end
    rdata = csr_rsp.rdata;
    err = csr_rsp.err;
    last_write_done = cycle;
    csr_req <= '0;
    @(posedge clk);
  endtask

  task automatic csr_write(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] wdata,
                           input logic expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    csr_access(1'b1, addr, wdata, rdata, err);
    checks++;
    if (err !== expect_err) begin
      $display("ERROR: write 0x%05h = 0x%08h err %0b, expected %0b", addr, wdata, err, expect_err);
      errors++;
    end
  endtask

  task automatic csr_read(input logic [ApbAddrWidth-1:0] addr, output logic [31:0] rdata);
    logic err;
    csr_access(1'b0, addr, '0, rdata, err);
    if (err) begin
      $display("ERROR: read 0x%05h refused", addr);
      errors++;
    end
  endtask

  // Reference model of one channel, written from the interface specification
  class channel_model;
    int channel;
    bit running;
    bit started;
    longint unsigned start_sample;
    // configuration
    int code_len;
    int sec_len;
    bit memory;
    bit boc;
    int mem_slot;
    int sec_slot;
    int int_len;
    int spacing;
    bit band;
    bit disc;
    bit carr_mode;
    bit code_mode;
    logic [191:0] loop_cfg;
    bit primary[];
    // state
    bit [31:0] phase;
    int signed carr_rate;
    int signed cycles;
    longint chip_abs;
    bit [31:0] frac;
    bit [31:0] code_rate;
    int epoch;
    int sec;
    int acc[10];
    bit saturated;
    bit [3:0] carr_gen;
    bit [3:0] code_gen;
    bit [2:0] lock;
    bit [15:0] cn0;
    // pending events
    bit arm_pending;
    logic [191:0] expected_cfg[$];
    longint unsigned arm_cycle;
    logic [31:0] arm_words[9];
    bit update_pending;
    longint unsigned update_cycle;
    olt_update_t update_data;
    olt_dump_t expected[$];
    int dumps_checked;
    bit stop_pending;
    longint unsigned stop_cycle;
    bit awaiting;
    longint unsigned dump_sample;
    int latency;
    bit latency_new;
    bit merged;
    longint unsigned merge_count;
    olt_meas_entry_t meas;
    longint unsigned meas_count;

    function new(int c);
      channel = c;
    endfunction

    function automatic bit chip_bit(longint index);
      longint period;
      longint offset;
      bit secondary;
      longint sec_index;
      logic [31:0] word;
      period = index >= 0 ? index / code_len : -((-index + code_len - 1) / code_len);
      offset = index - period * code_len;
      secondary = 1'b0;
      if (sec_len != 0) begin
        sec_index = period % sec_len;
        if (sec_index < 0) sec_index += sec_len;
        word = code_mem[SecondaryBase+32*sec_slot+int'(sec_index)/32];
        secondary = word[int'(sec_index)%32];
      end
      if (memory) begin
        word = code_mem[PrimarySlotWords*mem_slot+int'(offset)/32];
        return word[int'(offset)%32] ^ secondary;
      end
      return primary[offset] ^ secondary;
    endfunction

    function automatic int saturate(int value);
      if (value > 8388607) begin
        saturated = 1'b1;
        return 8388607;
      end
      if (value < -8388608) begin
        saturated = 1'b1;
        return -8388608;
      end
      return value;
    endfunction

    // One sample in the read stage at cycle now
    bit merged_carr;
    bit merged_code;
    bit [31:0] held_code;

    function automatic void sample (longint unsigned now, longint unsigned count,
                                    olt_sample_t [NumBands-1:0] samples, bit epoch_frame);
      int cos_table[8] = '{2, 1, -1, -2, -2, -1, 1, 2};
      int sin_table[8] = '{1, 2, 2, 1, -1, -2, -2, -1};
      int signed adv_carr;
      bit [31:0] adv_code;
      int yi;
      int yq;
      int p;
      bit last;
      bit [31:0] tap_rate;
      longint s;
      longint whole;
      bit replica;
      longint unsigned sum;
      merged = 1'b0;
      latency_new = 1'b0;
      merged_carr = 1'b0;
      merged_code = 1'b0;
      if (running && stop_pending && stop_cycle + 3 <= now) begin
        running = 1'b0;
        stop_pending = 1'b0;
        arm_pending = 1'b0;
        update_pending = 1'b0;
      end
      if (!running) return;
      // Only an active channel merges; a waiting one drops the whole update
      if (update_pending && update_cycle < now && count <= start_sample) begin
        update_pending = 1'b0;
      end
      if (update_pending && update_cycle < now) begin
        update_pending = 1'b0;
        merged = 1'b1;
        merge_count = count;
        lock = update_data.lock;
        cn0 = update_data.cn0;
        if (awaiting) begin
          latency = int'(count + 1 - dump_sample);
          latency_new = 1'b1;
          awaiting = 1'b0;
        end
        if (update_data.carr_apply && update_data.carr_gen == carr_gen) begin
          carr_rate   = update_data.carr_rate;
          merged_carr = 1'b1;
        end
        if (update_data.code_apply && update_data.code_gen == code_gen) begin
          held_code   = code_rate;
          code_rate   = update_data.code_rate;
          merged_code = 1'b1;
        end
      end
      if (count < start_sample) return;
      adv_carr = carr_rate;
      adv_code = code_rate;
      tap_rate = merged_code ? held_code : code_rate;
      if (epoch_frame) begin
        meas = '0;
        meas.channel = ChannelWidth'(channel);
        meas.valid = 1'b1;
        meas.code_frac = frac;
        meas.chip = ChipWidth'(chip_abs % code_len);
        meas.epoch_count = EpochWidth'(epoch);
        meas.sec_index = SecIndexWidth'(sec);
        meas.carr_phase = phase;
        meas.carr_cycles = cycles;
        meas.lock = lock;
        meas.cn0 = cn0;
        meas.carr_gen = carr_gen;
        meas.code_gen = code_gen;
        meas.carr_rate = adv_carr;
        meas.code_rate = adv_code;
        meas_count = count;
      end
      p  = phase[31:29];
      yi = int'(samples[band].i) * cos_table[p] + int'(samples[band].q) * sin_table[p];
      yq = int'(samples[band].q) * cos_table[p] - int'(samples[band].i) * sin_table[p];
      for (int t = 0; t < 5; t++) begin
        s = longint'(frac) + longint'(2 - t) * longint'(spacing) * longint'(tap_rate);
        whole = s >>> 32;
        replica = chip_bit(chip_abs + whole) ^ (boc & s[31]);
        acc[2*t] = saturate(acc[2*t] + (replica ? -yi : yi));
        acc[2*t+1] = saturate(acc[2*t+1] + (replica ? -yq : yq));
      end
      begin
        sum = longint'(phase) + longint'(unsigned'(adv_carr));
        if (adv_carr >= 0 && sum[32]) cycles++;
        if (adv_carr < 0 && !sum[32]) cycles--;
        phase = sum[31:0];
      end
      last = 1'b0;
      begin
        sum  = longint'(frac) + longint'(adv_code);
        frac = sum[31:0];
        if (sum[32]) begin
          chip_abs++;
          if (chip_abs % code_len == 0) begin
            sec = sec + 1;
            if (sec == sec_len || sec >= 1024) sec = 0;
            epoch = epoch + 1;
            if (epoch >= int_len) begin
              last  = 1'b1;
              epoch = 0;
            end
          end
        end
      end
      carr_rate = adv_carr;
      code_rate = adv_code;
      if (last) begin
        olt_dump_t d;
        d = '0;
        d.channel = ChannelWidth'(channel);
        d.count = count;
        for (int t = 0; t < 5; t++) begin
          d.corr[t].i = 24'(acc[2*t]);
          d.corr[t].q = 24'(acc[2*t+1]);
        end
        d.saturated = saturated;
        d.carr_gen = carr_gen;
        d.code_gen = code_gen;
        d.carr_rate = carr_rate;
        d.code_rate = code_rate;
        d.int_len = EpochWidth'(int_len);
        d.disc = olt_disc_e'(disc);
        d.carr_mode = olt_loop_mode_e'(carr_mode);
        d.code_mode = olt_loop_mode_e'(code_mode);
        d.commit = arm_pending && arm_cycle + 3 <= now;
        expected.push_back(d);
        expected_cfg.push_back(loop_cfg);
        awaiting = 1'b1;
        dump_sample = count;
        foreach (acc[i]) acc[i] = 0;
        saturated = 1'b0;
        // Commit sampled in this read stage
        if (arm_pending && arm_cycle + 3 <= now) begin
          arm_pending = 1'b0;
          carr_mode = arm_words[2][24];
          code_mode = arm_words[2][25];
          int_len = arm_words[2][12:8];
          spacing = arm_words[2][21:16];
          loop_cfg = {
            arm_words[8], arm_words[7], arm_words[6], arm_words[5], arm_words[4], arm_words[3]
          };
          if (arm_words[2][0]) begin
            carr_rate = arm_words[0];
            carr_gen++;
          end
          if (arm_words[2][1]) begin
            code_rate = arm_words[1];
            code_gen++;
          end
        end
      end
    endfunction
  endclass

  channel_model models[NumModel];
  int model_channel[NumModel];
  logic [3:0] channel_carr_gen[NumChannels];
  logic [3:0] channel_code_gen[NumChannels];
  olt_desc_t handoff_desc;

  // LFSR helpers for the descriptor
  function automatic logic [13:0] lfsr_next(logic [13:0] state, logic [13:0] taps, int stages);
    logic feedback;
    feedback = ^(state & taps);
    return ({state[12:0], feedback}) & 14'((1 << stages) - 1);
  endfunction

  // Build a channel: model state and descriptor writes
  task automatic setup_channel(int index, int channel, bit memory, int code_len, int sec_len,
                               bit boc, int spacing, int int_len, bit band, longint unsigned start,
                               int start_chip, logic [31:0] start_frac, logic [31:0] start_phase,
                               int signed carr_rate, logic [31:0] code_rate, int mem_slot,
                               int sec_slot, int mode = 0);
    channel_model m;
    logic [13:0] taps[2];
    logic [13:0] init[2];
    int stages[2];
    int reset_chip[2];
    logic [13:0] state[2];
    logic [13:0] states[2][];
    logic [ApbAddrWidth-1:0] base;
    int start_sec;
    int first;
    m = new(channel);
    models[index] = m;
    model_channel[index] = channel;
    taps = '{14'h204, 14'h3A6};
    init = '{14'h3FF, 14'h2AB};
    stages = '{10, 10};
    reset_chip = '{0, code_len > 7 ? code_len - 7 : 0};
    m.code_len = code_len;
    m.sec_len = sec_len;
    m.memory = memory;
    m.boc = boc;
    m.mem_slot = mem_slot;
    m.sec_slot = sec_slot;
    m.int_len = int_len;
    m.spacing = spacing;
    m.band = band;
    m.disc = channel[0];
    m.carr_mode = 1'b0;
    m.code_mode = 1'b0;
    m.loop_cfg = {6{32'(channel * 7919)}};
    m.primary = new[code_len];
    for (int i = 0; i < 2; i++) begin
      states[i] = new[code_len];
      state[i]  = init[i];
      for (int c = 0; c < code_len; c++) begin
        if (c == 0 || (reset_chip[i] != 0 && c == reset_chip[i])) state[i] = init[i];
        states[i][c] = state[i];
        state[i] = lfsr_next(state[i], taps[i], stages[i]);
      end
    end
    for (int c = 0; c < code_len; c++) begin
      m.primary[c] = states[0][c][stages[0]-1] ^ states[1][c][stages[1]-1];
    end
    start_sec = sec_len != 0 ? 3 % sec_len : 0;
    m.phase = start_phase;
    m.carr_rate = carr_rate;
    m.cycles = 0;
    m.chip_abs = longint'(start_sec) * code_len + start_chip + 1000 * longint'(code_len) *
        (sec_len != 0 ? sec_len : 1);
    m.frac = start_frac;
    m.code_rate = code_rate;
    m.epoch = 0;
    m.sec = start_sec;
    m.carr_gen = channel_carr_gen[channel] + 4'd1;
    m.code_gen = channel_code_gen[channel] + 4'd1;
    m.start_sample = start;
    first = ((start_chip - 21) % code_len + code_len) % code_len;
    base = DescBase + ApbAddrWidth'(channel) * DescStride;
    handoff_desc = '0;
    handoff_desc.start.band = band;
    handoff_desc.start.code_src = olt_code_src_e'(memory);
    handoff_desc.start.boc = boc;
    handoff_desc.start.disc = olt_disc_e'(channel[0]);
    handoff_desc.start.start_at_count = mode != 1;
    handoff_desc.start.mem_slot = 6'(mem_slot);
    handoff_desc.start.sec_slot = 5'(sec_slot);
    handoff_desc.start.code_len = 14'(code_len);
    handoff_desc.start.sec_len = 11'(sec_len);
    for (int i = 0; i < 2; i++) begin
      handoff_desc.start.lfsr[i].taps = taps[i];
      handoff_desc.start.lfsr[i].stages = 4'(stages[i]);
      handoff_desc.start.lfsr[i].init = init[i];
      handoff_desc.start.lfsr[i].reset_chip = 14'(reset_chip[i]);
      handoff_desc.start.lfsr[i].state = states[i][first];
    end
    handoff_desc.start.start_chip = 14'(start_chip);
    handoff_desc.start.start_sec = 10'(start_sec);
    handoff_desc.start.start_frac = start_frac;
    handoff_desc.start.start_phase = start_phase;
    handoff_desc.start.start_count = start;
    handoff_desc.update.carr_rate = carr_rate;
    handoff_desc.update.code_rate = code_rate;
    handoff_desc.update.int_len = 5'(int_len);
    handoff_desc.update.spacing = 6'(spacing);
    handoff_desc.update.loop_cfg = {6{32'(channel * 7919)}};
    if (mode == 2) return;
    csr_write(
        base + 'h04, {
        11'd0, 5'(sec_slot), 2'd0, 6'(mem_slot), 3'd0, mode != 1, channel[0], boc, memory, band});
    csr_write(base + 'h08, {5'd0, 11'(sec_len), 2'd0, 14'(code_len)});
    for (int i = 0; i < 2; i++) begin
      csr_write(base + 'h0C + 12 * i, {12'd0, 4'(stages[i]), 2'd0, taps[i]});
      csr_write(base + 'h10 + 12 * i, {2'd0, 14'(reset_chip[i]), 2'd0, init[i]});
      csr_write(base + 'h14 + 12 * i, {18'd0, states[i][first]});
    end
    csr_write(base + 'h24, {11'd0, 5'd0, 2'd0, 14'(start_chip)});
    csr_write(base + 'h28, 32'(start_sec));
    csr_write(base + 'h2C, start_frac);
    csr_write(base + 'h30, start_phase);
    csr_write(base + 'h34, start[31:0]);
    csr_write(base + 'h38, start[63:32]);
    csr_write(base + 'h40, carr_rate);
    csr_write(base + 'h44, code_rate);
    csr_write(base + 'h48, {6'd0, 1'b0, 1'b0, 2'd0, 6'(spacing), 3'd0, 5'(int_len), 6'd0, 2'b00});
    for (int w = 0; w < 6; w++) begin
      csr_write(base + 'h4C + 4 * w, 32'(channel * 7919));
    end
  endtask

  // Start sample of an automatic start: first read stage CtrlLatency cycles after PREADY
  function automatic longint unsigned auto_start(longint unsigned done, int channel);
    longint unsigned read;
    read = done + 1 + CtrlLatency;
    while (read < FrameBase || (read - FrameBase) % NumSlots != longint'(channel % NumSlots)) begin
      read++;
    end
    return (read - FrameBase) / NumSlots + StartLeadMin;
  endfunction

  task automatic start_channel(int index, bit automatic_start = 1'b0);
    logic [31:0] value;
    csr_write(DescBase + ApbAddrWidth'(model_channel[index]) * DescStride, 32'h1);
    models[index].running = 1'b1;
    if (automatic_start) begin
      models[index].start_sample = auto_start(last_write_done, model_channel[index]);
      repeat (200) @(posedge clk);
      csr_read(DescBase + ApbAddrWidth'(model_channel[index]) * DescStride + 'h34, value);
      checks++;
      if (value != models[index].start_sample[31:0]) begin
        $display("ERROR: START_COUNT of channel %0d reads %0d, expected %0d", model_channel[index],
                 value, models[index].start_sample);
        errors++;
      end
    end
  endtask

  task automatic stop_channel(int index);
    csr_write(DescBase + ApbAddrWidth'(model_channel[index]) * DescStride, 32'h0);
    models[index].stop_pending = 1'b1;
    models[index].stop_cycle   = last_write_done;
  endtask

  task automatic retire_model(int index);
    channel_carr_gen[model_channel[index]] = models[index].carr_gen;
    channel_code_gen[model_channel[index]] = models[index].code_gen;
    models[index].expected.delete();
  endtask

  // Model runs in each channel's read stage
  always @(posedge clk) begin
    if (rst_n && frame.valid) begin
      for (int i = 0; i < NumModel; i++) begin
        if (models[i] != null && model_channel[i] % NumSlots == int'(slot)) begin
          models[i].sample(cycle, frame.count, frame.band, frame.epoch && meas_taking);
          if (models[i].latency_new) begin
            latency_max_model = models[i].latency > latency_max_model ?
                models[i].latency : latency_max_model;
          end
          if (models[i].merged) begin
            probe_expected.push_back('{channel: ChannelWidth'(model_channel[i]),
                                     count: models[i].merge_count, valid: 1'b1});
          end
        end
      end
    end
  end

  // Loop engine stand-in: one update per dump, some stale, some in firmware mode
  typedef struct {
    longint unsigned due;
    olt_update_t data;
  } update_pending_t;
  update_pending_t update_queue[$];
  int dumps_seen;
  int probe_seen;
  longint unsigned last_update;
  logic [191:0] cfg_table[NumChannels][NumCfgEntries];
  int commit_samples[longint unsigned];

  // Loop configuration entries as the loop engine keeps them
  always @(posedge clk) begin
    if (cfg_write.valid) begin
      cfg_table[cfg_write.channel][cfg_write.select] <= cfg_write.cfg;
    end
  end

  always @(posedge clk) begin
    update_valid <= 1'b0;
    commit_taken <= '0;
    dump_ready   <= stress ? (cycle % 8 == 7) : ($urandom_range(0, 7) == 0);
    if (dump_valid && dump_ready) begin
      int found;
      olt_update_t u;
      dumps_seen++;
      found = -1;
      for (int i = 0; i < NumModel; i++) begin
        if (models[i] != null && model_channel[i] == int'(dump.channel)) found = i;
      end
      checks++;
      if (found < 0 || models[found].expected.size() == 0) begin
        $display("ERROR: unexpected dump of channel %0d at %0d", dump.channel, dump.count);
        errors++;
      end else begin
        olt_dump_t want;
        logic [191:0] want_cfg;
        want = models[found].expected.pop_front();
        want_cfg = models[found].expected_cfg.pop_front();
        want.cfg_select = dump.cfg_select;
        checks++;
        if (dump.cfg_select >= CfgSelectWidth'(NumCfgEntries) ||
            cfg_table[dump.channel][dump.cfg_select] !== want_cfg) begin
          $display("ERROR: dump of channel %0d at %0d names entry %0d without its configuration",
                   dump.channel, dump.count, dump.cfg_select);
          errors++;
        end
        commit_taken <= '{valid: dump.commit, channel: dump.channel};
        if (dump.commit) commit_samples[dump.count]++;
        if (dump !== want) begin
          $display("ERROR: dump of channel %0d at %0d differs from the model", dump.channel,
                   dump.count);
          $display("  got  count %0d corr %h sat %0b gen %0d/%0d rates %h/%h len %0d", dump.count,
                   dump.corr, dump.saturated, dump.carr_gen, dump.code_gen, dump.carr_rate,
                   dump.code_rate, dump.int_len);
          $display("  want count %0d corr %h sat %0b gen %0d/%0d rates %h/%h len %0d", want.count,
                   want.corr, want.saturated, want.carr_gen, want.code_gen, want.carr_rate,
                   want.code_rate, want.int_len);
          errors++;
        end
        models[found].dumps_checked++;
        u = '0;
        u.channel = dump.channel;
        u.carr_rate = dump.carr_rate + 32'sd1000;
        u.code_rate = dump.code_rate + 32'd7;
        u.carr_apply = $urandom_range(0, 3) != 0;
        u.code_apply = $urandom_range(0, 3) != 0;
        u.carr_gen = dump.carr_gen ^ 4'($urandom_range(0, 5) == 0);
        u.code_gen = dump.code_gen;
        u.lock = 3'($urandom);
        u.cn0 = 16'($urandom);
        update_queue.push_back('{due: cycle + (stress ? 150 : $urandom_range(20, 400)), data: u});
      end
    end
    if (update_queue.size() > 0 && update_queue[0].due <= cycle && cycle >= last_update + 8) begin
      int found;
      last_update = cycle;
      update_valid <= 1'b1;
      update <= update_queue[0].data;
      for (int i = 0; i < NumModel; i++) begin
        if (models[i] != null && model_channel[i] == int'(update_queue[0].data.channel)) begin
          models[i].update_pending = 1'b1;
          models[i].update_cycle = cycle + 1;
          models[i].update_data = update_queue[0].data;
        end
      end
      void'(update_queue.pop_front());
    end
    if (u_ctx.u_shared.merge_probe.valid) probe_seen++;
  end

  // Measurement latch: the bench decides take or drop as the specification says
  typedef struct {
    longint unsigned count;
    int seq_index;
    int dropped;
  } meas_header_t;
  meas_header_t meas_expected[$];
  int meas_records;
  int meas_drops_expected;
  int meas_drops_seen;
  int epochs_seen;
  int release_delay;

  always @(posedge clk) begin
    if (rst_n && frame.valid && slot == 0) begin
      meas_taking = 1'b0;
      if (frame.epoch) begin
        meas_taking = !(latch_busy && !meas_release);
        epochs_seen++;
        if (meas_taking) begin
          latch_busy = 1'b1;
          meas_expected.push_back('{count: frame.count, seq_index: epochs_seen - 1,
                                  dropped: meas_drops_expected});
        end else begin
          meas_drops_expected++;
        end
      end
    end
    if (meas_release && !(rst_n && frame.valid && slot == 0 && frame.epoch && meas_taking)) begin
      latch_busy = 1'b0;
    end
    if (epoch_drop) meas_drops_seen++;
  end

  function automatic olt_meas_entry_t expected_entry(int c, longint unsigned count);
    olt_meas_entry_t e;
    e = '0;
    e.channel = ChannelWidth'(c);
    for (int i = 0; i < NumModel; i++) begin
      if (models[i] != null && model_channel[i] == c && models[i].meas_count == count &&
          models[i].meas.valid) begin
        e = models[i].meas;
      end
    end
    return e;
  endfunction

  initial begin
    meas_rd_en = 1'b0;
    meas_rd_idx = '0;
    meas_release = 1'b0;
    release_delay = 0;
    forever begin
      @(posedge clk);
      if (meas_valid) begin
        checks++;
        if (meas_expected.size() == 0 || meas_hdr.count != meas_expected[0].count) begin
          $display("ERROR: measurement header count %0d not expected", meas_hdr.count);
          errors++;
        end else if (meas_hdr.seq_number != 32'(meas_expected[0].seq_index) ||
                     meas_hdr.dropped != 32'(meas_expected[0].dropped)) begin
          $display("ERROR: measurement header seq_index %0d dropped %0d", meas_hdr.seq_number,
                   meas_hdr.dropped);
          errors++;
        end
        for (int c = 0; c < NumChannels; c++) begin
          olt_meas_entry_t want;
          meas_rd_en  <= 1'b1;
          meas_rd_idx <= ChannelWidth'(c);
          @(posedge clk);
          meas_rd_en <= 1'b0;
          @(posedge clk);
          checks++;
          want = expected_entry(c, meas_hdr.count);
          if (meas_rd_data !== want || meas_hdr.valid[c] !== want.valid) begin
            $display("ERROR: measurement entry %0d at %0d differs from the model", c,
                     meas_hdr.count);
            $display("  got  %h", meas_rd_data);
            $display("  want %h", want);
            errors++;
          end
        end
        meas_records++;
        void'(meas_expected.pop_front());
        repeat (release_delay) @(posedge clk);
        meas_release <= 1'b1;
        @(posedge clk);
        meas_release <= 1'b0;
        @(posedge clk);
      end
    end
  end

  // Merge probe against the model's merges
  always @(posedge clk) begin
    if (rst_n && u_ctx.u_shared.merge_probe.valid) begin
      int found;
      found = -1;
      foreach (probe_expected[i]) begin
        if (found < 0 && probe_expected[i].channel == u_ctx.u_shared.merge_probe.channel) found = i;
      end
      checks++;
      if (found < 0 || probe_expected[found].count != u_ctx.u_shared.merge_probe.count) begin
        $display("ERROR: merge probe channel %0d count %0d not expected",
                 u_ctx.u_shared.merge_probe.channel, u_ctx.u_shared.merge_probe.count);
        errors++;
      end else begin
        probe_expected.delete(found);
      end
    end
  end

  // Directed seq_index
  initial begin
    logic [31:0] value;
    errors = 0;
    checks = 0;
    dumps_seen = 0;
    probe_seen = 0;
    meas_records = 0;
    rst_n = 1'b0;
    srst_req = 1'b0;
    csr_req = '0;
    handoff_req = '0;
    for (int w = 0; w < CodeWords; w++) code_mem[w] = $urandom;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    $display("track: register map checks");
    csr_write(CtxBase + 'h00, 32'h1, 1'b1);
    csr_write(CtxBase + 'h0C, 32'h0, 1'b1);
    csr_read(CtxBase + 'h10, value);
    csr_write(DescBase + 'h48, 32'h0014_0000, 1'b1);
    csr_write(DescBase + 'h48, 32'h0029_0100, 1'b1);
    csr_write(DescBase + 'h3C, 32'h0, 1'b1);
    csr_write(DescBase + 'h00, 32'h2, 1'b1);
    csr_write(DescBase + 'h44, 32'h428F_5C29, 1'b1);
    csr_write(DescBase + 'h44, 32'h428F_5C28);
    csr_write(DescBase + 'h2C, 32'hDEAD_BEEF);
    csr_read(DescBase + 'h2C, value);
    checks++;
    if (value != 32'hDEAD_BEEF) begin
      $display("ERROR: descriptor read back 0x%08h", value);
      errors++;
    end
    csr_read(DescBase + 'h28, value);
    checks++;
    if (value != 32'h0) begin
      $display("ERROR: descriptor word reads 0x%08h after reset", value);
      errors++;
    end
    csr_read(DescBase + 95 * DescStride + 'h60, value);
    checks++;
    if (value != 32'h0) begin
      $display("ERROR: descriptor word of channel 95 reads 0x%08h after reset", value);
      errors++;
    end
    csr_write(DescBase + 'h04, 32'hFFFF_FFFF);
    csr_read(DescBase + 'h04, value);
    checks++;
    if (value != 32'h001F_3F1F) begin
      $display("ERROR: SIGNAL reserved bits read 0x%08h", value);
      errors++;
    end

    stress = $test$plusargs("stress");
    if (stress) begin
      $display("track: all 96 channels dumping on one sample");
      foreach (channel_carr_gen[c]) begin
        channel_carr_gen[c] = '0;
        channel_code_gen[c] = '0;
      end
      // Each descriptor word write is a read-modify-write of the row, so the 2,208 writes
      // take about 1,100 frames
      for (int c = 0; c < NumChannels; c++) begin
        setup_channel(c, c, 1'b0, 41, 0, c[1], 2 + c % 39, 1, c[0], 1800, 9, 32'h0,
                      32'(c * 32'h0123_4567), 32'sd1000 * c, 32'h2000_0000, 0, 0);
      end
      for (int c = 0; c < NumChannels; c++) start_channel(c);
      repeat (12 * 2100) @(posedge clk);
      begin
        logic [31:0] value;
        csr_read(CtxBase + 'h30, value);
        checks++;
        $display("track: LATENCY_MAX %0d frames, model %0d frames", value, latency_max_model);
        if (value != 32'(latency_max_model) || value * NumSlots > 1200) begin
          $display("ERROR: LATENCY_MAX %0d frames is wrong or over 1,200 cycles", value);
          errors++;
        end
      end

      // Arm every channel just after one boundary, so that all commit on the next one
      $display("track: arming all 96 channels for one boundary");
      begin
        int seen;
        logic [31:0] value;
        seen = dumps_seen;
        wait (dumps_seen > seen);
        for (int c = 0; c < NumChannels; c++) begin
          logic [ApbAddrWidth-1:0] base;
          logic [31:0] upd_ctrl;
          base = DescBase + ApbAddrWidth'(c) * DescStride;
          upd_ctrl = {6'd0, 1'b0, 1'b0, 2'd0, 6'(3 + c % 30), 3'd0, 5'd1, 6'd0, 2'b01};
          csr_write(base + 'h40, 32'sd777 * c);
          csr_write(base + 'h48, upd_ctrl);
          csr_write(base + 'h4C, 32'(c * 31 + 5));
          models[c].arm_words[0] = 32'sd777 * c;
          models[c].arm_words[1] = 32'h2000_0000;
          models[c].arm_words[2] = upd_ctrl;
          models[c].arm_words[3] = 32'(c * 31 + 5);
          for (int w = 4; w < 9; w++) models[c].arm_words[w] = 32'(c * 7919);
          csr_write(base + 'h00, 32'h3);
          models[c].arm_pending = 1'b1;
          models[c].arm_cycle   = last_write_done;
        end
        $display("track: last ARM write done at cycle %0d", last_write_done);
        repeat (12 * 800) @(posedge clk);
        foreach (commit_samples[sample]) begin
          $display("track: %0d commits at sample %0d", commit_samples[sample], sample);
        end
        checks++;
        if (commit_samples.num() != 1) begin
          $display("ERROR: the commits fell on %0d samples, expected one", commit_samples.num());
          errors++;
        end
        for (int c = 0; c < NumChannels; c++) begin
          csr_read(DescBase + ApbAddrWidth'(c) * DescStride, value);
          checks++;
          if (value[1] || models[c].arm_pending) begin
            $display("ERROR: channel %0d still armed (CH_CTRL 0x%08h, model %0b)", c, value,
                     models[c].arm_pending);
            errors++;
          end
        end
      end

      for (int c = 0; c < NumChannels; c++) begin
        checks++;
        if (models[c].dumps_checked < 3) begin
          $display("ERROR: channel %0d produced %0d dumps", c, models[c].dumps_checked);
          errors++;
        end
      end
      $display("track: %0d dumps, %0d merges probed, %0d left", dumps_seen, probe_seen,
               probe_expected.size());
      $display("%0d passed, %0d failed", checks - errors, errors);
      $finish;
      wait (0);
    end
    $display("track: starting channels");
    foreach (channel_carr_gen[c]) begin
      channel_carr_gen[c] = '0;
      channel_code_gen[c] = '0;
    end
    epoch_frames.push_back(900);
    epoch_frames.push_back(1900);
    epoch_frames.push_back(1930);
    epoch_frames.push_back(2600);
    setup_channel(0, 0, 1'b0, 50, 0, 1'b0, 4, 2, 1'b0, 400, 30, 32'h1234_5678, 32'h8000_0000,
                  32'sd12345678, 32'h3000_0000, 0, 0);
    setup_channel(1, 12, 1'b0, 37, 0, 1'b1, 40, 1, 1'b1, 410, 5, 32'h0, 32'h0, -32'sd98765432,
                  32'h4000_0000, 0, 0);
    setup_channel(2, 25, 1'b1, 70, 40, 1'b0, 2, 3, 1'b0, 420, 69, 32'hFFFF_0000, 32'h1,
                  32'sd5000000, 32'h2800_0000, 5, 7);
    setup_channel(3, 95, 1'b1, 200, 10, 1'b1, 1, 1, 1'b1, 430, 0, 32'h8000_0000, 32'h4000_0000,
                  32'sd77777, 32'h4200_0000, 47, 31);
    setup_channel(4, 1, 1'b0, 20, 33, 1'b0, 13, 2, 1'b0, 440, 19, 32'h7FFF_FFFF, 32'h0, -32'sd1,
                  32'h1000_0000, 0, 3);
    for (int i = 0; i < 5; i++) start_channel(i);

    // Same slot in five lanes, dumping in one cycle
    for (int i = 0; i < 5; i++) begin
      setup_channel(5 + i, 36 + 12 * i, 1'b0, 31, 0, 1'b0, 3, 1, 1'b0, 700, 4, 32'h0, 32'h2000_0000,
                    32'sd3333333, 32'h3800_0000, 0, 0);
    end
    for (int i = 0; i < 5; i++) start_channel(5 + i);

    repeat (12 * 600) @(posedge clk);
    $display("track: committing new spacing and rates on channel 0");
    begin
      logic [ApbAddrWidth-1:0] base;
      base = DescBase;
      csr_write(base + 'h40, 32'sd22222222);
      csr_write(base + 'h44, 32'h2000_0000);
      csr_write(base + 'h48, {6'd0, 1'b0, 1'b1, 2'd0, 6'd9, 3'd0, 5'd3, 6'd0, 2'b11});
      models[0].arm_words[0] = 32'sd22222222;
      models[0].arm_words[1] = 32'h2000_0000;
      models[0].arm_words[2] = {6'd0, 1'b0, 1'b1, 2'd0, 6'd9, 3'd0, 5'd3, 6'd0, 2'b11};
      for (int w = 3; w < 9; w++) models[0].arm_words[w] = 32'(0 * 7919);
      csr_write(base + 'h00, 32'h3);
      models[0].arm_pending = 1'b1;
      models[0].arm_cycle   = last_write_done;
      csr_write(base + 'h48, 32'h0001_0100, 1'b1);
    end

    $display("track: stopping channel 12 and restarting it with an automatic start");
    stop_channel(1);
    begin
      logic [31:0] value;
      csr_read(DescBase + 12 * DescStride, value);
      checks++;
      if (value[1:0] != 2'b00) begin
        $display("ERROR: CH_CTRL reads 0x%08h right after the stop", value);
        errors++;
      end
    end
    repeat (12 * 50) @(posedge clk);
    retire_model(1);
    setup_channel(10, 12, 1'b1, 100, 0, 1'b0, 7, 1, 1'b0, 0, 50, 32'h5555_0000, 32'h7000_0000,
                  32'sd2000000, 32'h2200_0000, 9, 0, 1);
    start_channel(10, 1'b1);

    $display("track: refusing a late start on channel 50");
    setup_channel(11, 50, 1'b0, 31, 0, 1'b0, 3, 1, 1'b0, frame_count + 100, 4, 32'h0, 32'h0, 32'sd1,
                  32'h1000_0000, 0, 0);
    begin
      int late_pulses;
      logic [31:0] value;
      csr_write(DescBase + 50 * DescStride, 32'h1);
      late_pulses = 0;
      repeat (40) begin
        @(posedge clk);
        if (late_start) late_pulses++;
      end
      csr_read(DescBase + 50 * DescStride, value);
      checks++;
      if (late_pulses != 1 || value != 32'h0) begin
        $display("ERROR: late start pulses %0d, CH_CTRL 0x%08h", late_pulses, value);
        errors++;
      end
      csr_read(CtxBase + 'h24, value);
      checks++;
      if (value != 32'h0004_0000) begin
        $display("ERROR: CH_LATE word 1 reads 0x%08h", value);
        errors++;
      end
      csr_write(CtxBase + 'h24, 32'h0004_0000);
      csr_read(CtxBase + 'h24, value);
      checks++;
      if (value != 32'h0) begin
        $display("ERROR: CH_LATE did not clear");
        errors++;
      end
      models[11] = null;
      model_channel[11] = -1;
    end

    $display("track: refusing short starts and a short ARM");
    begin
      int refused_pulses;
      int late_pulses;
      logic [31:0] value;
      logic [ApbAddrWidth-1:0] base;

      // Start with INT_LEN x L = 3 on channel 51
      base = DescBase + 51 * DescStride;
      setup_channel(11, 51, 1'b0, 3, 0, 1'b0, 3, 1, 1'b0, frame_count + 300, 0, 32'h0, 32'h0,
                    32'sd1, 32'h1000_0000, 0, 0);
      csr_write(base, 32'h1);
      refused_pulses = 0;
      late_pulses = 0;
      repeat (200) begin
        @(posedge clk);
        if (refused) refused_pulses++;
        if (late_start) late_pulses++;
      end
      csr_read(base, value);
      checks++;
      if (refused_pulses != 1 || late_pulses != 0 || value != 32'h0) begin
        $display("ERROR: short start pulses %0d late %0d, CH_CTRL 0x%08h", refused_pulses,
                 late_pulses, value);
        errors++;
      end
      csr_read(CtxBase + 'h44, value);
      checks++;
      if (value != 32'h0008_0000) begin
        $display("ERROR: CH_REFUSED word 1 reads 0x%08h", value);
        errors++;
      end
      csr_write(CtxBase + 'h44, 32'h0008_0000);

      // Late and short on the same channel set both bits
      csr_write(base + 'h34, 32'(frame_count + 10));
      csr_write(base + 'h38, 32'((frame_count + 10) >> 32));
      csr_write(base, 32'h1);
      repeat (200) @(posedge clk);
      csr_read(CtxBase + 'h44, value);
      checks++;
      if (value != 32'h0008_0000) begin
        $display("ERROR: CH_REFUSED word 1 reads 0x%08h after a late short start", value);
        errors++;
      end
      csr_read(CtxBase + 'h24, value);
      checks++;
      if (value != 32'h0008_0000) begin
        $display("ERROR: CH_LATE word 1 reads 0x%08h after a late short start", value);
        errors++;
      end
      csr_write(CtxBase + 'h44, 32'h0008_0000);
      csr_write(CtxBase + 'h24, 32'h0008_0000);

      // An ARM written before the load with INT_LEN 9 and L = 2 refuses the start, unless
      // the load came first and the ARM was refused at its write
      base = DescBase + 52 * DescStride;
      setup_channel(11, 52, 1'b0, 2, 0, 1'b0, 3, 10, 1'b0, frame_count + 300, 0, 32'h0, 32'h0,
                    32'sd1, 32'h1000_0000, 0, 0);
      csr_write(base, 32'h1);
      csr_write(base + 'h48, {6'd0, 1'b0, 1'b0, 2'd0, 6'd3, 3'd0, 5'd9, 6'd0, 2'b00});
      begin
        logic [31:0] unused_rdata;
        logic arm_err;
        logic [31:0] refused_word;
        csr_access(1'b1, base, 32'h3, unused_rdata, arm_err);
        repeat (200) @(posedge clk);
        csr_read(base, value);
        csr_read(CtxBase + 'h44, refused_word);
        checks++;
        if (refused_word == 32'h0010_0000 ? value != 32'h0 :
            !(refused_word == 32'h0 && arm_err && value == 32'h0000_0011)) begin
          $display("ERROR: CH_CTRL 0x%08h, CH_REFUSED 0x%08h, ARM err %0b after a short ARM",
                   value, refused_word, arm_err);
          errors++;
        end
        $display("track: early short ARM %s",
                 refused_word != 0 ? "refused the start" : "refused at its write");
      end
      csr_write(CtxBase + 'h44, 32'h0010_0000);
      csr_write(base, 32'h0);
      repeat (40) @(posedge clk);

      // An ARM written before the load with INT_LEN 10 and L = 2 is accepted
      csr_write(base + 'h48, {6'd0, 1'b0, 1'b0, 2'd0, 6'd3, 3'd0, 5'd10, 6'd0, 2'b00});
      csr_write(base, 32'h1);
      csr_write(base, 32'h3);
      repeat (200) @(posedge clk);
      csr_read(base, value);
      checks++;
      if (value != 32'h0000_0013) begin
        $display("ERROR: CH_CTRL 0x%08h after an early ARM that is not short", value);
        errors++;
      end
      csr_write(base, 32'h0);
      repeat (40) @(posedge clk);

      // An ARM after the load is refused at its write when short, accepted when not
      csr_write(base, 32'h1);
      repeat (200) @(posedge clk);
      csr_write(base + 'h48, {6'd0, 1'b0, 1'b0, 2'd0, 6'd3, 3'd0, 5'd9, 6'd0, 2'b00});
      csr_write(base, 32'h3, 1'b1);
      csr_read(base, value);
      checks++;
      if (value != 32'h0000_0011) begin
        $display("ERROR: CH_CTRL 0x%08h after a refused ARM", value);
        errors++;
      end
      csr_write(base + 'h48, {6'd0, 1'b0, 1'b0, 2'd0, 6'd3, 3'd0, 5'd10, 6'd0, 2'b00});
      csr_write(base, 32'h3);
      csr_read(base, value);
      checks++;
      if (value != 32'h0000_0013) begin
        $display("ERROR: CH_CTRL 0x%08h after an accepted ARM", value);
        errors++;
      end
      csr_write(base, 32'h0);
      repeat (40) @(posedge clk);
      csr_read(CtxBase + 'h44, value);
      checks++;
      if (value != 32'h0) begin
        $display("ERROR: CH_REFUSED word 1 reads 0x%08h at the end", value);
        errors++;
      end
      models[11] = null;
      model_channel[11] = -1;
    end

    $display("track: hand-off to pooled channels");
    begin
      logic [31:0] value;
      csr_write(CtxBase + 'h18, 32'h0000_00C0);
      csr_write(DescBase + 70 * DescStride + 'h2C, 32'h1, 1'b1);
      setup_channel(12, 70, 1'b0, 41, 0, 1'b0, 5, 1, 1'b1, frame_count + 200, 11, 32'h0,
                    32'h1000_0000, -32'sd4444444, 32'h3900_0000, 0, 0, 2);
      @(posedge clk);
      handoff_req <= '{valid: 1'b1, desc: handoff_desc};
      do begin
        @(posedge clk);
      end while (!handoff_rsp.done);
      handoff_req <= '0;
      checks++;
      if (!handoff_rsp.ok || handoff_rsp.channel != 7'd70) begin
        $display("ERROR: hand-off answered ok %0b channel %0d", handoff_rsp.ok,
                 handoff_rsp.channel);
        errors++;
      end
      models[12].running = 1'b1;
      repeat (3) @(posedge clk);
      handoff_req <= '{valid: 1'b1, desc: handoff_desc};
      do begin
        @(posedge clk);
      end while (!handoff_rsp.done);
      handoff_req <= '0;
      checks++;
      if (!handoff_rsp.ok || handoff_rsp.channel != 7'd71) begin
        $display("ERROR: second hand-off answered ok %0b channel %0d", handoff_rsp.ok,
                 handoff_rsp.channel);
        errors++;
      end
      repeat (3) @(posedge clk);
      handoff_req <= '{valid: 1'b1, desc: handoff_desc};
      do begin
        @(posedge clk);
      end while (!handoff_rsp.done);
      handoff_req <= '0;
      checks++;
      if (handoff_rsp.ok) begin
        $display("ERROR: hand-off with an empty pool answered ok");
        errors++;
      end
      csr_read(CtxBase + 'h18, value);
      checks++;
      if (value != 32'h0) begin
        $display("ERROR: CH_POOL word 2 reads 0x%08h after the hand-offs", value);
        errors++;
      end
      csr_write(DescBase + 71 * DescStride, 32'h0);
    end

    release_delay = 1000;
    repeat (12 * 2200) @(posedge clk);
    $display("track: reading LATENCY_MAX");
    begin
      logic [31:0] value;
      csr_read(CtxBase + 'h30, value);
      checks++;
      if (value != 32'(latency_max_model)) begin
        $display("ERROR: LATENCY_MAX reads %0d, expected %0d", value, latency_max_model);
        errors++;
      end
    end

    $display("track: finishing with a tracking soft reset");
    @(posedge clk);
    srst_req <= 1'b1;
    @(posedge clk);
    srst_req <= 1'b0;
    foreach (models[i]) begin
      if (models[i] != null) models[i].running = 1'b0;
    end
    @(posedge clk);
    checks++;
    if (!srst_busy) begin
      $display("ERROR: soft reset not busy");
      errors++;
    end
    while (srst_busy) @(posedge clk);
    begin
      logic [31:0] value;
      for (int w = 0; w < 3; w++) begin
        csr_read(CtxBase + 4 * w, value);
        checks++;
        if (value != 0) begin
          $display("ERROR: CH_ACTIVE word %0d reads 0x%08h after the soft reset", w, value);
          errors++;
        end
      end
    end
    repeat (12 * 100) @(posedge clk);

    for (int i = 0; i < NumModel; i++) begin
      if (models[i] != null) begin
        $display("track: channel %0d checked %0d dumps, %0d left", model_channel[i],
                 models[i].dumps_checked, models[i].expected.size());
        if (models[i].dumps_checked < 2 && i != 1) begin
          $display("ERROR: channel %0d produced too few dumps", model_channel[i]);
          errors++;
        end
      end
    end
    $display("track: %0d dumps, %0d merges probed, %0d left, %0d measurement records", dumps_seen,
             probe_seen, probe_expected.size(), meas_records);
    checks++;
    if (meas_records != 3 || meas_drops_seen != 1 || meas_drops_expected != 1) begin
      $display("ERROR: %0d records and %0d drops, expected 3 and 1", meas_records, meas_drops_seen);
      errors++;
    end
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule

// Hand-off and APB random bench

module olt_handoff_tb;
  import olt_pkg::*;
  import olt_track_pkg::*;

  localparam int unsigned UsedChannels = 16;
  localparam int unsigned PortWait = 9;
  localparam int unsigned ReadyCycles = 48;
  localparam int unsigned KillCycles = 13;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Device under test
  logic kill;
  logic [SlotWidth-1:0] slot;
  logic [NumLanes-1:0] take_go;
  logic [NumLanes-1:0] take_stop;
  logic [NumLanes-1:0][NumSlots-1:0] starting;
  logic [NumLanes-1:0][NumSlots-1:0] active;
  olt_csr_req_t csr_req;
  olt_csr_rsp_t csr_rsp;
  olt_handoff_req_t handoff_req;
  olt_handoff_rsp_t handoff_rsp;
  logic shadow_ready;
  logic csr_grant;
  logic csr_row_done;
  olt_desc_words_t csr_row;
  logic csr_shadow_read;
  logic csr_shadow_write;
  logic csr_shadow_fetch;
  logic [LaneWidth-1:0] csr_lane;
  logic [SlotWidth-1:0] csr_slot;
  logic handoff_grant;
  logic handoff_port_req;
  logic handoff_we;
  logic [ChannelWidth-1:0] handoff_channel;
  logic [NumLanes-1:0][NumSlots-1:0] pool;
  logic [NumLanes-1:0][NumSlots-1:0] go_pend;
  logic [NumLanes-1:0][NumSlots-1:0] stop_pend;
  logic [NumLanes-1:0][NumSlots-1:0] stopping;
  logic event_valid;
  logic [ChannelWidth-1:0] event_channel;

  olt_handoff_slice u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .kill_i            (kill),
      .slot_i            (slot),
      .take_go_i         (take_go),
      .take_stop_i       (take_stop),
      .starting_i        (starting),
      .active_i          (active),
      .csr_req_i         (csr_req),
      .csr_rsp_o         (csr_rsp),
      .handoff_req_i     (handoff_req),
      .handoff_rsp_o     (handoff_rsp),
      .shadow_ready_i    (shadow_ready),
      .csr_grant_i       (csr_grant),
      .csr_row_done_i    (csr_row_done),
      .csr_row_i         (csr_row),
      .csr_shadow_read_o (csr_shadow_read),
      .csr_shadow_write_o(csr_shadow_write),
      .csr_shadow_fetch_o(csr_shadow_fetch),
      .csr_lane_o        (csr_lane),
      .csr_slot_o        (csr_slot),
      .handoff_grant_i   (handoff_grant),
      .handoff_req_o     (handoff_port_req),
      .handoff_we_o      (handoff_we),
      .handoff_channel_o (handoff_channel),
      .pool_o            (pool),
      .go_pend_o         (go_pend),
      .stop_pend_o       (stop_pend),
      .stopping_o        (stopping),
      .event_valid_o     (event_valid),
      .event_channel_o   (event_channel)
  );

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Lane model: a taken start waits, then runs or is refused; a taken stop ends later
  int unsigned lane_timer[NumLanes][NumSlots];
  logic [NumLanes-1:0][NumSlots-1:0] stop_taken;

  always_comb begin
    take_go   = '0;
    take_stop = '0;
    for (int l = 0; l < NumLanes; l++) begin
      take_go[l] = go_pend[l][slot] && !stopping[l][slot] && !starting[l][slot] &&
          !active[l][slot] && !kill;
      take_stop[l] = stop_pend[l][slot] && !kill;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= '0;
      starting <= '0;
      active <= '0;
      stop_taken <= '0;
      for (int l = 0; l < NumLanes; l++) begin
        for (int s = 0; s < NumSlots; s++) begin
          lane_timer[l][s] <= 0;
        end
      end
    end else begin
      slot <= slot == SlotWidth'(NumSlots - 1) ? '0 : slot + 1'b1;
      for (int l = 0; l < NumLanes; l++) begin
        for (int s = 0; s < NumSlots; s++) begin
          if (kill) begin
            starting[l][s] <= 1'b0;
            active[l][s] <= 1'b0;
            stop_taken[l][s] <= 1'b0;
          end else if (take_go[l] && slot == SlotWidth'(s)) begin
            starting[l][s]   <= 1'b1;
            lane_timer[l][s] <= 3 + $urandom % 24;
          end else if (take_stop[l] && slot == SlotWidth'(s)) begin
            stop_taken[l][s] <= 1'b1;
            lane_timer[l][s] <= 1 + $urandom % 6;
          end else if (lane_timer[l][s] != 0) begin
            lane_timer[l][s] <= lane_timer[l][s] - 1;
          end else if (stop_taken[l][s]) begin
            starting[l][s] <= 1'b0;
            active[l][s] <= 1'b0;
            stop_taken[l][s] <= 1'b0;
          end else if (starting[l][s]) begin
            starting[l][s] <= 1'b0;
            active[l][s]   <= chance(90);
          end
        end
      end
    end
  end

  // Shadow port: ready after the clear, grants at random and a hand-off within PortWait
  int unsigned ready_count;
  int unsigned port_wait;

  always_comb begin
    shadow_ready = ready_count >= ReadyCycles;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_count <= 0;
      port_wait <= 0;
      csr_row_done <= 1'b0;
      csr_row <= '0;
    end else begin
      if (ready_count < ReadyCycles) begin
        ready_count <= ready_count + 1;
      end
      port_wait <= (handoff_port_req && shadow_ready && !handoff_grant) ? port_wait + 1 : 0;
      csr_row_done <= csr_grant;
      for (int w = 0; w < NumDescWords; w++) begin
        csr_row[w] <= $urandom;
      end
    end
  end

  logic csr_grant_roll;
  logic handoff_grant_roll;

  always_ff @(posedge clk) begin
    csr_grant_roll <= chance(50);
    handoff_grant_roll <= chance(40);
  end

  assign csr_grant = (csr_shadow_read || csr_shadow_write || csr_shadow_fetch) &&
      shadow_ready && !kill && csr_grant_roll;
  assign handoff_grant = handoff_port_req && shadow_ready &&
      (handoff_grant_roll || port_wait >= PortWait);

  // Register manager: held until ready, low for a cycle after, none during a soft reset
  int unsigned kill_count;
  int unsigned gap;
  logic csr_after_ready;

  function automatic olt_csr_req_t random_access();
    olt_csr_req_t req;
    int unsigned  pick;
    int unsigned  channel;
    channel = $urandom % UsedChannels;
    pick = $urandom % 100;
    req = '0;
    req.valid = 1'b1;
    if (pick < 30) begin
      req.write = 1'b1;
      req.addr  = CtxBase + 20'h10;
      req.wdata = 32'($urandom & $urandom & 32'(16'hFFFF));
    end else if (pick < 55) begin
      req.write = 1'b1;
      req.addr  = DescBase + DescStride * ApbAddrWidth'(channel);
      req.wdata = chance(60) ? 32'd1 : 32'd0;
    end else if (pick < 75) begin
      req.write = 1'b1;
      req.addr  = DescBase + DescStride * ApbAddrWidth'(channel) + (chance(50) ? 20'h04 : 20'h40);
      req.wdata = $urandom;
    end else if (pick < 90) begin
      req.addr = CtxBase + (chance(50) ? 20'h10 : 20'h00);
    end else begin
      req.addr = DescBase + DescStride * ApbAddrWidth'(channel) + (chance(50) ? 20'h00 : 20'h04);
    end
    return req;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_req <= '0;
      kill <= 1'b0;
      kill_count <= 0;
      gap <= 0;
      csr_after_ready <= 1'b0;
    end else begin
      csr_after_ready <= csr_rsp.ready;
      if (csr_req.valid) begin
        if (csr_rsp.ready) begin
          csr_req <= '0;
          gap <= $urandom % 4;
        end
      end else if (kill_count != 0) begin
        kill_count <= kill_count - 1;
        kill <= kill_count > 1;
      end else if (csr_after_ready) begin
        // Leave the cycle after ready empty
      end else if (gap != 0) begin
        gap <= gap - 1;
      end else if (chance(1) && chance(20)) begin
        kill <= 1'b1;
        kill_count <= KillCycles;
      end else begin
        csr_req <= random_access();
      end
    end
  end

  // Acquisition: a request held until its answer and dropped for a cycle after
  logic handoff_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_req <= '0;
      handoff_done_q <= 1'b0;
    end else begin
      handoff_done_q <= handoff_rsp.done;
      if (handoff_req.valid) begin
        if (handoff_rsp.done) begin
          handoff_req.valid <= 1'b0;
        end
      end else if (!handoff_done_q && chance(4)) begin
        handoff_req.valid <= 1'b1;
        handoff_req.desc  <= '0;
      end
    end
  end

  // Count what the run reached
  longint unsigned handoff_ok;
  longint unsigned handoff_none;
  longint unsigned handoff_killed;
  longint unsigned pooled_refused;
  longint unsigned pool_writes;
  longint unsigned held_refused;
  logic pooled_write_q;
  logic held_write_q;
  logic kill_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_ok <= 0;
      handoff_none <= 0;
      handoff_killed <= 0;
      pooled_refused <= 0;
      pool_writes <= 0;
      held_refused <= 0;
      pooled_write_q <= 1'b0;
      held_write_q <= 1'b0;
      kill_seen_q <= 1'b0;
    end else begin
      kill_seen_q <= handoff_req.valid && (kill_seen_q || kill);
      if (handoff_rsp.done) begin
        if (handoff_rsp.ok) begin
          handoff_ok <= handoff_ok + 1;
        end else if (kill_seen_q || kill) begin
          handoff_killed <= handoff_killed + 1;
        end else begin
          handoff_none <= handoff_none + 1;
        end
      end
      if (csr_req.valid && !csr_after_ready && csr_req.write && csr_req.addr >= DescBase &&
          csr_req.addr < DescBase + DescStride * ApbAddrWidth'(UsedChannels)) begin
        pooled_write_q <= pool[0][csr_req.addr[10:7]] || pooled_write_q;
        held_write_q <= held_write_q || (!pool[0][csr_req.addr[10:7]] &&
            u_dut.handoff_own && handoff_channel == ChannelWidth'(csr_req.addr[10:7]));
      end
      if (csr_rsp.ready) begin
        pooled_refused <= pooled_refused + longint'(pooled_write_q && csr_rsp.err);
        held_refused   <= held_refused + longint'(held_write_q && csr_rsp.err);
        pooled_write_q <= 1'b0;
        held_write_q   <= 1'b0;
      end
      if (csr_req.valid && csr_rsp.ready && csr_req.write && csr_req.addr == CtxBase + 20'h10) begin
        pool_writes <= pool_writes + 1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 200000;
    end
    rst_n = 1'b0;
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (cycle < cycles) begin
      @(posedge clk);
      cycle++;
      if (cycle % 50000 == 0) begin
        $display(
            "handoff_tb: cycle %0d, %0d hand-offs loaded, %0d found none, %0d pooled writes refused",
            cycle, handoff_ok, handoff_none, pooled_refused);
      end
    end
    $display("handoff_tb: %0d hand-offs loaded, %0d found none, %0d met a soft reset", handoff_ok,
             handoff_none, handoff_killed);
    $display("handoff_tb: %0d CH_POOL writes, %0d descriptor writes to pooled channels refused",
             pool_writes, pooled_refused);
    $display("handoff_tb: %0d writes refused because a hand-off held the unpooled channel",
             held_refused);
    if (handoff_ok == 0 || handoff_none == 0 || pooled_refused == 0 || pool_writes == 0) begin
      $display("FAIL: the run did not reach every case");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

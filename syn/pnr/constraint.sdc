# Core clock and port timing at 480 MHz (ASAP7 units are picoseconds)

set period 2083
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 20 [get_clocks clk]

# Neighbouring units sit on the same balanced clock tree as this unit, so their flops see this
# unit's own insertion delay. The virtual clock clk_io carries that delay as source latency.
# One constraint file cannot give each corner its own latency, so the flow repairs against the
# value of OLT_IO_CORNER (the fast corner by default, where port hold is tight) and
# syn/pnr/signoff.tcl times each corner with the insertion delay measured on the routed tree.
#
# Insertion delay of each unit's own tree at the slow (WC) and fast (BC) corners. Units without
# an entry take the trees of the earlier small-unit layouts (about 300 ps slow, 150 ps fast).
array set io_latency {
  default,WC 300
  default,BC 150
}

# Mean insertion delay of each unit's own tree, from the sign-off summary of make pnr. The
# olt_codemem entry is its tree after global routing, timed with placement parasitics, because
# its first layout stopped in the detailed route.
array set io_latency {
  olt_regs,WC 81
  olt_regs,BC 43
  olt_time,WC 146
  olt_time,BC 83
  olt_codemem,WC 412
  olt_codemem,BC 299
  olt_dma,WC 410
  olt_dma,BC 219
  olt_dfe,WC 178
  olt_dfe,BC 105
  olt_acqbuf,WC 397
  olt_acqbuf,BC 216
}
# olt_acq (64 cells): its first layout's tree after clock tree synthesis was about 690 ps deep
# at the slow corner; the fast-corner figure is that depth scaled by olt_codemem's fast/slow
# ratio (0.73), until a routed tree of olt_acq is measured
array set io_latency {
  olt_acq,WC 690
  olt_acq,BC 500
}
set io_corner BC
if {[info exists ::env(OLT_IO_CORNER)]} {
  set io_corner $::env(OLT_IO_CORNER)
}
set io_key default,$io_corner
if {[info exists ::env(DESIGN_NAME)] && [info exists io_latency($::env(DESIGN_NAME),$io_corner)]} {
  set io_key $::env(DESIGN_NAME),$io_corner
}
create_clock -name clk_io -period $period
set_clock_latency -source $io_latency($io_key) [get_clocks clk_io]
set_clock_uncertainty 20 [get_clocks clk_io]

# A port registered on at least one side of its net gets a third of the cycle outside and
# 30 ps at least, the clock-to-output delay of a neighbouring flop less its hold time
set io_max [expr {$period / 3.0}]
set io_min 30
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_io -max $io_max $inputs
set_input_delay -clock clk_io -min $io_min $inputs
set_output_delay -clock clk_io -max $io_max [all_outputs]
set_output_delay -clock clk_io -min $io_min [all_outputs]
set_load 2.0 [all_outputs]

# Nets with logic on both sides of a partition boundary. Each entry sets the maximum delay
# outside one port, so the unit keeps the rest of the cycle for its own logic. On every such net
# the output delay of the driving port and the input delay of the receiving port add up to at
# least 2,213 ps (the cycle less 20 ps of uncertainty, plus 150 ps of wire between the layouts),
# and through a partition that passes the net on, its input and output delays leave it its own
# share. A registered driver whose receiver keeps more than two thirds of the cycle gets an
# entry too, so that the pair adds up the same way. The APB address and data reach the register
# ports of the units as wires through olt_regs from pins timed a third of the cycle outside the
# block, so those ports leave that third and the wires. An entry on one bit of a bus follows the
# entry on the bus and overrides it.
set port_delays {
  {olt_regs acq_csr_req_o[53] out 630 "APB request valid decoded here, into olt_acq_control"}
  {olt_regs code_csr_req_o[53] out 720 "APB request valid decoded here, into olt_codemem"}
  {olt_regs ctx_csr_req_o[53] out 750 "APB request valid decoded here, into olt_ctx_shared"}
  {olt_regs dfe_csr_req_o[53] out 810 "APB request valid decoded here, into the first olt_dfe"}
  {olt_regs dfe_csr_req_o[107] out 800 "APB request valid decoded here, into the second olt_dfe"}
  {olt_regs dma_csr_req_o[53] out 810 "APB request valid decoded here, into olt_dma"}
  {olt_regs loop_csr_req_o[53] out 600 "APB request valid decoded here, into olt_loop_engine"}
  {olt_regs time_csr_req_o[53] out 880 "APB request valid decoded here, into olt_time"}
  {olt_regs srst_req_o out 1603 "soft resets from flops, into the lane kill of olt_ctx_shared"}
  {olt_regs code_csr_rsp_i in 1350 "code SRAM window answer, muxed in olt_codemem"}
  {olt_regs code_csr_rsp_i[33] in 910 "window ready of olt_codemem, decoded from its arbiter"}
  {olt_regs time_csr_rsp_i in 1680 "time base read data, muxed from its request in the same cycle"}
  {olt_regs time_csr_rsp_i[32] in 1690 "time base refusal, checked on the request in the same cycle"}
  {olt_regs time_csr_rsp_i[33] in 694 "time base ready, registered in olt_time, so a third of the cycle"}
  {olt_regs irq_event_i in 1519 "events from flops of every unit and decoded in olt_ctx_shared and olt_acq_control"}
  {olt_regs srst_busy_i in 760 "soft-reset busy decoded in olt_ctx_shared, olt_dma and olt_acq_control"}
  {olt_time csr_req_i in 980 "address and data wired through olt_regs from the APB pins"}
  {olt_time csr_req_i[53] in 1350 "request valid decoded in olt_regs"}
  {olt_time csr_rsp_o out 540 "read data muxed from the request, into the read data of olt_regs"}
  {olt_time csr_rsp_o[32] out 540 "refusal checked on the request, into the completion of olt_regs"}
  {olt_time csr_rsp_o[33] out 1519 "time base ready from flops, into the completion of olt_regs"}
  {olt_time frame_o out 1553 "frame from flops, into the frame line and measurement enable of olt_ctx_shared"}
  {olt_time slot_o out 1783 "read slot from flops, into the slot choice of olt_ctx_shared and the stage slots of olt_lane_core"}
  {olt_dfe csr_req_i in 910 "address and data wired through olt_regs from the APB pins"}
  {olt_dfe csr_req_i[53] in 1420 "request valid decoded in olt_regs"}
  {olt_codemem csr_req_i in 1440 "address and data wired through olt_regs from the APB pins"}
  {olt_codemem csr_req_i[53] in 1500 "request valid decoded in olt_regs"}
  {olt_codemem lane_req_i in 840 "lane code request muxed in olt_lane_core"}
  {olt_codemem acq_rsp_o out 1000 "acquisition code word, decoded in olt_acq_control"}
  {olt_codemem csr_rsp_o out 870 "window answer, into the read mux of olt_regs"}
  {olt_codemem csr_rsp_o[33] out 1310 "window ready, into the completion of olt_regs"}
  {olt_dma csr_req_i in 910 "address and data wired through olt_regs from the APB pins"}
  {olt_dma csr_req_i[53] in 1420 "request valid decoded in olt_regs"}
  {olt_dma meas_rd_data_i in 1310 "measurement entry read mux in olt_ctx_shared"}
  {olt_dma meas_rd_en_o out 870 "measurement read enable, decoded in olt_ctx_shared"}
  {olt_dma rec_ready_o out 1670 "record ready, into the update and record stage of olt_loop_engine"}
  {olt_dma meas_release_o out 1533 "measurement release from flops, into the measurement enable of olt_ctx_shared"}
  {olt_dma srst_busy_o out 1453 "soft-reset busy from flops, into the request stall of olt_regs"}
  {olt_lane_ctx_dyn kill_i in 1320 "lane kill formed from the soft reset in olt_ctx_shared"}
  {olt_lane_ctx_dyn s0_valid_i in 1400 "stage 0 valid formed from the frame valid and the kill in olt_lane_core"}
  {olt_lane_ctx_dyn s6_refused_i in 1150 "start refusal of stage 6, compared in olt_lane_core"}
  {olt_lane_ctx_dyn stage_slot_o out 1783 "stage slots from flops, into the start checks of olt_lane_core"}
  {olt_lane_ctx_dyn stage_slot_o[20] out 1893 "stage 6 slot from a flop, through the start refusal check of olt_lane_core"}
  {olt_lane_ctx_dyn stage_slot_o[21] out 1893 "stage 6 slot from a flop, through the start refusal check of olt_lane_core"}
  {olt_lane_ctx_dyn stage_slot_o[22] out 1893 "stage 6 slot from a flop, through the start refusal check of olt_lane_core"}
  {olt_lane_ctx_dyn stage_slot_o[23] out 1893 "stage 6 slot from a flop, through the start refusal check of olt_lane_core"}
  {olt_lane_ctx_acc s0_valid_i in 1400 "stage 0 valid formed from the frame valid and the kill in olt_lane_core"}
  {olt_lane_ctx_acc s6_refused_i in 1150 "start refusal of stage 6, compared in olt_lane_core"}
  {olt_lane_core arm_early_i in 540 "early ARM records of olt_ctx_shared, selected by stage slot here"}
  {olt_lane_core arm_int_len_i in 430 "early ARM lengths of olt_ctx_shared, selected by stage slot here"}
  {olt_lane_core frame_valid_i in 870 "frame valid of olt_time, passed on to the read stage and the lane gate"}
  {olt_lane_core go_i in 1090 "GO of the read slot, selected by slot in olt_ctx_shared"}
  {olt_lane_core stop_i in 1130 "stop of the read slot, selected by slot in olt_ctx_shared"}
  {olt_lane_core kill_i in 1010 "lane kill formed from the soft reset in olt_ctx_shared"}
  {olt_lane_core meas_en_i in 1200 "measurement enable formed from the frame and slot in olt_ctx_shared"}
  {olt_lane_core slot_i in 870 "read slot of olt_time, passed on to the take of GO and stop"}
  {olt_lane_core stage_i in 820 "staged start of olt_ctx_shared, passed on to the stage take and the lane gate"}
  {olt_lane_core stage_slot_i in 430 "stage slots of olt_lane_ctx_dyn (stage 0 of olt_time), into the start checks and on to olt_ctx_shared"}
  {olt_lane_core stage_slot_i[24] in 320 "stage 6 slot of olt_lane_ctx_dyn, through the start refusal check to s6_refused_o"}
  {olt_lane_core stage_slot_i[25] in 320 "stage 6 slot of olt_lane_ctx_dyn, through the start refusal check to s6_refused_o"}
  {olt_lane_core stage_slot_i[26] in 320 "stage 6 slot of olt_lane_ctx_dyn, through the start refusal check to s6_refused_o"}
  {olt_lane_core stage_slot_i[27] in 320 "stage 6 slot of olt_lane_ctx_dyn, through the start refusal check to s6_refused_o"}
  {olt_lane_core update_slot_i in 1670 "loop update slot, routed from the channel number in olt_ctx_shared"}
  {olt_lane_core update_we_i in 1400 "loop update write, routed by lane in olt_ctx_shared"}
  {olt_lane_core code_req_o out 1380 "code request, arbitrated in olt_codemem"}
  {olt_lane_core commit_done_o out 1140 "commit of stage 5, into the flags of olt_ctx_shared"}
  {olt_lane_core count_we_o out 970 "start count write, into the shadow of olt_ctx_shared"}
  {olt_lane_core dump_valid_o out 1370 "dump valid, into the dump queue of olt_ctx_shared"}
  {olt_lane_core s0_valid_o out 830 "stage 0 valid, into the bank reads of olt_lane_ctx"}
  {olt_lane_core s6_refused_o out 1070 "start refusal of stage 6, into the bank writes of olt_lane_ctx"}
  {olt_lane_core stage_take_o out 770 "stage take, into the fetch of olt_ctx_shared"}
  {olt_lane_core start_done_o out 1560 "load of stage 6, into the flags and checks of olt_ctx_shared"}
  {olt_lane_core start_late_o out 1380 "late start of stage 6, into the flags of olt_ctx_shared"}
  {olt_lane_core start_short_o out 950 "short start of stage 6, into the flags and checks of olt_ctx_shared"}
  {olt_lane_core take_go_o out 620 "take of GO in the read stage, into the flags of olt_ctx_shared"}
  {olt_lane_core take_stop_o out 700 "take of a stop in the read stage, into the flags of olt_ctx_shared"}
  {olt_ctx_shared csr_req_i in 910 "address and data wired through olt_regs from the APB pins"}
  {olt_ctx_shared csr_req_i[53] in 1470 "request valid decoded in olt_regs"}
  {olt_ctx_shared commit_taken_i in 1080 "commit taken, formed from the dump in olt_loop_engine"}
  {olt_ctx_shared dump_ready_i in 880 "dump ready of olt_loop_engine, decoded from its phase"}
  {olt_ctx_shared frame_i in 660 "frame of olt_time, passed on as frame line stage 0 and measurement enable"}
  {olt_ctx_shared lane_commit_done_i in 1080 "commit of stage 5 in olt_lane_core"}
  {olt_ctx_shared lane_count_we_i in 1250 "start count write of olt_lane_core"}
  {olt_ctx_shared lane_dump_valid_i in 850 "dump valid of olt_lane_core"}
  {olt_ctx_shared lane_stage_take_i in 1450 "stage take of olt_lane_core"}
  {olt_ctx_shared lane_start_done_i in 670 "load of stage 6 in olt_lane_core"}
  {olt_ctx_shared lane_start_late_i in 840 "late start of stage 6 in olt_lane_core"}
  {olt_ctx_shared lane_start_short_i in 1270 "short start of stage 6 in olt_lane_core"}
  {olt_ctx_shared lane_take_go_i in 1600 "take of GO in the read stage of olt_lane_core"}
  {olt_ctx_shared lane_take_stop_i in 1520 "take of a stop in the read stage of olt_lane_core"}
  {olt_ctx_shared meas_rd_en_i in 1350 "measurement read enable decoded in olt_dma"}
  {olt_ctx_shared meas_release_i in 680 "measurement release of olt_dma, passed on to the measurement enable"}
  {olt_ctx_shared slot_i in 430 "read slot of olt_time, passed on to the slot choice of GO, stop and ARM"}
  {olt_ctx_shared srst_req_i in 610 "soft reset of olt_regs, passed on as the lane kill"}
  {olt_ctx_shared update_i in 430 "loop update of olt_loop_engine, routed on to the lanes"}
  {olt_ctx_shared update_valid_i in 770 "loop update valid of olt_loop_engine, routed on to the lanes"}
  {olt_ctx_shared dump_o out 1420 "dump queue head, into the accept of olt_loop_engine"}
  {olt_ctx_shared dump_valid_o out 1670 "dump valid, passed on to the loop clock gates in olt_loop_engine"}
  {olt_ctx_shared epoch_drop_o out 780 "epoch drop event, into the interrupt status of olt_regs"}
  {olt_ctx_shared kill_o out 1210 "lane kill, into the read stage of olt_lane_core and olt_lane_ctx"}
  {olt_ctx_shared lane_arm_early_o out 1673 "early ARM records from flops, selected by stage slot in olt_lane_core"}
  {olt_ctx_shared lane_arm_int_len_o out 1783 "early ARM lengths from flops, selected by stage slot in olt_lane_core"}
  {olt_ctx_shared lane_stage_o out 1393 "staged start from flops, into the stage take and the lane gate of olt_lane_core"}
  {olt_ctx_shared lane_go_o out 1130 "slot choice of GO, into the read stage of olt_lane_core"}
  {olt_ctx_shared lane_stop_o out 1090 "slot choice of stop, into the read stage of olt_lane_core"}
  {olt_ctx_shared lane_update_slot_o out 560 "loop update slot, into the pending buffer of olt_lane_core"}
  {olt_ctx_shared lane_update_we_o out 820 "loop update routing, into the pending buffer and gate of olt_lane_core"}
  {olt_ctx_shared meas_en_o out 1030 "measurement enable, into the read stage and gate of olt_lane_core"}
  {olt_ctx_shared meas_rd_data_o out 910 "measurement entry read mux, into the staging of olt_dma"}
  {olt_ctx_shared srst_busy_o out 1490 "soft-reset busy, into the request stall of olt_regs"}
  {olt_loop_engine carr_apply_i in 1170 "carrier apply of olt_loop_filter"}
  {olt_loop_engine code_apply_i in 1170 "code apply of olt_loop_filter"}
  {olt_loop_engine csr_req_i in 1160 "address and data wired through olt_regs from the APB pins"}
  {olt_loop_engine csr_req_i[53] in 1620 "request valid decoded in olt_regs"}
  {olt_loop_engine disc_cordic_req_i in 940 "CORDIC request of olt_loop_disc, merged on to olt_cordic"}
  {olt_loop_engine lock_cordic_req_i in 1060 "CORDIC request of olt_lock_cn0, merged on to olt_cordic"}
  {olt_loop_engine dump_i in 810 "dump queue head of olt_ctx_shared, into the accept and commit taken"}
  {olt_loop_engine dump_valid_i in 550 "dump valid of olt_ctx_shared, into the accept and the pipeline gate"}
  {olt_loop_engine rec_ready_i in 550 "record ready decoded in olt_dma"}
  {olt_loop_engine cn0_window_o out 890 "C/N0 window read from the configuration, into olt_lock_cn0"}
  {olt_loop_engine commit_taken_o out 1140 "commit taken, into the flags of olt_ctx_shared"}
  {olt_loop_engine cordic_req_o out 870 "merged CORDIC request, into the first stage of olt_cordic"}
  {olt_loop_engine dump_ready_o out 1350 "dump ready, into the dump queue of olt_ctx_shared"}
  {olt_loop_engine gate_en_o out 690 "loop clock enable formed from dump_valid_i, into the gates of the loop units"}
  {olt_loop_engine integ_o out 850 "integrator state with its reseed, into olt_loop_filter"}
  {olt_loop_engine update_o out 1783 "loop update from flops, routed on to the lanes in olt_ctx_shared"}
  {olt_loop_engine update_valid_o out 1443 "loop update valid from flops, routed on to the lanes in olt_ctx_shared"}
  {olt_cordic gate_en_i in 1530 "loop clock enable of olt_loop_engine, into the clock gate at its tree root"}
  {olt_cordic req_i in 1350 "CORDIC request, merged in olt_loop_engine from olt_loop_disc and olt_lock_cn0"}
  {olt_loop_disc gate_en_i in 1530 "loop clock enable of olt_loop_engine, into the clock gate at its tree root"}
  {olt_loop_disc cordic_req_o out 1280 "CORDIC request, merged in olt_loop_engine"}
  {olt_lock_cn0 gate_en_i in 1530 "loop clock enable of olt_loop_engine, into the clock gate at its tree root"}
  {olt_lock_cn0 cn0_window_i in 1330 "C/N0 window read from the configuration in olt_loop_engine"}
  {olt_lock_cn0 cordic_req_o out 1160 "CORDIC request, merged in olt_loop_engine"}
  {olt_loop_filter gate_en_i in 1530 "loop clock enable of olt_loop_engine, into the clock gate at its tree root"}
  {olt_loop_filter integ_i in 1370 "integrator state with its reseed from olt_loop_engine"}
  {olt_loop_filter carr_apply_o out 1060 "carrier apply, into the update of olt_loop_engine"}
  {olt_loop_filter code_apply_o out 1060 "code apply, into the update of olt_loop_engine"}
  {olt_acq_control csr_req_i in 980 "address and data wired through olt_regs from the APB pins"}
  {olt_acq_control csr_req_i[53] in 1590 "request valid decoded in olt_regs"}
  {olt_acq_control array_idle_i in 923 "array idle of olt_acq_feed, passed on to the peak wake"}
  {olt_acq_control replay_idle_i in 930 "replay idle of olt_acq_feed, passed on to the peak wake"}
  {olt_acq_control code_rsp_i in 1220 "code word answer muxed in olt_codemem"}
  {olt_acq_control handoff_busy_i in 1230 "hand-off busy of olt_peak"}
  {olt_acq_control ho_done_i in 990 "hand-off done of olt_peak, passed on as the failure event"}
  {olt_acq_control ho_ok_i in 1010 "hand-off result of olt_peak, passed on as the failure event"}
  {olt_acq_control array_run_o out 1010 "array run from the sequencer decode, into the gate logic of olt_acq_feed"}
  {olt_acq_control busy_o out 1110 "search busy, into the capture control of olt_acqbuf"}
  {olt_acq_control cap_len_o out 1200 "capture length, into the capture control of olt_acqbuf"}
  {olt_acq_control done_o out 1000 "search done event, into the interrupt status of olt_regs"}
  {olt_acq_control handoff_fail_o out 780 "hand-off failure event, into the interrupt status of olt_regs"}
  {olt_acq_control peak_wake_o out 963 "peak wake from the idle flags, into the gate of olt_peak"}
  {olt_acq_control rd_en_o out 910 "snapshot read request, into the bank address mux of olt_acqbuf"}
  {olt_acq_control refused_o out 940 "refused search, into the capture cancel of olt_acqbuf"}
  {olt_acq_control srst_busy_o out 1453 "soft-reset busy from flops, into the request stall of olt_regs"}
  {olt_acqbuf cap_cancel_i in 1290 "capture cancel decoded in olt_acq_control"}
  {olt_acqbuf cap_len_i in 1030 "capture length of olt_acq_control"}
  {olt_acqbuf rd_en_i in 1310 "snapshot read request of olt_acq_control"}
  {olt_acqbuf search_i in 1110 "search busy of olt_acq_control"}
  {olt_acq_feed array_run_i in 1210 "array run from the sequencer decode of olt_acq_control"}
  {olt_acq_feed array_idle_o out 1290 "array idle, into the peak wake of olt_acq_control"}
  {olt_acq_feed replay_idle_o out 1290 "replay idle, into the peak wake of olt_acq_control"}
  {olt_acq_feed run_o out 650 "array clock enable formed from array_run_i, into the gates of olt_acq_chain"}
  {olt_acq_chain run_i in 1563 "array clock enable of olt_acq_control passed through olt_acq_feed"}
  {olt_peak wake_i in 1250 "peak wake from the idle flags in olt_acq_control"}
  {olt_peak ho_busy_o out 990 "hand-off busy, into the sequencer of olt_acq_control"}
  {olt_peak ho_done_o out 1223 "hand-off done from flops, into the failure event of olt_acq_control"}
  {olt_peak ho_ok_o out 1203 "hand-off result from flops, into the failure event of olt_acq_control"}
}

# Apply the entries of this unit, and stop on a port that the unit does not have
if {[info exists ::env(DESIGN_NAME)]} {
  foreach entry $port_delays {
    lassign $entry unit port direction delay reason
    if {$unit ne $::env(DESIGN_NAME)} {
      continue
    }
    set pins [get_ports -quiet $port]
    if {[llength $pins] == 0} {
      error "constraint.sdc: $unit has no port $port ($reason)"
    }
    if {$direction eq "in"} {
      set_input_delay -clock clk_io -max $delay $pins
    } else {
      set_output_delay -clock clk_io -max $delay $pins
    }
  }
}

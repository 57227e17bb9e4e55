set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set data_inputs [all_inputs -no_clocks]

# skew, jitter and wire delay until layout measures them: 50 ps of skew and
# jitter plus 200 ps for the wires that synthesis does not see
set_clock_uncertainty -setup 250 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# the whole design: neighbours use 40% of the cycle on each side of the boundary
set_input_delay -max 1000 -clock clk $data_inputs
set_output_delay -max 1000 -clock clk [all_outputs]

# a unit alone: the timing budget of the architecture, where a unit's outputs
# settle by 625 ps and its inputs arrive then, and the ports that come from
# the backend or the bus masters keep the whole design's figures
if {$::env(DESIGN_NAME) != "hf_ifu"} {
  set late_inputs [get_ports -quiet {be_* s_* m_axi_* m_uop_ready priv satp context_switch reset_pc}]
  set_input_delay -max 625 -clock clk $data_inputs
  if {[llength $late_inputs] > 0} {
    set_input_delay -max 1000 -clock clk $late_inputs
  }

  # the drop broadcast carries the backend redirect into fetch, predecode and
  # decode, where it arrives with the backend port, and reaches the instruction
  # buffer, the delivery stage, the write queue and the micro-op queue straight
  # from the ports of hf_uopc
  if {[lsearch -exact {hf_fetch hf_pdec hf_uopc hf_uopc_ibuf hf_uopc_deliver hf_uopc_write_queue hf_uopc_queue hf_lbuf hf_lbuf_capture} $::env(DESIGN_NAME)] >= 0} {
    set_input_delay -max 1000 -clock clk [get_ports {rd_valid rd_all rd_keep rd_flush_self}]
  }
  # Timing exception: cmp_tag of hf_icache is driven by the answer register of
  # hf_itlb with no logic between, because the IF2 tag compare cannot wait for a
  # register (architecture, Timing budget). It arrives as that register does, 108.7 ps
  # at WC with its load in make synth-hf_itlb, and the compare outputs keep 625 ps.
  # rd_protect is a register of hf_fetch with no logic between, and holds a refill
  # completion, with rd_ready and fl_valid, in the cycle it is high
  if {$::env(DESIGN_NAME) == "hf_icache"} {
    set_input_delay -max 110 -clock clk [get_ports {cmp_tag[*] rd_protect}]
  }
  # Timing exception: uc_wait of hf_fetch is two gates after registers of
  # hf_uopc_deliver and selects the micro-op cache read port and IF0's issue in the
  # same cycle (architecture, Timing budget).
  if {$::env(DESIGN_NAME) == "hf_fetch"} {
    set_input_delay -max 150 -clock clk [get_ports {uc_wait}]
  }
  # Timing exception: uc_supply and fq_final of hf_fetch leave registers of hf_lbuf and
  # hf_ftq with no logic between and hold fq_ready in the same cycle during a supply of
  # E (architecture, Timing budget). They take the figure of cmp_tag.
  if {$::env(DESIGN_NAME) == "hf_fetch"} {
    set_input_delay -max 110 -clock clk [get_ports {uc_supply fq_final}]
  }
  set port_outputs [get_ports -quiet {m_* s_apb_* s_fence_ready}]
  set_output_delay -max 1625 -clock clk [all_outputs]
  if {[llength $port_outputs] > 0} {
    set_output_delay -max 1000 -clock clk $port_outputs
  }
}

# earliest change is a bare neighbour flop at the fast corner, and the
# receiving flop needs up to 10 ps of hold after the edge
set_input_delay -min 30 -clock clk $data_inputs
set_output_delay -min -10 -clock clk [all_outputs]

# boundary drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

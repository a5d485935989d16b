# ak_pdc timing constraints

set clock_period 2222
set clock_port ak_clk

create_clock -name ak_clk -period $clock_period [get_ports $clock_port]
set data_inputs [all_inputs -no_clocks]

# Block ports
# The specification gives no board timing, so a block port gives the logic
# outside 20% of the period at most and 5% at least (hold). The block's reset
# input is asynchronous and only reaches the synchronizer, which takes care of
# its release, so it is not timed.
if {$::env(DESIGN_NAME) eq "ak_pdc"} {
  set io_max [expr {$clock_period * 0.20}]
  set io_min [expr {$clock_period * 0.05}]
  set_input_delay -max $io_max -clock ak_clk $data_inputs
  set_input_delay -min $io_min -clock ak_clk $data_inputs
  set_output_delay -max $io_max -clock ak_clk [all_outputs]
  set_output_delay -min $io_min -clock ak_clk [all_outputs]
  set_false_path -from [get_ports ak_rst_n]
} else {
  # Time unit ports against the unit's own tree
  # Inside ak_pdc the register on the far side of a unit port hangs off a tree
  # like the unit's own. The port delays are taken from ak_clk, which is ideal
  # until clock-tree synthesis. After it, syn/cts_latency.tcl issues them again
  # with -reference_pin on the register clock pin nearest the tree's mean
  # insertion delay, so that each corner uses its own latency.

  # Split every path between two units in half
  # Each side gets half the period less half the skew between the two trees,
  # and the skew is added to the port delays because port and register share
  # ak_clk. The minimum delays leave only the skew, because each side must hold
  # its own half of the path.
  set tree_skew 100
  proc ak_port_budget {ports max min} {
    foreach port $ports {
      if {[get_property $port direction] eq "input"} {
        set_input_delay -max $max -clock ak_clk $port
        set_input_delay -min $min -clock ak_clk $port
      } else {
        set_output_delay -max $max -clock ak_clk $port
        set_output_delay -min $min -clock ak_clk $port
      }
    }
  }
  set skew [expr {$tree_skew / 2.0}]
  ak_port_budget [concat $data_inputs [all_outputs]] [expr {$clock_period * 0.50 + $skew}] [expr {-$skew}]

  # Share the paths through a unit by thirds or quarters
  # These ports lie on a path that passes straight through one unit (thirds)
  # or two (quarters) in the same cycle, so the half-period rule would leave
  # the middle unit nothing. Each group below gives the time outside the unit,
  # and the shares along every assembled path add up to one period at most.
  set through {
    ak_sto {{ak_fl_req ak_wrq_req ak_l1_req ak_zrd_req} 1/3 {ak_fl_gnt ak_wrq_gnt ak_l1_gnt ak_zrd_gnt} 1/3}
    ak_wr {{ak_fl_req ak_wrq_req ak_fl_gnt ak_wrq_gnt ak_l1_expiry_frozen} 2/3 ak_l1_free_* 1/3
           {ak_tbl_sel ak_tbl_ack ak_tbl_rdata ak_tbl_corr ak_tbl_unc} 1/3 ak_desc_valid 3/4}
    ak_l1 {{ak_l1_req ak_l1_gnt} 2/3 ak_l1_free_* 2/3 {ak_resync_hold ak_l1_expiry_frozen} 1/3}
    ak_zrd {{ak_zrd_req ak_zrd_gnt} 2/3 {ak_desc_valid ak_resync_close} 1/4 ak_zrd_idle 2/4}
    ak_link {ak_resync_hold 1/4 ak_link_idle 2/4 {ak_cn ak_log} 1/3}
    ak_csr {{ak_front_idle ak_zrd_idle ak_l1_idle ak_wr_idle ak_rebuild_done} 2/4
            {ak_resync_hold_next ak_resync_rebuild_next ak_resync_close_next ak_resync_finish_next} 1/4
            {ak_log ak_tbl_sel ak_tbl_ack ak_tbl_rdata ak_tbl_corr ak_tbl_unc} 2/3}
    ak_mon {{ak_tbl_sel ak_tbl_ack ak_tbl_rdata ak_tbl_corr ak_tbl_unc} 1/3}
    ak_xlt {{ak_tbl_sel ak_tbl_ack ak_tbl_rdata ak_tbl_corr ak_tbl_unc} 1/3}
  }
  if {[dict exists $through $::env(DESIGN_NAME)]} {
    foreach {patterns share} [dict get $through $::env(DESIGN_NAME)] {
      set ports [get_ports -quiet $patterns]
      if {[llength $ports] == 0} {
        error "no port of $::env(DESIGN_NAME) matches $patterns"
      }
      lassign [split $share /] parts whole
      ak_port_budget $ports [expr {$clock_period * double($parts) / $whole + $skew}] [expr {-$skew}]
    }
  }

  # Keep the block's ports that a unit drives or reads at the block's budget
  set block_inputs [get_ports -quiet {ak_*_i ak_link_data ak_link_valid ak_zone_tready ak_l1a_* ak_ro_tready}]
  set block_outputs [get_ports -quiet {ak_*_o ak_zone_tvalid ak_zone_tdata ak_zone_tlast ak_ro_tvalid ak_ro_tdata ak_ro_tlast}]
  ak_port_budget [concat $block_inputs $block_outputs] [expr {$clock_period * 0.20 + $skew}] \
    [expr {$clock_period * 0.05 - $skew}]

  # Give the reset tree the period less a register's delay
  # Every unit's ak_rst_n comes straight from its own copy of the synchronizer's
  # last stage, which is placed at the unit's edge.
  ak_port_budget [get_ports ak_rst_n] [expr {$clock_period * 0.10 + $skew}] [expr {-$skew}]
}

# 311.04 MHz on every clock, in ps
set clk_period 3215

# the full block has two line clocks and tx_clk, and a unit has rx_clk and tx_clk or a single clk
set clocks {}
foreach name {rx_w_clk rx_e_clk rx_clk tx_clk clk} {
  if {[llength [get_ports -quiet $name]] > 0} {
    create_clock -name $name -period $clk_period [get_ports $name]
    lappend clocks $name
  }
}

# The recovered line clocks and the transmit clock are plesiochronous. Paths between the groups stay
# timed (-allow_paths), so that every crossing is covered by one of the exceptions below and a crossing
# that none of them covers shows up in the reports.
if {[llength $clocks] > 1} {
  set groups {}
  foreach name $clocks {
    lappend groups -group $name
  }
  set_clock_groups -asynchronous -allow_paths {*}$groups
}

# A port belongs to the clock its name starts with, and every other port to the last clock found, tx_clk
# or clk. In a receive unit with clk and tx_clk, the report and DCC ports also belong to tx_clk.
proc port_clock {port clocks} {
  set name [get_full_name $port]
  foreach prefix {rx_w rx_e rx tx} {
    if {[string match "${prefix}_*" $name] && [lsearch $clocks ${prefix}_clk] >= 0} {
      return ${prefix}_clk
    }
  }
  if {[lsearch $clocks tx_clk] >= 0 && ([string match "rpt_*" $name] || [string match "dcc*" $name])} {
    return tx_clk
  }
  return [lindex $clocks end]
}

# port budgets
set in_max [expr {0.40 * $clk_period}]
set in_min 40
set out_max [expr {0.40 * $clk_period}]
set out_min 0

# A unit laid out alone faces flops of the block on the same clock tree, so its port delays are taken from
# the clock pin of one of its own flops (the first by name) and follow the tree's insertion delay at each
# corner. Taken from the clock port, every input path would need hold buffers for the whole insertion delay
# (about 300 ps at BC and 500 ps at WC), and outputs would lose that much setup time. With ideal clocks,
# before clock tree synthesis and in make synth, the two are the same.
proc port_reference {clock} {
  if {[current_design] eq "cpd_top"} {
    return {}
  }
  set names {}
  foreach pin [all_registers -edge_triggered -clock $clock -clock_pins] {
    lappend names [get_full_name $pin]
  }
  if {[llength $names] == 0} {
    return {}
  }
  return [list -reference_pin [get_pins [lindex [lsort $names] 0]]]
}

set references [dict create]
foreach name $clocks {
  dict set references $name [port_reference $name]
}

foreach port [all_inputs -no_clocks] {
  set clock [port_clock $port $clocks]
  set reference [dict get $references $clock]
  set_input_delay -max $in_max -clock $clock {*}$reference $port
  set_input_delay -min $in_min -clock $clock {*}$reference $port
}
foreach port [all_outputs] {
  set clock [port_clock $port $clocks]
  set reference [dict get $references $clock]
  set_output_delay -max $out_max -clock $clock {*}$reference $port
  set_output_delay -min $out_min -clock $clock {*}$reference $port
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Gray pointer crossings (cpd_gray_sync as u_wptr_sync and u_rptr_sync). A pointer bit that arrives later
# than the next change of another bit can make the synchronized pointer skip a code, so each path from the
# source gray register to the first destination flop is bounded to one period. Hold has no meaning between
# the two clocks.
set gray_from [get_cells -quiet {*u_wptr_sync.src_gray* *u_rptr_sync.src_gray*}]
set gray_to [get_cells -quiet {*u_wptr_sync.meta* *u_rptr_sync.meta*}]
if {[llength $gray_from] > 0 && [llength $gray_to] > 0} {
  set_max_delay $clk_period -ignore_clock_latency -from $gray_from -to $gray_to
  set_false_path -hold -from $gray_from -to $gray_to
}

# Stores read across a gray pointer (the elastic store of cpd_hopp in flops, cpd_async_fifo). A word is
# read only after the pointer that covers it has crossed two flops, so it has been still for at least two
# read clocks. The path from the array to the read side is bounded to one period.
set store_from [get_cells -quiet {*u_store.g_flops.mem* *_fifo.mem*}]
if {[llength $store_from] > 0} {
  set_max_delay $clk_period -ignore_clock_latency -from $store_from
  set_false_path -hold -from $store_from
}

# Configuration snapshot (cpd_cfg_cdc). The snapshot is still from the commit until its toggle has crossed
# two receive flops, so the capture into the receive domain is bounded to one period.
set snap_to [get_cells -quiet {*u_cfg_cdc.stage_cfg* *u_cfg_cdc.cfg_o*}]
if {[llength $snap_to] > 0 && [lsearch $clocks tx_clk] >= 0} {
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks tx_clk] -to $snap_to
  set_false_path -hold -from [get_clocks tx_clk] -to $snap_to
}

# Laid out alone, cpd_cfg_cdc has no tx_clk port, and its snapshot input is taken as an rx_clk input. The
# same one-period bound and no hold check are then applied from the snapshot port itself.
set snap_ports [get_ports -quiet snap_i*]
if {[llength $snap_ports] > 0 && [lsearch $clocks tx_clk] < 0} {
  set_max_delay $clk_period -from $snap_ports
  set_false_path -hold -from $snap_ports
}

# Laid out alone, cpd_host takes the receive reports on rpt_i straight from the array of the report FIFO
# in cpd_rx_soh, through the read pointer's multiplexer. That array is covered by the store bound above in the
# full block, so the same one-period bound and no hold check are applied from these ports. The read
# pointer's own path through the multiplexer is timed with the full block.
set rpt_ports [get_ports -quiet rpt_i*]
if {[llength $rpt_ports] > 0} {
  set_max_delay $clk_period -from $rpt_ports
  set_false_path -hold -from $rpt_ports
}

# Level synchronizers (cpd_sync_bits) carry quasi-static levels and toggles, each bit on its own, so their
# first flops take no timing relation to the source clock.
set level_to [get_cells -quiet {*u_slot_sync.meta* *u_marker_sync.meta* *u_drop_sync.meta* *u_toggle_sync.meta*
  *u_line_sts_sync.meta*}]
if {[llength $level_to] > 0} {
  set_false_path -to $level_to
}

# Reset synchronizers (cpd_rst_sync). A reset port, or the reset of another domain, clears both flops at
# any instant, and the release reaches the domain only through their data pins, so only the paths to these
# clear pins are false. The synchronizer output stays timed for recovery and removal at every clear pin it
# drives, as does the reset port of a unit laid out alone.
set clear_pins [get_pins -quiet {*rst*.stage*/RESETN *rst*.stage*/SETN}]
if {[llength $clear_pins] > 0} {
  set_false_path -to $clear_pins
}

# Reset level catch flops (cpd_rst_level). The other domain's reset sets the flop at any instant, and the
# flop feeds only the level's own synchronizer, so the path to its set pin is false.
set catch_pins [get_pins -quiet {*caught*/SETN *caught*/RESETN}]
if {[llength $catch_pins] > 0} {
  set_false_path -to $catch_pins
}

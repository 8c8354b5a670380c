# Fafnir-DMA timing constraints: aclk 500 MHz, s_clk[i] 200 MHz, wb_clk 100 MHz.
# Times in ps, the unit of the ASAP7 libraries.

set aclk_period  2000
set sclk_period  5000
set wbclk_period 10000
set io_pct       0.3

create_clock -name aclk   -period $aclk_period  [get_ports aclk]
create_clock -name wb_clk -period $wbclk_period [get_ports wb_clk]

set num_ch [llength [get_ports {s_clk[*]}]]
set sclks {}
for {set i 0} {$i < $num_ch} {incr i} {
  create_clock -name s_clk$i -period $sclk_period [get_ports "s_clk\[$i\]"]
  lappend sclks s_clk$i
}

# Every port is timed against its own domain's clock: 30 % of the period each side for
# setup; for hold, a DFFHQNx1 of the neighbouring block at the fast corner as the source
# (clock-to-Q 32 ps and up) and as the sink (hold time up to 40 ps for slews to 80 ps).
set in_min   30
set out_min -40
# A BUFx2 drives each input but the clocks; each output drives 4 fF (ASAP7 Liberty unit),
# a few gate inputs over some tens of um of wire.
set drive_cell BUFx2_ASAP7_75t_R
set out_load   4
proc fdm_io_delays {clk period dir ports} {
  set delay [expr {$period * $::io_pct}]
  if {$dir eq "in"} {
    set_input_delay -max $delay -clock $clk $ports
    set_input_delay -min $::in_min -clock $clk $ports
    set_driving_cell -lib_cell $::drive_cell -pin Y $ports
  } else {
    set_output_delay -max $delay -clock $clk $ports
    set_output_delay -min $::out_min -clock $clk $ports
    set_load $::out_load $ports
  }
}

# Bits [lsb, lsb+width) of a flattened bus port.
proc fdm_bits {name lsb width} {
  set ports {}
  for {set b $lsb} {$b < $lsb + $width} {incr b} {
    lappend ports [get_ports "$name\[$b\]"]
  }
  return $ports
}

# Core domain: the AXI master and the block reset.
fdm_io_delays aclk $aclk_period in  [get_ports {aresetn m_axi_rsp*}]
fdm_io_delays aclk $aclk_period out [get_ports {m_axi_req*}]

# Control domain: Wishbone, its reset and the interrupt.
fdm_io_delays wb_clk $wbclk_period in  [get_ports {wb_rstn wb_cyc wb_stb wb_we wb_adr* wb_dat_w* wb_sel*}]
fdm_io_delays wb_clk $wbclk_period out [get_ports {wb_dat_r* wb_ack wb_err wb_stall irq}]

# Stream domains: channel i's slice of each packed per-channel port.
set data_bits [expr {[llength [get_ports {s_axis_tdata[*]}]] / $num_ch}]
set keep_bits [expr {[llength [get_ports {s_axis_tkeep[*]}]] / $num_ch}]
set ts_bits   [expr {[llength [get_ports {s_ts[*]}]] / $num_ch}]
for {set i 0} {$i < $num_ch} {incr i} {
  set ins [concat \
    [fdm_bits s_rstn        $i 1] \
    [fdm_bits s_axis_tvalid $i 1] \
    [fdm_bits s_axis_tlast  $i 1] \
    [fdm_bits s_axis_tdata  [expr {$i * $data_bits}] $data_bits] \
    [fdm_bits s_axis_tkeep  [expr {$i * $keep_bits}] $keep_bits] \
    [fdm_bits s_ts          [expr {$i * $ts_bits}] $ts_bits]]
  fdm_io_delays s_clk$i $sclk_period in  $ins
  fdm_io_delays s_clk$i $sclk_period out [fdm_bits s_axis_tready $i 1]
}

# Clock domain crossings. The three kinds of domain are asynchronous to each other, and
# every path between two clocks is a crossing: gray pointers, hs_sync bundles, the status
# and token FIFO payload read in the other domain, resets into the level synchronizers.
# -allow_paths keeps those paths timed so the bound below applies; a plain asynchronous
# group would cut them and override any set_max_delay.
set group_args [list -group [get_clocks aclk] -group [get_clocks wb_clk]]
foreach c $sclks { lappend group_args -group [get_clocks $c] }
set_clock_groups -asynchronous -allow_paths -name fdm_domains {*}$group_args

# Each crossing is bounded as a datapath (OpenSTA's -ignore_clock_latency is the
# -datapath_only of other tools) to the shorter of the two periods: a gray pointer steps
# at most once per source cycle, so its bits must land within one source cycle to be
# sampled one code apart, and a payload read across must settle within the destination
# cycle that uses it.
set all_clks [concat aclk wb_clk $sclks]
set periods [dict create aclk $aclk_period wb_clk $wbclk_period]
foreach c $sclks { dict set periods $c $sclk_period }
foreach src $all_clks {
  foreach dst $all_clks {
    if {$src eq $dst} continue
    set bound [expr {min([dict get $periods $src], [dict get $periods $dst])}]
    set_max_delay -ignore_clock_latency -from [get_clocks $src] -to [get_clocks $dst] $bound
  }
}

# s_rstn[i] reaches the control domain's level synchronizer through the asynchronous
# clear of the stream side's reset-taken flop (fdm_rst_taken), whose clear-to-Q arc makes
# a port-to-wb_clk path. Such a path is bounded for the on-chip wire, so the port's own
# input delay is added to it. The loop covers every reset port, and finds no path where
# there is none.
set reset_clks [dict create aresetn aclk wb_rstn wb_clk]
for {set i 0} {$i < $num_ch} {incr i} { dict set reset_clks "s_rstn\[$i\]" s_clk$i }
dict for {port src} $reset_clks {
  foreach dst $all_clks {
    if {$src eq $dst} continue
    set src_period [dict get $periods $src]
    set bound [expr {$src_period * $io_pct + min($src_period, [dict get $periods $dst])}]
    set_max_delay -ignore_clock_latency -from [get_ports $port] -to [get_clocks $dst] $bound
  }
}

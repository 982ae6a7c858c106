# Slice port edges: the router on the left, memory and monitor on the right

# The left edge faces the response queue's register files, whose pins point
# left, so the RDAT, RSP and SNP ports sit beside the queue and the offers.
# The write-back buffer faces right, next to the AXI ports.
set router_ports {
  req_valid_i req_i req_ready_o req_allowance_o
  wdat_valid_i wdat_i wdat_ready_o srsp_valid_i srsp_i srsp_ready_o
  rdat_pending_o rdat_grant_i rdat_valid_o rdat_o
  rsp_pending_o rsp_grant_i rsp_valid_o rsp_o
  snp_pending_o snp_grant_i snp_valid_o snp_o snp_taken_i rsp_taken_i rdat_taken_i
}
set memory_ports {
  m_axi_awvalid_o m_axi_awready_i m_axi_aw_o m_axi_wvalid_o m_axi_wready_i m_axi_w_o
  m_axi_bvalid_i m_axi_bready_o m_axi_b_i m_axi_arvalid_o m_axi_arready_i m_axi_ar_o
  m_axi_rvalid_i m_axi_rready_o m_axi_r_i
  cfg_i inject_i maint_valid_i maint_i maint_ready_o maint_done_o
  victim_event_o error_event_o init_done_o
}
set free_ports {clk_i rst_ni}

# Ports between the two data bands, where no macro covers M4
set band_bottom 176
set band_top 504

# Bits are grouped by their port name without the index. A port that is in
# no list stops the run, so a new port cannot land on either edge unseen.
set sides [dict create left {} right {}]
foreach bterm [[ord::get_db_block] getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  set name [$bterm getName]
  set base [regsub {\[[0-9]+\]$} [string map {\\ {}} $name] ""]
  if {$base in $router_ports} {
    dict lappend sides left $name
  } elseif {$base in $memory_ports} {
    dict lappend sides right $name
  } elseif {$base ni $free_ports} {
    error "pins.tcl: port $name has no edge"
  }
}

foreach side {left right} {
  set names [dict get $sides $side]
  if {[llength $names] == 0} {
    error "pins.tcl: no port found for the $side edge"
  }
  set_io_pin_constraint -region $side:$band_bottom-$band_top -pin_names $names
  puts "pins.tcl: [llength $names] pins on the $side edge"
}

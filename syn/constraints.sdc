# Gakyid-TM timing constraints
set clk_period 2500
set clk_uncertainty 50
set hold_uncertainty 50

# Define the core clock
# Hold keeps the full 50 ps. Propagated arrivals after clock tree synthesis count the skew that the
# tree builds, but not variation between two branches inside one die, which the WC and BC corners
# do not model and for which neither the PDK nor the flow's platform gives a derate. The 50 ps is
# this project's own assumption. Branches that split at the root insert up to about 400 ps at BC
# (the macro clocks of gk_qmgr), and if one such branch runs 6% fast and another 6% slow they part
# by 2 x 6% x 400 = 48 ps, which is rounded up to 50 ps. The 6% is assumed, not taken from the PDK.
create_clock -name core_clock -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup $clk_uncertainty [get_clocks core_clock]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]

# Pick the port reference
# At the top level the neighbouring unit is clocked by the same tree, so port delays count from
# the clock at one of this unit's own flip-flops. Its arrival follows the tree at each corner,
# which a fixed latency on a virtual clock cannot do. The skew between the reference and the
# other sinks, and between the neighbour's sinks and its own reference, is covered by the clock
# uncertainty of each check.
# The first name in sorted order is taken so that a rerun of synthesis picks the same flip-flop.
set clock_pins {}
foreach pin [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ DFF*"] \
  -filter "name == CLK"] {
  lappend clock_pins [get_full_name $pin]
}
if { [llength $clock_pins] == 0 } {
  error "constraints: no flip-flop to count the port delays from"
}
set reference [get_pins [lindex [lsort $clock_pins] 0]]

# Set port drive and load
# Every unit port faces another unit's logic at the top level, so ports are modelled as a
# small buffer driving a few gate inputs rather than as ideal.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2 [all_outputs]

# Set port budgets
# Every net between units has an arrival budget, counted from the launching edge. The receiving
# unit takes the arrival as its input delay and the driving unit the rest of the cycle less the
# setup uncertainty as its output delay, so the two parts of a path between units fit one cycle.
# Most outputs leave a flip-flop with a few gates after it (registered). An output with deeper
# logic after its flip-flops is late, a ready formed from another unit's valid is a handshake, and
# an output that follows a handshake or a chip input is chained. The chip ports keep 750 ps for the
# logic outside.
# wr_slot is early because gk_egress forms packet buffer reads from it within half a cycle, and
# adm_req_ready is late rather than a handshake because gk_ingress takes it through its room
# checks into the tready decision.
set cycle [expr {$clk_period - $clk_uncertainty}]
array set arrival {early 400 registered 800 late 1100 handshake 1500 chained 1700 chip 750}

# The packet buffer rows of gk_bufmgr are captured on the falling edge, so their nets share half a
# cycle less the uncertainty: 850 ps for the sending unit and 350 ps in gk_bufmgr.
set half_arrival 850
set half_output [expr {$clk_period / 2 - $clk_uncertainty - $half_arrival}]

# Hold budgets add up to the hold uncertainty in the same way. Every output must hold until 50 ps
# after the edge, so every input is taken to change no earlier than 50 ps after it. Most inputs go
# straight to a flip-flop, while most outputs pass a flip-flop and a port buffer first.
set input_min 50
set output_min [expr {$hold_uncertainty - $input_min}]

# Classes of unit ports, by port name without the bit index, registered unless listed
set port_class {
  gk_admit {
    adm_req_ready_o late commit_busy_o handshake cap_req_ready_o handshake
  }
  gk_ingress {
    s_axis_tdata_i chip s_axis_tkeep_i chip s_axis_tlast_i chip s_axis_tuser_i chip
    s_axis_tvalid_i chip s_axis_tready_o chip adm_req_ready_i late wr_slot_i early
    alloc_pop_o handshake splice_ready_i handshake
    buf_wr_valid_o half buf_wr_row_o half buf_wr_data_o half
  }
  gk_bufmgr {
    wr_slot_o early alloc_pop_i handshake link_rd_valid_i late link_rd_cell_i late
    ing_splice_ready_o handshake ro_splice_ready_o handshake eg_splice_ready_o handshake
    buf_wr_valid_i half buf_wr_row_i half buf_wr_data_i half buf_rd_valid_i half buf_rd_row_i half
  }
  gk_reorder {
    splice_ready_i handshake timer_due_pop_o handshake
  }
  gk_rtimer {
    due_pop_i handshake
  }
  gk_qmgr {
    deq_rsp_o late
  }
  gk_sched {
    deq_rsp_i late tier_i handshake cap_ok_i handshake
  }
  gk_shaper {
    tier_o handshake cap_ok_o handshake
  }
  gk_egress {
    m_axis_tdata_o chip m_axis_tkeep_o chip m_axis_tlast_o chip m_axis_tuser_o chip
    m_axis_tvalid_o chip m_axis_tready_i chip credit_valid_i chip credit_units_i chip
    credit_overflow_o chained wr_slot_i early splice_ready_i handshake link_rd_valid_o late
    link_rd_cell_o late buf_rd_valid_o half buf_rd_row_o half
  }
  gk_csr {
    psel_i chip penable_i chip pwrite_i chip paddr_i chip pwdata_i chip pstrb_i chip pprot_i chip
    prdata_o chip pready_o chip pslverr_o chip irq_o chip
    commit_busy_i handshake cap_req_ready_i handshake credit_overflow_i chained
  }
}

# Sort the ports into classes
# The reset is a chip input, released synchronously to core_clock and timed like any input. On
# gk_tm every port is a chip port.
set block [ord::get_db_block]
set design [$block getName]
set classes {}
if { [dict exists $port_class $design] } {
  set classes [dict get $port_class $design]
}
set port_groups [dict create]
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if { $name == "clk_i" } {
    continue
  }
  regsub {\[[0-9]+\]$} $name {} base
  set class registered
  if { $design == "gk_tm" || $base == "rst_ni" } {
    set class chip
  } elseif { [dict exists $classes $base] } {
    set class [dict get $classes $base]
  }

  # Find inputs that drive nothing
  set net [$bterm getNet]
  set kind [string tolower [$bterm getIoType]]
  if { $kind == "input" && ($net == "NULL" || [llength [$net getITerms]] == 0) } {
    set kind idle
  }
  dict lappend port_groups [list $kind $class] $name
}

# Set port delays
# Inputs that drive nothing start no path. Their delays have no reference pin, because OpenSTA
# crashes in its next arrival search after unset_input_delay removes a delay that has one, and
# the synthesis timing run removes the delays of these inputs.
dict for {group names} $port_groups {
  lassign $group kind class
  set ports [get_ports $names]
  set late_in [expr {$class == "half" ? $half_arrival : $arrival($class)}]
  set late_out [expr {$class == "chip" ? $arrival(chip) : $cycle - $late_in}]
  if { $kind == "input" } {
    set_input_delay -max $late_in -clock core_clock -reference_pin $reference $ports
    set_input_delay -min $input_min -clock core_clock -reference_pin $reference $ports
  } elseif { $kind == "idle" } {
    set_input_delay -max $late_in -clock core_clock $ports
    set_input_delay -min $input_min -clock core_clock $ports
  } elseif { $class == "half" } {
    set_output_delay -max $half_output -clock core_clock -clock_fall -reference_pin $reference \
      $ports
    set_output_delay -min $output_min -clock core_clock -reference_pin $reference -add_delay $ports
  } else {
    set_output_delay -max $late_out -clock core_clock -reference_pin $reference $ports
    set_output_delay -min $output_min -clock core_clock -reference_pin $reference $ports
  }
}

# One clock for the engine and both AXI ports, 600 MHz (ASAP7 times in ps)
set clock_period 1667
set clock_uncertainty 50

# Hold is checked on one clock edge, so jitter takes no part in it, and after
# clock-tree synthesis the skew inside a block is timed, not estimated. We keep
# 20 ps of hold uncertainty and count the skew between two units' trees once,
# in the minimum input delay of the receiving unit: a driver clocked unit_skew
# early takes that much off its 20 ps of clock to output. With the full 50 ps on
# every hold check, the hold repair of itb_rot and itb_walk_cmds ran into the
# flow's limit on inserted buffers at their RAM macro pins (50 ps of library
# hold time).
set hold_uncertainty 20
set unit_skew 30

# Budgets between units. A path from a flop in one unit to a flop in another
# is split at the ports: the driving unit may spend 450 ps after its clock edge
# (clock to output and its output logic), the wire between the units 50 ps, and
# the receiving unit the rest of the period less the uncertainty. The two
# halves sum to exactly one period less the uncertainty, so each unit closing
# on its own closes the path between them. The engine's own ports use the same
# split with the SoC.
set driver_budget 450
set wire_budget 50
set input_max [expr {$driver_budget + $wire_budget}]
set output_max [expr {$clock_period - $clock_uncertainty - $driver_budget}]

# Port delays count from the clock at one of the block's own flops. The
# engine's tree is balanced so that every unit's flops see about the same
# insertion at each corner, so a neighbouring unit launches and captures when
# this flop is clocked. Before clock-tree synthesis the clock is ideal and this
# is the clock edge itself. After it, every corner takes its own insertion at
# that pin, which an SDC clock latency cannot do: one latency for both corners
# asked the hold repair to delay outputs by the gap between the slow and the
# fast tree.
set reference_pin {}
set register_clock_pins [all_registers -edge_triggered -clock_pins]
foreach pin $register_clock_pins {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_pin $pin
    break
  }
}
# A block of RAM macros alone (itb_scale_vbuf) counts from a macro's clock
if {$reference_pin eq {} && [llength $register_clock_pins] > 0} {
  set reference_pin [lindex $register_clock_pins 0]
}
proc port_delay {kind delay ports} {
  global reference_pin
  if {$reference_pin eq {}} {
    set_$kind -clock i_clk {*}$delay $ports
  } else {
    set_$kind -clock i_clk -reference_pin $reference_pin {*}$delay $ports
  }
}
set input_min [expr {20 - $unit_skew}]
set output_min 20

create_clock -name i_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup $clock_uncertainty [get_clocks i_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
port_delay input_delay [list -max $input_max] $data_inputs

# Inputs that the driving unit takes straight from a flop arrive after clock
# to output and the wire only, which leaves the receiver room for logic that
# goes on to an output of its own. Each entry names the driving flop.
set flop_output_budget 120
set registered_input_max [expr {$flop_output_budget + $wire_budget}]
set registered_inputs {
  itb_sched {
    i_backlog
    i_eligible
    i_fence_wait
    i_qstat
    i_charge_valid
    i_charge
    i_qcfg
  }
  itb_walk {
    i_grant_queue
    i_aborted
  }
  itb_rdma {
    i_qos_value
    i_id0_wait
  }
  itb_unpack_csc_lane {
    i_m
    i_luma
    i_chroma
    i_bias
    i_q
    i_yuv
    i_pass
  }
}
# The scheduler's backlog, eligible and fence inputs come from o_backlog,
# o_eligible and o_fence_wait of itb_walk_ctx, which are flops, its queue
# status is qstat_r of itb_desc, and its charge is o_charge_valid and o_charge
# of itb_walk_charge. Its queue settings are the register flops of itb_regs,
# the tail through one AND with the ring mask. The walker's grant queue is pick_queue_r of
# itb_sched, and its abort flags are aborted_r of itb_desc behind the reset
# gate. The read DMA's QoS values are o_value of itb_qos and its ID 0 queues
# id0_wait_r of itb_desc. Every input of a CSC lane is a stage register of
# itb_unpack_csc (m1_r, luma1_r, chroma1_r, bias4_r, q_r, yuv_r and pass_r).
if {[info exists ::env(DESIGN_NAME)] && [dict exists $registered_inputs $::env(DESIGN_NAME)]} {
  foreach port [dict get $registered_inputs $::env(DESIGN_NAME)] {
    port_delay input_delay [list -max $registered_input_max] [get_ports $port*]
  }
}
port_delay input_delay [list -min $input_min] $data_inputs
port_delay output_delay [list -max $output_max] [all_outputs]
port_delay output_delay [list -min $output_min] [all_outputs]

# The descriptor charge of itb_rdma and the record charge of itb_wdma are
# pulses in the cycle of their AR or AW handshake, so each follows ARREADY or
# AWREADY from the SoC through one gate to itb_qos, which takes both straight
# into its charge sums. The feed-through gets 200 ps after the SoC's input
# budget, and itb_qos sees the charges that much later.
set feedthrough_budget 200
set feedthrough_outputs {
  itb_rdma o_desc_charge
  itb_wdma o_rec_charge
}
if {[info exists ::env(DESIGN_NAME)] && [dict exists $feedthrough_outputs $::env(DESIGN_NAME)]} {
  set feedthrough_output_max [expr {$clock_period - $clock_uncertainty - $input_max - $feedthrough_budget}]
  set port [dict get $feedthrough_outputs $::env(DESIGN_NAME)]
  port_delay output_delay [list -max $feedthrough_output_max] [get_ports $port*]
}
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "itb_qos"} {
  set feedthrough_input_max [expr {$input_max + $feedthrough_budget + $wire_budget}]
  port_delay input_delay [list -max $feedthrough_input_max] [get_ports {i_desc_charge* i_rec_charge*}]
}

# Several units gate an output with i_rst_n so that no port raises a request
# in reset. We leave the reset out of those paths: the flops behind each gate
# are reset as well, so the output does not change when reset is released,
# and on entry into reset the receiving unit is in reset too.
set_false_path -from [get_ports i_rst_n] -to [all_outputs]

# A block below a unit (laid out alone because its unit is too large) passes
# signals from input to output through logic that its unit times whole, before
# and after them. The unit budgets above assume flops near every port, so we
# leave those paths to the unit's own timing and time only the paths that
# start or end at a flop or RAM macro of the block.
set units {
  itb_top itb_regs itb_desc itb_sched itb_qos itb_walk itb_rdma itb_unpack
  itb_scale itb_rot itb_unpack_mask itb_comp itb_pack itb_wdma
}
if {[info exists ::env(DESIGN_NAME)] && [lsearch -exact $units $::env(DESIGN_NAME)] < 0} {
  set_false_path -from $data_inputs -to [all_outputs]
}

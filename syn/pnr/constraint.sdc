# Block constraints: the router clock, and port delays budgeted from the router
set block $::env(FA_BLOCK)
set clk_period 2500
set clk_name clk
set uncertainty 50
set hold_uncertainty 10

# Every port between two blocks has a boundary time T on the router clock (ps),
# the driver's share of the cycle on the worst path through it. The driver gets
# an output delay of period - T and the receiver an input delay of
# T - uncertainty. The setup uncertainty (50 ps, as in the router constraints)
# is thus charged once per register to register path, in the launching block.
# Hold is checked with 10 ps of uncertainty, because jitter does not move the
# launching and the capturing edge of a hold check apart.
#
# The times were measured by make pnr-budgets on the router synthesized with
# the slice hierarchy kept (make synth-slices), at the slow corner. The worst
# path through a port is cut into one segment per block it passes. Each block
# keeps its own delay on the path plus 40 ps for each of its ports there (port
# buffer and wire), and these shares are scaled together to fill the period
# less the uncertainty, while the router's input and output delays at its pins
# stay as they are. An input takes the later of its own time and its driver's.
# The east input slice and the east output slice take the worst time over the
# four torus instances they stand for. A port marked "link" or "pin" reaches a
# router pin and keeps the router's own constraints there.
#
# Two times were set by hand afterwards. flush_src_pend_spike of both input
# slices was raised from 440 (east) and 450 (local) to 460, the flush unit's own
# input time for that port. The flush unit already takes 460 as the arrival of
# those flags, so its share is unchanged and the sum stays within the period.
# grant_keep, decoded from registers of the output stage, was given 430 at both
# ends, the time of out_cred_avail at the east input slice, whose path through
# the input stage it shares. Neither budget run has measured it.
set budget(fa_flush_unit,in) {
   cfg 940  csr_wr_parity 1370  csr_wr_valid 220  ej_room 340
   flush_src_empty 900  flush_src_pend_spike 460  flush_src_tok_parity 450
   flush_src_tok_valid 490  flush_src_tok_vc1 430  out_cred_avail 390  rst_n pin
}
set budget(fa_flush_unit,out) {
   csr_cur_parity 400  csr_flags 370  csr_router_empty 1120  csr_sent 660
   err 1770  tok_parity 1270  tok_valid 810  tok_vc1 1750
}
set budget(fa_input_slice,in) {
   cfg 240  ej_room 390  grant_grant 1430  grant_keep 430  grant_mark 2230  link_flit link
   link_valid link  link_vc link  mq_room 390  out_cred_avail 430
   out_cred_nonmark 810  rst_n pin  table_port_req_be 1520
   table_port_req_data 1520  table_port_req_valid 940  table_port_req_word 1290
   table_port_req_write 1660
}
set budget(fa_input_slice,out) {
   err_port 530  err_route 1320  flush_src_empty 800  flush_src_pend_spike 460
   flush_src_tok_parity 400  flush_src_tok_valid 430  flush_src_tok_vc1 400
   link_bubble link  link_credit link  nom_branch 210  nom_flit 670  nom_pool 230
   nom_resp 210  nom_slot 270  nom_held 650  nom_valid 600  nom_vc 270
   nom_vc2_wait 1510  table_port_req_ready 890  table_port_rsp_data 1140
   table_port_rsp_valid 580
}
set budget(fa_input_slice_local,in) {
   cfg 280  ej_room 340  grant_grant 1410  grant_keep 430  link_flit 830  link_valid 1220
   link_vc 590  mq_room 360  out_cred_avail 410  out_cred_nonmark 750  rst_n pin
   table_port_req_be 1520  table_port_req_data 1520  table_port_req_valid 860
   table_port_req_word 1290  table_port_req_write 1660
}
set budget(fa_input_slice_local,out) {
   err_port 620  err_route 1880  flush_src_empty 850  flush_src_pend_spike 460
   flush_src_tok_parity 450  flush_src_tok_valid 490  link_credit 980
   nom_branch 210  nom_flit 670  nom_pool 240  nom_resp 210  nom_slot 290
   nom_held 230  nom_valid 230  nom_vc 280  nom_vc2_wait 1550
}
set budget(fa_local_slice,in) {
   cfg 340  csr_wr_parity 1250  csr_wr_valid 1140  ej_tready pin  inj_tdata pin
   inj_tvalid pin  link_credit 980  minj_flit 280  minj_valid 530  mq_room 320
   nom_branch 210  nom_flit 670  nom_pool 240  nom_resp 210  nom_slot 290
   nom_held 690  nom_valid 600  rst_n pin  tok_parity 1360  tok_valid 810
}
set budget(fa_local_slice,out) {
   csr_inj_hold 370  csr_inj_parity 360  ej_room 340  ej_tdata pin
   ej_tvalid pin  err 1220  grant_grant 1350  grant_keep 430  inj_tready pin  link_flit 830
   link_valid 1220  link_vc 590  minj_ready 740  mq_push_flit 1930
   mq_push_valid 1890  release_parity pin  release_strobe pin
}
set budget(fa_mgmt,in) {
   csr_cur_parity 400  csr_flags 370  csr_inj_hold 370  csr_inj_parity 360
   csr_router_empty 1120  csr_sent 660  err_in 1770  minj_ready 740
   mq_push_flit 1930  mq_push_valid 1890  paddr pin  penable pin  pprot pin
   psel pin  pstrb pin  pwdata pin  pwrite pin  rst_n pin
   table_port_req_ready 890  table_port_rsp_data 1140  table_port_rsp_valid 580
}
set budget(fa_mgmt,out) {
   cfg 200  csr_wr_parity 1250  csr_wr_valid 220  minj_flit 280  minj_valid 530
   mq_room 320  prdata pin  pready pin  pslverr pin  table_port_req_be 1520
   table_port_req_data 1520  table_port_req_valid 740  table_port_req_word 1190
   table_port_req_write 1660
}
set budget(fa_output_slice,in) {
   cfg 270  link_bubble link  link_credit link  link_mark_req link  nom_branch 240
   nom_flit 1400  nom_slot 300  nom_held 730  nom_valid 660  nom_vc 290
   nom_vc2_wait 1690  rst_n pin  tok_parity 1470  tok_valid 820  tok_vc1 1750
   up_mark_ack link
}
set budget(fa_output_slice,out) {
   err 1470  grant_grant 1350  grant_keep 430  grant_mark 2210  link_flit link  link_mark_ack link
   link_valid link  link_vc link  out_cred_avail 370  out_cred_nonmark 720
   up_mark_req link
}

# Ports with no timed path in the router (the local input's table read data,
# which only copy 0 returns, and a few unused interface wires)
set t_default 1250

# Router pins: the router's own port delays, against the router clock pin.
# An input may arrive until 500 ps after the edge and change 50 ps after it.
# The clock pins of two neighbouring tiles may be up to 25 ps apart. Both ends
# of a torus link ("link") are this router, so its outputs are held to what the
# receiver assumes: valid by 475 ps and unchanged until 75 ps after the edge at
# the sender's own clock pin. The core and APB pins ("pin") give the core and
# the APB requester 500 ps before the edge, and keep the same minimum.
set tile_skew 25
set pin_in_max 500
set pin_in_min 50
set pin_out_max 500
set pin_out_min [expr {-($pin_in_min + $tile_skew)}]
set link_out_max [expr {$clk_period - ($pin_in_max - $tile_skew)}]

# Clock insertion delay at a block boundary. We assume that the router's clock
# tree reaches the registers of every block with the same insertion delay, at
# each corner, so the delays of the other ports are taken from the clock arrival
# at one register of this block (-reference_pin) rather than from the ideal
# edge. A single figure would not do, because the insertion delay differs
# between the corners and an SDC delay holds for both.
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match "DFF*" [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend clock_pins [get_full_name $pin]
  }
}
set reference [get_pins [lindex [lsort $clock_pins] 0]]

# Minimum delays: a block input may change 15 ps after the reference (a
# neighbouring register's clock to output time at the fast corner), and every
# block output is checked to change no earlier than that, so that the driver
# keeps what the receiver assumes. The hold uncertainty (10 ps) on top of the
# driver's check covers the skew between the references of two blocks.
set in_min 15
set out_min [expr {-$in_min}]

proc boundary {direction name} {
  set key $::block,$direction
  if {[info exists ::budget($key)] && [dict exists $::budget($key) $name]} {
    return [dict get $::budget($key) $name]
  }
  return $::t_default
}

create_clock -name $clk_name -period $clk_period [get_ports clk]
set_clock_uncertainty -setup $uncertainty [get_clocks $clk_name]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks $clk_name]

foreach port [all_inputs] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
  if {$name eq "clk"} {
    continue
  }
  set time [boundary in $name]
  if {$time in {pin link}} {
    set_input_delay -max $pin_in_max -clock $clk_name $port
    set_input_delay -min $pin_in_min -clock $clk_name $port
  } else {
    set_input_delay -max [expr {$time - $uncertainty}] -clock $clk_name \
      -reference_pin $reference $port
    set_input_delay -min $in_min -clock $clk_name -reference_pin $reference $port
  }
}
foreach port [all_outputs] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
  set time [boundary out $name]
  if {$time eq "link"} {
    set_output_delay -max $link_out_max -clock $clk_name $port
    set_output_delay -min $pin_out_min -clock $clk_name $port
  } elseif {$time eq "pin"} {
    set_output_delay -max $pin_out_max -clock $clk_name $port
    set_output_delay -min $pin_out_min -clock $clk_name $port
  } else {
    set_output_delay -max [expr {$clk_period - $time}] -clock $clk_name \
      -reference_pin $reference $port
    set_output_delay -min $out_min -clock $clk_name -reference_pin $reference $port
  }
}

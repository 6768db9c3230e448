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
# The times were measured by make pnr-budgets, which times the router
# synthesized with the slice hierarchy kept (make synth-slices) at the slow
# corner. On the worst path through a port each block keeps the share of the
# path it takes there, and the path is scaled to the period less the
# uncertainty. The driver of a path with slack keeps at least 200 ps of it (or
# half, if less) for its clock tree and output buffer, and an input takes the
# later of its own time and its driver's. The east input slice and the east
# output slice take the worst time over the four torus instances they stand
# for. A port marked "pin" reaches a router pin and keeps the router's own
# constraints there.
set budget(fa_flush_unit,in) {
   cfg 960  csr_wr_parity 1420  csr_wr_valid 360  ej_room 440
   flush_src_empty 870  flush_src_pend_spike 580  flush_src_tok_parity 440
   flush_src_tok_valid 450  flush_src_tok_vc1 390  out_cred_avail 500  rst_n pin
}
set budget(fa_flush_unit,out) {
   csr_cur_parity 360  csr_flags 360  csr_router_empty 970  csr_sent 400
   err 1770  tok_parity 1410  tok_valid 810  tok_vc1 1690
}
set budget(fa_input_slice,in) {
   cfg 280  ej_room 440  grant_grant 1360  grant_mark 2290  link_flit pin
   link_valid pin  link_vc pin  mq_room 440  out_cred_avail 500
   out_cred_nonmark 570  rst_n pin  table_port_req_be 1610
   table_port_req_data 1610  table_port_req_valid 890  table_port_req_word 1300
   table_port_req_write 1720
}
set budget(fa_input_slice,out) {
   err_port 500  err_route 1480  flush_src_empty 750  flush_src_pend_spike 570
   flush_src_tok_parity 380  flush_src_tok_valid 380  flush_src_tok_vc1 380
   link_bubble pin  link_credit pin  nom_branch 360  nom_flit 610  nom_pool 360
   nom_resp 350  nom_slot 410  nom_urgent 680  nom_valid 610  nom_vc 400
   nom_vc2_wait 1700  table_port_req_ready 600  table_port_rsp_data 690
   table_port_rsp_valid 350
}
set budget(fa_input_slice_local,in) {
   cfg 280  ej_room 440  grant_grant 1330  link_flit 940  link_valid 1550
   link_vc 510  mq_room 440  out_cred_avail 500  out_cred_nonmark 570  rst_n pin
   table_port_req_be 1610  table_port_req_data 1610  table_port_req_valid 830
   table_port_req_word 1300  table_port_req_write 1720
}
set budget(fa_input_slice_local,out) {
   err_port 530  err_route 1690  flush_src_empty 820  flush_src_pend_spike 580
   flush_src_tok_parity 440  flush_src_tok_valid 450  link_credit 870
   nom_branch 370  nom_flit 620  nom_pool 360  nom_resp 350  nom_slot 420
   nom_urgent 370  nom_valid 380  nom_vc 400  nom_vc2_wait 1740
}
set budget(fa_local_slice,in) {
   cfg 310  csr_wr_parity 1240  csr_wr_valid 1090  ej_tready pin  inj_tdata pin
   inj_tvalid pin  link_credit 870  minj_flit 350  minj_valid 490  mq_room 440
   nom_branch 370  nom_flit 620  nom_pool 360  nom_resp 350  nom_slot 420
   nom_urgent 650  nom_valid 580  rst_n pin  tok_parity 1410  tok_valid 810
}
set budget(fa_local_slice,out) {
   csr_inj_hold 360  csr_inj_parity 350  ej_room 440  ej_tdata pin
   ej_tvalid pin  err 1210  grant_grant 1310  inj_tready pin  link_flit 940
   link_valid 1550  link_vc 510  minj_ready 760  mq_push_flit 1840
   mq_push_valid 1730  release_parity pin  release_strobe pin
}
set budget(fa_mgmt,in) {
   csr_cur_parity 360  csr_flags 360  csr_inj_hold 360  csr_inj_parity 350
   csr_router_empty 970  csr_sent 400  err_in 1770  minj_ready 760
   mq_push_flit 1840  mq_push_valid 1730  paddr pin  penable pin  pprot pin
   psel pin  pstrb pin  pwdata pin  pwrite pin  rst_n pin
   table_port_req_ready 600  table_port_rsp_data 690  table_port_rsp_valid 350
}
set budget(fa_mgmt,out) {
   cfg 280  csr_wr_parity 1240  csr_wr_valid 360  minj_flit 350  minj_valid 490
   mq_room 440  prdata pin  pready pin  pslverr pin  table_port_req_be 1590
   table_port_req_data 1590  table_port_req_valid 690  table_port_req_word 1160
   table_port_req_write 1700
}
set budget(fa_output_slice,in) {
   cfg 280  link_bubble pin  link_credit pin  link_mark_req pin  nom_branch 370
   nom_flit 1390  nom_slot 420  nom_urgent 670  nom_valid 620  nom_vc 400
   nom_vc2_wait 1770  rst_n pin  tok_parity 1570  tok_valid 810  tok_vc1 1740
   up_mark_ack pin
}
set budget(fa_output_slice,out) {
   err 1810  grant_grant 1270  grant_mark 2240  link_flit pin  link_mark_ack pin
   link_valid pin  link_vc pin  out_cred_avail 480  out_cred_nonmark 500
   up_mark_req pin
}

# Ports with no timed path in the router (the local input's table read data,
# which only copy 0 returns, and a few unused interface wires)
set t_default 1250

# Router pins: the router's own port delays, against the router clock pin
set pin_in_max 500
set pin_in_min 50
set pin_out_max 500
set pin_out_min 50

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

# Minimum delays: a neighbouring register launches no earlier than its clock to
# output time at the fast corner (15 ps) after the reference, and captures no
# earlier than the reference.
set in_min 15
set out_min 0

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
  if {$time eq "pin"} {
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
  if {$time eq "pin"} {
    set_output_delay -max $pin_out_max -clock $clk_name $port
    set_output_delay -min $pin_out_min -clock $clk_name $port
  } else {
    set_output_delay -max [expr {$clk_period - $time}] -clock $clk_name \
      -reference_pin $reference $port
    set_output_delay -min $out_min -clock $clk_name -reference_pin $reference $port
  }
}

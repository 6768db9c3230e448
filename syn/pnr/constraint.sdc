# Unit constraints: the router clock, and port delays budgeted from the full router
set unit $::env(FA_UNIT)
set clk_period 2500
set clk_name clk
set uncertainty 50

# Every port between two units gets a boundary time T on the router clock (ps).
# The driver gets an output delay of period - T and the receiver an input delay
# of T - uncertainty. The uncertainty is then charged once per register to
# register path, at the launching unit, and not again in each unit the path
# passes through.
#
# The times come from make pnr-budgets, which times the router synthesized with
# the unit hierarchy kept at the slow corner. On the worst path through a port,
# every unit keeps the share of the path delay it takes there, and the path is
# scaled to the period less the uncertainty: T = u + a (P - u) / (a + P - u - r)
# for arrival a and required time r at the boundary. Where a path has slack,
# each unit gets slack in proportion to its delay, and a driver gets at least
# 200 ps of it (or half, if less) for its clock tree and output buffer. Where a
# path has none (the allocator cycle, 465 ps short with the hierarchy kept),
# each unit is asked to be faster in the same proportion. An input takes the
# later of its own time and its driver's. A port driven by or driving a router
# pin is marked "pin" and keeps the budget of the full router's constraints.
set budget(fa_mc_alloc,in) {
  ej_room 220  mq_room 210  out_cred_avail 290  out_cred_nonmark 270
  out_mark_last 1520  slot_pend 360  slot_vc1 160  slot_vc2_resp 400  tok_valid 530
}
set budget(fa_mc_alloc,out) {
  out_enter_wait 1750  slot_bubble 2340  slot_depart 1700  slot_sel_slot 1630
  slot_sel_valid 1560  xbar_src 1750  xbar_valid 2050  xbar_vc 2120
}
set budget(fa_input_port,in) {
  cfg 400  link_flit pin  link_valid pin  link_vc pin  route_res_branch 1600
  route_res_free 930  route_res_slot 360  route_res_valid 350  route_res_vc1 1040
  route_rq_take 1720  slot_bubble 2340  slot_depart 1700  slot_sel_slot 1630
  slot_sel_valid 1560
}
set budget(fa_input_port,out) {
  err 490  flush_empty 660  flush_pend_spike 340  link_bubble pin  link_credit pin
  route_rq_flit 1070  route_rq_slot 1840  route_rq_valid 1660  slot_pend 360
  slot_sel_flit 1970  slot_vc1 160  slot_vc2_resp 400
}
set budget(fa_route_unit,in) {
  cfg 400  route_rq_flit 1070  route_rq_slot 1840  route_rq_valid 1660
  table_req_be 1590  table_req_data 1590  table_req_valid 790  table_req_word 1190
  table_req_write 1580
}
set budget(fa_route_unit,out) {
  err 1360  flush_tok_parity 390  flush_tok_valid 400  flush_tok_vc1 400
  route_res_branch 1600  route_res_free 930  route_res_slot 360  route_res_valid 350
  route_res_vc1 1040  route_rq_take 1720  table_req_ready 600  table_rsp_data 710
  table_rsp_valid 360
}
set budget(fa_crossbar,in) {
  slot_sel_flit 1970  xbar_src 1750  xbar_valid 2050  xbar_vc 2120
}
set budget(fa_crossbar,out) {
  ej_push_flit 2410  ej_push_valid 2230  mq_push_flit 2130  mq_push_valid 2150
  out_send_flit 2330  out_send_valid 2140  out_send_vc 2160
}
set budget(fa_output_port,in) {
  cfg 540  link_bubble pin  link_credit pin  link_mark_req pin  out_enter_wait 1750
  out_send_flit 2330  out_send_valid 2140  out_send_vc 2160  tok_parity 1600
  tok_valid 1600  tok_vc1 1660  up_mark_ack pin
}
set budget(fa_output_port,out) {
  err 1630  link_flit pin  link_mark_ack pin  link_valid pin  link_vc pin
  out_cred_avail 270  out_cred_nonmark 270  out_mark_last 1520  up_mark_req pin
}
set budget(fa_flush_unit,in) {
  cfg 1000  csr_wr_parity 1420  csr_wr_valid 150  ej_room 210  flush_empty 660
  flush_pend_spike 340  flush_tok_parity 390  flush_tok_valid 400  flush_tok_vc1 400
  out_cred_avail 270
}
set budget(fa_flush_unit,out) {
  csr_cur_parity 360  csr_flags 360  csr_router_empty 780  csr_sent 380  err 1760
  tok_parity 1400  tok_valid 530  tok_vc1 1660
}
set budget(fa_local_port,in) {
  cfg 400  csr_wr_parity 1430  csr_wr_valid 1230  ej_push_flit 2410
  ej_push_valid 2230  ej_tready pin  inj_tdata pin  inj_tvalid pin  link_credit 950
  minj_flit 350  minj_valid 380  tok_parity 1400  tok_valid 1480
}
set budget(fa_local_port,out) {
  csr_inj_hold 360  csr_inj_parity 360  ej_room 210  ej_tdata pin  ej_tvalid pin
  err 1240  inj_tready pin  link_flit 970  link_valid 1320  link_vc 430
  minj_ready 700  release_parity pin  release_strobe pin
}
set budget(fa_mgmt,in) {
  csr_cur_parity 360  csr_flags 360  csr_inj_hold 360  csr_inj_parity 360
  csr_router_empty 780  csr_sent 380  err_in 1760  minj_ready 700  mq_push_flit 2130
  mq_push_valid 2150  paddr pin  penable pin  psel pin  pstrb pin  pwdata pin
  pwrite pin  table_req_ready 600  table_rsp_data 710  table_rsp_valid 360
}
set budget(fa_mgmt,out) {
  cfg 400  csr_wr_parity 1420  csr_wr_valid 150  minj_flit 350  minj_valid 380
  mq_room 210  prdata pin  pready pin  pslverr pin  table_req_be 1590
  table_req_data 1590  table_req_valid 790  table_req_word 1190  table_req_write 1580
}

# Router pins and ports not in the table
set pin_in  500
set pin_out 500
set t_default 1000

# Clock insertion delay of a neighbouring unit. Its registers sit behind a clock
# tree like ours, so a signal from it leaves later, and a signal to it is
# captured later, by about our own insertion delay. We take the smallest sink
# delay of the small unit layouts at the slow corner, so that the credit stays
# below the real tree.
set insertion 40

# Minimum delays. A neighbouring register sits behind a clock tree of about
# the same insertion delay as ours (three buffer levels, about 100 ps at the
# fast corner), so it launches no earlier than that plus its clock to output.
# Leaving the insertion delay out made hold repair pad every input path of the
# allocator with buffers.
set in_min 120
set out_min -10

proc boundary {unit direction name} {
  set key $unit,$direction
  if {[info exists ::budget($key)] && [dict exists $::budget($key) $name]} {
    return [dict get $::budget($key) $name]
  }
  return $::t_default
}

# The crossbar has no register, so it is timed against a virtual clock
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name $clk_name -period $clk_period [get_ports clk]
} else {
  create_clock -name $clk_name -period $clk_period
}
set_clock_uncertainty $uncertainty [get_clocks $clk_name]

foreach port [all_inputs] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
  if {$name eq "clk"} {
    continue
  }
  set time [boundary $unit in $name]
  if {$time eq "pin"} {
    set delay $pin_in
  } else {
    set delay [expr {$time - $uncertainty + $insertion}]
  }
  set_input_delay -max $delay -clock $clk_name $port
  set_input_delay -min $in_min -clock $clk_name $port
}
foreach port [all_outputs] {
  set name [regsub {\[[0-9]+\]$} [get_name $port] ""]
  set time [boundary $unit out $name]
  if {$time eq "pin"} {
    set delay $pin_out
  } else {
    set delay [expr {$clk_period - $time - $insertion}]
  }
  set_output_delay -max $delay -clock $clk_name $port
  set_output_delay -min $out_min -clock $clk_name $port
}

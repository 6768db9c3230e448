// Reserved VC2 credit at the dateline north output of (1,3)

// Handoff pins and north VC2 credit returns, by cycle
longint reserve_acks_in[$];
longint reserve_requests_in[$];
longint reserve_acks_out[$];
longint reserve_returns[$];
bit reserve_watching = 0;

task automatic reserve_watch();
  reserve_watching = 1;
  fork
    while (reserve_watching) begin
      @(posedge clk);
      if (in_mark_ack[South]) reserve_acks_in.push_back(cycle);
      if (out_mark_req[North]) reserve_requests_in.push_back(cycle);
      if (out_mark_ack[North]) reserve_acks_out.push_back(cycle);
      if (out_credit[North][2]) reserve_returns.push_back(cycle);
    end
  join_none
endtask

// North of (1,3) with the given VC2 credits and the mark. The south peer
// stands for the upstream output and holds its acknowledgements until told.
task automatic reserve_setup(int credits, bit hold_north);
  router_credits[North] = credits;
  configure(4, 4, 1, 3, 'hF);
  `SET_PEER(South, mark_ack_hold, 1)
  `SET_PEER(North, bubble_next, 0)
  hold_credit(North, 2, hold_north);
  repeat (10) @(posedge clk);
  clear_vc2_events();
  reserve_acks_in.delete();
  reserve_requests_in.delete();
  reserve_acks_out.delete();
  reserve_returns.delete();
endtask

function automatic longint reserve_left(flit_t flit);
  int index = find_flit(vc2_departures[North], flit);
  return index < 0 ? -1 : vc2_departures[North][index].cycle;
endfunction

task automatic reserve_wait_north(flit_t flit, int limit, string what, output longint when);
  for (int waited = 0; waited < limit && reserve_left(flit) < 0; waited++) @(posedge clk);
  when = reserve_left(flit);
  if (when < 0) fail("vc2_reserve", $sformatf("%s: did not leave north", what));
endtask

// Bubble bits of the VC2 credits returned on an input, bit k for credit k
function automatic void reserve_bubbles(int port, logic [7:0] expected_bits, int count,
                                        string what);
  string seen = "";
  string want = "";
  foreach (vc2_credits[port][k]) seen = {seen, $sformatf(" %0d", vc2_credits[port][k].bubble)};
  for (int k = 0; k < count; k++) want = {want, $sformatf(" %0d", expected_bits[k])};
  if (seen != want)
    fail("vc2_reserve", $sformatf("%s: bubble bits of the %s VC2 credits are%s, expected%s", what,
                                  port_name(port), seen, want));
endfunction

function automatic void reserve_expect(bit condition, string message);
  if (!condition) fail("vc2_reserve", message);
endfunction

task automatic reserve_quiet();
  hold_credit(North, 2, 0);
  `SET_PEER(South, mark_ack_hold, 0)
  wait_quiet();
  for (int p = 0; p < 4; p++) `ON_PEER(p, check_quiet())
endtask

// Our request is acknowledged in the cycle in which the north peer asks. The
// acknowledgement goes first, so the freed credit is reserved for the waiting
// flit and the request waits until a credit comes back from downstream. The
// credit is marked for the request, and a straight flit then takes that mark.
task automatic reserve_case_ack_and_request();
  string what = "acknowledgement with a request";
  flit_t entering = make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0, 32'hA100_0000);
  flit_t straight = make_mgmt(TypeWrite, 1, 1, RegRemoteWdata, 0, 32'hA100_0001);
  int requests_before;
  longint left_at;
  longint released;
  reserve_setup(1, 1);
  requests_before = mark_requests();

  @(negedge clk);
  `ON_PEER(East, send(2, entering))
  repeat (30) @(posedge clk);
  reserve_expect(reserve_left(entering) < 0, {what, ": entering flit left on the mark"});
  reserve_expect(mark_requests() == requests_before + 1,
                 $sformatf("%s: %0d mark requests, expected 1", what,
                           mark_requests() - requests_before));

  // Both messages in one cycle
  @(negedge clk);
  `SET_PEER(South, mark_ack_hold, 0)
  `ON_PEER(North, ask_mark())
  reserve_wait_north(entering, 30, {what, ": entering flit"}, left_at);
  repeat (30) @(posedge clk);
  if (reserve_acks_in.size() != 1 || reserve_requests_in.size() != 1)
    fail("vc2_reserve", $sformatf("%s: %0d acknowledgements and %0d requests arrived", what,
                                  reserve_acks_in.size(), reserve_requests_in.size()));
  else if (reserve_acks_in[0] != reserve_requests_in[0])
    fail("vc2_reserve", $sformatf("%s: acknowledgement in cycle %0d, request in cycle %0d", what,
                                  reserve_acks_in[0], reserve_requests_in[0]));
  else
    reserve_expect(left_at > reserve_acks_in[0],
                   $sformatf("%s: entering flit left in cycle %0d, acknowledgement in %0d", what,
                             left_at, reserve_acks_in[0]));
  reserve_expect(reserve_acks_out.size() == 0,
                 {what, ": request served while the only credit was reserved or out"});
  reserve_expect(vc2_departures[North].size() == 1,
                 $sformatf("%s: %0d VC2 flits left north, expected 1", what,
                           vc2_departures[North].size()));

  // The returned credit serves the request
  released = cycle;
  hold_credit(North, 2, 0);
  for (int waited = 0; waited < 50 && reserve_acks_out.size() == 0; waited++) @(posedge clk);
  if (reserve_acks_out.size() != 1 || reserve_returns.size() == 0)
    fail("vc2_reserve", $sformatf("%s: %0d north acknowledgements after %0d credit returns", what,
                                  reserve_acks_out.size(), reserve_returns.size()));
  else
    reserve_expect(reserve_acks_out[0] > reserve_returns[0] && reserve_returns[0] >= released,
                   $sformatf("%s: request served in cycle %0d, credit back in cycle %0d", what,
                             reserve_acks_out[0], reserve_returns[0]));
  reserve_expect(mark_requests() == requests_before + 1,
                 $sformatf("%s: asked again after the entering flit left", what));

  // We marked the credit, so a straight flit takes it and returns the bubble
  @(negedge clk);
  `ON_PEER(South, send(2, straight))
  reserve_wait_north(straight, 50, {what, ": straight flit"}, left_at);
  reserve_quiet();
  reserve_bubbles(East, 8'b0, 1, what);
  reserve_bubbles(South, 8'b1, 1, what);
  $display("%s: request and acknowledgement in cycle %0d, entering flit left in cycle %0d, request served in cycle %0d",
           what, reserve_acks_in.size() != 0 ? reserve_acks_in[0] : -1, reserve_left(entering),
           reserve_acks_out.size() != 0 ? reserve_acks_out[0] : -1);
endtask

// Two VC2 credits. A straight flit leaves the mark as the last credit, flits
// from the east and west inputs wait to enter, and the acknowledgement
// reserves the freed credit. A bubble from downstream comes back in the next
// cycle and gives us the mark beside the reserved credit. One entering flit
// leaves on the reserved credit, and the other must not take the mark, so it
// waits for a second handoff.
task automatic reserve_case_mark_beside();
  string what = "mark beside the reservation";
  flit_t straight = make_mgmt(TypeWrite, 1, 1, RegRemoteWdata, 0, 32'hA200_0000);
  flit_t from_east = make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0, 32'hA200_0001);
  flit_t from_west = make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0, 32'hA200_0002);
  flit_t first;
  flit_t second;
  longint when;
  longint first_left;
  longint second_left;
  int requests_before;
  reserve_setup(2, 1);
  requests_before = mark_requests();

  @(negedge clk);
  `ON_PEER(South, send(2, straight))
  reserve_wait_north(straight, 50, {what, ": straight flit"}, when);
  @(negedge clk);
  `ON_PEER(East, send(2, from_east))
  `ON_PEER(West, send(2, from_west))
  repeat (30) @(posedge clk);
  reserve_expect(vc2_departures[North].size() == 1,
                 $sformatf("%s: %0d VC2 flits left north on the mark", what,
                           vc2_departures[North].size() - 1));
  reserve_expect(mark_requests() == requests_before + 1,
                 $sformatf("%s: %0d mark requests, expected 1", what,
                           mark_requests() - requests_before));

  // Acknowledgement, then one credit with the bubble a cycle later
  `SET_PEER(North, bubble_next, 1)
  @(negedge clk);
  `SET_PEER(South, mark_ack_hold, 0)
  @(negedge clk);
  hold_credit(North, 2, 0);
  @(negedge clk);
  hold_credit(North, 2, 1);
  repeat (40) @(posedge clk);

  if (reserve_acks_in.size() == 0 || reserve_returns.size() != 1) begin
    fail("vc2_reserve", $sformatf("%s: %0d acknowledgements and %0d credit returns", what,
                                  reserve_acks_in.size(), reserve_returns.size()));
  end else begin
    reserve_expect(reserve_returns[0] == reserve_acks_in[0] + 1,
                   $sformatf("%s: bubble in cycle %0d, acknowledgement in %0d", what,
                             reserve_returns[0], reserve_acks_in[0]));
    first_left = reserve_left(from_east);
    second_left = reserve_left(from_west);
    first = from_east;
    second = from_west;
    if (second_left >= 0 && (first_left < 0 || second_left < first_left)) begin
      first = from_west;
      second = from_east;
      first_left = reserve_left(from_west);
      second_left = reserve_left(from_east);
    end

    // The other one leaves only after our second request is acknowledged
    reserve_expect(mark_requests() == requests_before + 2,
                   $sformatf("%s: %0d mark requests, expected 2", what,
                             mark_requests() - requests_before));
    if (reserve_acks_in.size() != 2)
      fail("vc2_reserve", $sformatf("%s: %0d acknowledgements, expected 2", what,
                                    reserve_acks_in.size()));
    else
      reserve_expect(second_left > reserve_acks_in[1],
                     $sformatf("%s: second entering flit left in cycle %0d, second acknowledgement in %0d",
                               what, second_left, reserve_acks_in[1]));
    $display("%s: acknowledgement in cycle %0d, bubble in %0d, entering flits left in %0d and %0d",
             what, reserve_acks_in[0], reserve_returns[0], first_left, second_left);
  end

  reserve_quiet();
  reserve_expect(vc2_departures[North].size() == 3,
                 $sformatf("%s: %0d VC2 flits left north, expected 3", what,
                           vc2_departures[North].size()));
  reserve_bubbles(South, 8'b0, 1, what);
  reserve_bubbles(East, 8'b0, 1, what);
  reserve_bubbles(West, 8'b0, 1, what);
endtask

// The east input is disabled while the acknowledgement arrives, so its
// waiting flit is discarded and the reservation must end at once. A straight
// flit then leaves on the freed credit, which is no longer the mark.
task automatic reserve_case_input_disabled();
  string what = "entering input disabled";
  flit_t entering = make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0, 32'hA300_0000);
  flit_t straight = make_mgmt(TypeWrite, 1, 1, RegRemoteWdata, 0, 32'hA300_0001);
  int requests_before;
  longint when;
  reserve_setup(1, 0);
  requests_before = mark_requests();

  @(negedge clk);
  `ON_PEER(East, send(2, entering))
  repeat (30) @(posedge clk);
  reserve_expect(reserve_left(entering) < 0, {what, ": entering flit left on the mark"});
  reserve_expect(mark_requests() == requests_before + 1,
                 $sformatf("%s: %0d mark requests, expected 1", what,
                           mark_requests() - requests_before));

  // The acknowledgement is released in the access cycle of the enable write,
  // so it arrives with the disable or a cycle before it takes effect
  fork
    apb.write_word(RegPortEnable, 'hF & ~(1 << East));
  join_none
  do @(negedge clk); while (!(psel && penable));
  `SET_PEER(South, mark_ack_hold, 0)
  do @(posedge clk); while (apb.busy);
  `ON_PEER(East, stop())
  port_enable = 'hF & ~(1 << East);
  repeat (30) @(posedge clk);
  reserve_expect(reserve_acks_in.size() == 1,
                 $sformatf("%s: %0d acknowledgements, expected 1", what, reserve_acks_in.size()));
  reserve_expect(reserve_left(entering) < 0, {what, ": the discarded flit left north"});

  @(negedge clk);
  `ON_PEER(South, send(2, straight))
  reserve_wait_north(straight, 30, {what, ": straight flit"}, when);
  reserve_quiet();
  reserve_expect(vc2_departures[North].size() == 1,
                 $sformatf("%s: %0d VC2 flits left north, expected 1", what,
                           vc2_departures[North].size()));
  reserve_expect(mark_requests() == requests_before + 1,
                 $sformatf("%s: %0d mark requests, expected 1", what,
                           mark_requests() - requests_before));
  reserve_bubbles(South, 8'b0, 1, what);
  $display("%s: acknowledgement in cycle %0d, straight flit left in cycle %0d", what,
           reserve_acks_in.size() != 0 ? reserve_acks_in[0] : -1, when);
endtask

// Two VC2 credits. A returned credit lets the east flit enter on the unmarked
// credit in the cycle in which the acknowledgement arrives, and the freed
// credit is reserved for the west flit. A straight flit nominated in that
// cycle finds only the reserved credit next and must wait for a credit from
// downstream. It then leaves on a plain credit, because our mark was released.
task automatic reserve_case_straight_held();
  string what = "straight flit and a reserved credit";
  flit_t first = make_mgmt(TypeWrite, 1, 1, RegRemoteWdata, 0, 32'hA400_0000);
  flit_t straight = make_mgmt(TypeWrite, 1, 1, RegRemoteWdata, 0, 32'hA400_0001);
  flit_t from_east = make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0, 32'hA400_0002);
  flit_t from_west = make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0, 32'hA400_0003);
  longint when;
  longint east_left;
  longint west_left;
  longint straight_left;
  longint released;
  int latency;
  int send_at;
  int credit_at;
  int ack_at;
  int last;
  int requests_before;
  reserve_setup(2, 1);
  requests_before = mark_requests();

  // The first straight flit takes the unmarked credit and gives its latency
  @(negedge clk);
  `ON_PEER(South, send(2, first))
  reserve_wait_north(first, 50, {what, ": first straight flit"}, when);
  if (vc2_arrivals[South].size() == 0) begin
    fail("vc2_reserve", {what, ": no arrival on the south input"});
    return;
  end
  latency = int'(when - vc2_arrivals[South][0].cycle);

  @(negedge clk);
  `ON_PEER(East, send(2, from_east))
  `ON_PEER(West, send(2, from_west))
  repeat (30) @(posedge clk);
  reserve_expect(vc2_departures[North].size() == 1,
                 $sformatf("%s: %0d entering flits left north on the mark", what,
                           vc2_departures[North].size() - 1));

  // The straight flit is first nominated in the cycle after the credit
  // returns, and the acknowledgement arrives a cycle later
  send_at = 0;
  credit_at = latency - 3;
  if (credit_at < 0) begin
    send_at = -credit_at;
    credit_at = 0;
  end
  ack_at = credit_at + 2;
  last = ack_at > send_at ? ack_at : send_at;
  for (int k = 0; k <= last + 1; k++) begin
    @(negedge clk);
    if (k == send_at) `ON_PEER(South, send(2, straight))
    if (k == credit_at) hold_credit(North, 2, 0);
    if (k == credit_at + 1) hold_credit(North, 2, 1);
    if (k == ack_at) `SET_PEER(South, mark_ack_hold, 0)
  end
  repeat (40) @(posedge clk);

  east_left = reserve_left(from_east);
  west_left = reserve_left(from_west);
  reserve_expect(east_left >= 0 && west_left >= 0,
                 $sformatf("%s: entering flits left in cycles %0d and %0d", what, east_left,
                           west_left));
  reserve_expect(reserve_left(straight) < 0,
                 {what, ": straight flit left with no credit from downstream"});
  reserve_expect(reserve_returns.size() == 1,
                 $sformatf("%s: %0d credit returns, expected 1", what, reserve_returns.size()));
  reserve_expect(mark_requests() == requests_before + 1,
                 $sformatf("%s: %0d mark requests, expected 1", what,
                           mark_requests() - requests_before));
  if (reserve_acks_in.size() != 1)
    fail("vc2_reserve", $sformatf("%s: %0d acknowledgements, expected 1", what,
                                  reserve_acks_in.size()));
  else
    reserve_expect((east_left > reserve_acks_in[0]) || (west_left > reserve_acks_in[0]),
                   $sformatf("%s: acknowledgement in cycle %0d, entering flits left in %0d and %0d",
                             what, reserve_acks_in[0], east_left, west_left));

  released = cycle;
  hold_credit(North, 2, 0);
  reserve_wait_north(straight, 50, {what, ": straight flit"}, straight_left);
  reserve_expect(straight_left > released,
                 $sformatf("%s: straight flit left in cycle %0d before credits came back in %0d",
                           what, straight_left, released));
  reserve_quiet();
  reserve_expect(vc2_departures[North].size() == 4,
                 $sformatf("%s: %0d VC2 flits left north, expected 4", what,
                           vc2_departures[North].size()));
  reserve_bubbles(South, 8'b0, 2, what);
  reserve_bubbles(East, 8'b0, 1, what);
  reserve_bubbles(West, 8'b0, 1, what);
  $display("%s: latency %0d, acknowledgement in cycle %0d, entering flits left in %0d and %0d, straight flit in %0d",
           what, latency, reserve_acks_in.size() != 0 ? reserve_acks_in[0] : -1, east_left,
           west_left, straight_left);
endtask

task automatic test_vc2_reserve_cases();
  reset_plan();
  if (dateline_out(North, 1, 3, 4, 4) != 1) fail("tb", "north of (1,3) is not a dateline output");
  reserve_watch();
  reserve_case_ack_and_request();
  reserve_case_mark_beside();
  reserve_case_input_disabled();
  reserve_case_straight_held();
  reserve_watching = 0;
  final_checks();
endtask

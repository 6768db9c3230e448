// One-credit loops of east and north fed by the same core spikes

// Core spikes offered back to back, their trees taken in turn from the list.
// Tree 1 goes to east and north, tree 2 to east and tree 3 to north, so the
// two banks of the local input can be owed at different outputs.
task automatic cross_case(string name, int trees[$], int count, int min_crossed = 0);
  int step = step_now;
  int ports = 1 << East | 1 << North;
  int sent[4] = '{0, 0, 0, 0};
  string pulses = "";

  reset_plan();
  set_entry(1, ports);
  set_entry(2, 1 << East);
  set_entry(3, 1 << North);
  loop_configure('hF, ports, step);
  loop_start(1 << Local, ports);

  @(negedge clk);
  for (int n = 0; n < count; n++) begin
    int tree = trees[n % trees.size()];
    void'(offer(Local, 0, tree));
    for (int p = 0; p < 4; p++) if ((table_shadow[tree] >> p) & 1) sent[p]++;
  end
  while (peer_received(East, 0) < sent[East] || peer_received(North, 0) < sent[North])
    @(posedge clk);
  loop_stop();

  loop_report(name, East, sent[East] - 1);
  loop_report(name, North, sent[North] - 1);
  foreach (loop_crossed[i]) pulses = {pulses, i == 0 ? ", " : "; ", loop_crossed[i]};
  $display("%s: a local bank owed at one of east and north and the other holding at the other at %0d credit pulses%s", name,
           loop_crossed.size(), pulses);
  if (loop_crossed.size() < min_crossed)
    loop_failures.push_back($sformatf(
        "%s: a local bank owed at one output and the other holding at the other at %0d credit pulses, the case needs %0d",
        name, loop_crossed.size(), min_crossed));

  loop_close(step);
endtask

// Every case runs before the test fails, so the log shows all of them
task automatic test_one_credit_cross();
  loop_failures.delete();
  cross_case("tree 1", '{1}, 16, 1);
  cross_case("trees 1, 2, 3", '{1, 2, 3}, 18);
  cross_case("trees 1, 2, 1, 3", '{1, 2, 1, 3}, 18);
  foreach (loop_failures[i]) fail("one_credit_cross", loop_failures[i]);
endtask

// A clash at east that the held pairs do not settle. Near the end of the
// burst one bank holds slots for east and north, takes east and wins the
// clash there on a count that still shows the credit granted in that cycle,
// the other bank has nothing else, and a north flit leaves four cycles after
// its pulse.
task automatic test_one_credit_clash();
  loop_failures.delete();
  cross_case("trees 2, 1, 1", '{2, 1, 1}, 18);
  foreach (loop_failures[i]) fail("one_credit_clash", loop_failures[i]);
endtask

// DPI-C imports of the Fritillary-AER reference model
package fa_ref_pkg;

  // Configuration
  import "DPI-C" function void fa_ref_reset(input int width, input int height);
  import "DPI-C" function int fa_ref_started();
  import "DPI-C" function void fa_ref_set_port_enable(input int x, input int y, input int mask);
  import "DPI-C" function void fa_ref_set_entry(input int x, input int y, input int tree,
                                                input int mask);

  // Spike routing and deliveries
  import "DPI-C" function int fa_ref_hop(input int x, input int y, input int in_port,
                                         input int in_vc, input int tree, output int vc1_mask);
  import "DPI-C" function void fa_ref_inject(input int x, input int y, input int step,
                                             input longint flit);
  import "DPI-C" function int fa_ref_deliver(input int x, input int y, input int step,
                                             input longint flit);
  import "DPI-C" function int fa_ref_release(input int x, input int y, input int step);
  import "DPI-C" function int fa_ref_pending(input int x, input int y, input int step);

  // Copies caught by a port change or a router reset
  import "DPI-C" function int fa_ref_withdraw(input int x, input int y, input int in_port,
                                              input int in_vc, input int branches,
                                              input int step, input longint flit);
  import "DPI-C" function int fa_ref_resume(input int x, input int y, input int in_port,
                                            input int in_vc, input int branches, input int step,
                                            input longint flit);
  import "DPI-C" function void fa_ref_set_down(input int x, input int y, input int down);

  // Error counts
  import "DPI-C" function longint fa_ref_errors(input int x, input int y, input int cls);
  import "DPI-C" function void fa_ref_add_errors(input int x, input int y, input int cls,
                                                 input int count);

  // Management and flush
  import "DPI-C" function int fa_ref_mgmt_next(input int x, input int y, input int dest_x,
                                               input int dest_y);
  import "DPI-C" function int fa_ref_longest_token_path();

endpackage

// Far end of one torus port: credit-based sender and receiver with link checks

module fa_tb_link_peer #(
    parameter string Name = "peer",
    parameter int Seed = 1
) (
    input  logic        clk,
    input  logic        rst_n,

    // Toward the router input
    output logic        tx_valid,
    output logic [1:0]  tx_vc,
    output logic [63:0] tx_flit,
    input  logic [2:0]  tx_credit,
    input  logic        tx_bubble,
    input  logic        tx_mark_req,
    output logic        tx_mark_ack,

    // From the router output
    input  logic        rx_valid,
    input  logic [1:0]  rx_vc,
    input  logic [63:0] rx_flit,
    output logic [2:0]  rx_credit,
    output logic        rx_bubble,
    output logic        rx_mark_req,
    input  logic        rx_mark_ack
);

  import fa_tb_pkg::*;

  // Link state set by the test
  bit enabled = 0;
  int tx_initial = 8;
  int rx_initial = 8;
  bit tx_dateline = 0;
  bit rx_dateline = 0;

  // Knobs
  int unsigned credit_delay_min = 1;
  int unsigned credit_delay_max = 1;
  bit credit_hold[3] = '{0, 0, 0};
  int unsigned tx_idle_percent = 0;
  bit bubble_next = 0;
  bit check_tokens = 1;
  bit allow_dead = 0;
  bit force_in_reset = 0;
  int spurious[3] = '{0, 0, 0};

  // Sender
  int tx_count[3];
  flit_t tx_queue_0[$];
  flit_t tx_queue_1[$];
  flit_t tx_queue_2[$];
  flit_t forced_flit[$];
  int forced_vc[$];
  longint sent[3];
  longint credits_in[3];
  bit tx_mark = 0;

  // Mark handoff: the router asks us to mark a credit, and we may ask the router
  bit tx_mark_pending = 0;
  bit mark_ack_hold = 0;
  int tx_mark_requests = 0;
  bit rx_mark_asked = 0;
  bit rx_mark_ask_next = 0;
  int rx_mark_acks = 0;

  // Receiver
  int rx_slots[3];
  longint rx_due_0[$];
  longint rx_due_1[$];
  longint rx_due_2[$];
  bit rx_due_bubble[$];
  arrival_t arrivals[$];
  longint received[3];
  int rx_tokens[3];
  int rx_token_base = 0;

  longint cycle = 0;

  bit tx_seeded = 0;
  bit rx_seeded = 0;

  initial begin
    tx_valid = 0;
    tx_vc = 0;
    tx_flit = '0;
    rx_credit = 0;
    rx_bubble = 0;
    tx_mark_ack = 0;
    rx_mark_req = 0;
    foreach (tx_count[v]) tx_count[v] = 0;
    foreach (rx_slots[v]) rx_slots[v] = 0;
  end

  // Port enable on both ends: credits loaded, queues empty
  function automatic void start(int tx_credits, int rx_credits, bit tx_is_dateline,
                                bit rx_is_dateline);
    enabled = 1;
    tx_initial = tx_credits;
    rx_initial = rx_credits;
    tx_dateline = tx_is_dateline;
    rx_dateline = rx_is_dateline;
    tx_mark = 0;
    tx_mark_pending = 0;
    rx_mark_asked = 0;
    rx_mark_ask_next = 0;
    for (int v = 0; v < 3; v++) begin
      tx_count[v] = tx_credits;
      rx_slots[v] = 0;
      sent[v] = 0;
      credits_in[v] = 0;
      received[v] = 0;
      rx_tokens[v] = 0;
    end
    rx_token_base = 0;
    tx_queue_0.delete();
    tx_queue_1.delete();
    tx_queue_2.delete();
    rx_due_0.delete();
    rx_due_1.delete();
    rx_due_2.delete();
  endfunction

  function automatic void stop();
    enabled = 0;
  endfunction

  // Queue a flit; it leaves when its VC has a credit, in order per VC
  function automatic void send(int vc, flit_t flit);
    if (vc == 0 && tx_dateline && !allow_dead)
      fail(Name, "test asked to send on VC0 of a dateline link");
    case (vc)
      0: tx_queue_0.push_back(flit);
      1: tx_queue_1.push_back(flit);
      default: tx_queue_2.push_back(flit);
    endcase
  endfunction

  // Send without a credit and expect none back, for error tests. Forced flits
  // also leave on a disabled link, and with force_in_reset set also in reset.
  function automatic void force_send(int vc, flit_t flit);
    forced_vc.push_back(vc);
    forced_flit.push_back(flit);
  endfunction

  // Ask the router's output to mark one of its credits for us
  function automatic void ask_mark();
    if (rx_mark_asked) fail(Name, "test asked for a second mark while one request is out");
    rx_mark_ask_next = 1;
  endfunction

  function automatic int tx_pending();
    return tx_queue_0.size() + tx_queue_1.size() + tx_queue_2.size() + forced_flit.size();
  endfunction

  function automatic int rx_outstanding();
    return rx_due_0.size() + rx_due_1.size() + rx_due_2.size();
  endfunction

  // Credit conservation seen from this end, at quiescence
  function automatic void check_quiet();
    if (tx_pending() != 0) fail(Name, $sformatf("%0d flits still queued", tx_pending()));
    for (int v = 0; v < 3; v++) begin
      if (!enabled) continue;
      if (tx_count[v] != tx_initial)
        fail(Name, $sformatf("holds %0d of %0d VC%0d credits at quiescence", tx_count[v],
                             tx_initial, v));
    end
    if (rx_outstanding() != 0)
      fail(Name, $sformatf("%0d credits still to return", rx_outstanding()));
  endfunction

  function automatic longint due_time();
    return cycle + longint'(pick(credit_delay_min, credit_delay_max));
  endfunction

  // Sender: credits from the router, then one flit per cycle
  always @(posedge clk) begin
    int choice;
    bit ready[3];
    int count;
    if (!tx_seeded) begin
      seed_process(32'(Seed) * 977 + 1);
      tx_seeded = 1;
    end
    if (!rst_n && !(force_in_reset && forced_flit.size() != 0)) begin
      tx_valid <= 0;
    end else begin
      for (int v = 0; v < 3; v++) begin
        if (tx_credit[v] && enabled && rst_n) begin
          credits_in[v]++;
          if (tx_count[v] >= tx_initial)
            fail(Name, $sformatf("VC%0d credit beyond the %0d flits sent", v, sent[v]));
          else tx_count[v]++;
        end
      end
      if (tx_bubble && tx_credit[2]) tx_mark = 1;

      // The peer stands for an upstream output with a free VC2 credit, so it
      // acknowledges a mark request in the next cycle
      tx_mark_ack <= 0;
      if (tx_mark_pending && !mark_ack_hold) begin
        tx_mark_ack <= 1;
        tx_mark_pending = 0;
        tx_mark = 1;
      end
      if (tx_mark_req && enabled && rst_n) begin
        if (tx_mark_pending) fail(Name, "second mark request in flight");
        tx_mark_pending = 1;
        tx_mark_requests++;
      end

      tx_valid <= 0;
      if (forced_flit.size() != 0) begin
        tx_valid <= 1;
        tx_vc <= 2'(forced_vc.pop_front());
        tx_flit <= forced_flit.pop_front();
      end else if (enabled && rst_n && !chance(tx_idle_percent)) begin
        ready[0] = tx_queue_0.size() != 0 && tx_count[0] > 0;
        ready[1] = tx_queue_1.size() != 0 && tx_count[1] > 0;
        ready[2] = tx_queue_2.size() != 0 && tx_count[2] > 0;
        count = int'(ready[0]) + int'(ready[1]) + int'(ready[2]);
        if (count != 0) begin
          choice = $urandom % 3;
          while (!ready[choice]) choice = (choice + 1) % 3;
          tx_valid <= 1;
          tx_vc <= 2'(choice);
          case (choice)
            0: tx_flit <= tx_queue_0[0];
            1: tx_flit <= tx_queue_1[0];
            default: tx_flit <= tx_queue_2[0];
          endcase
          case (choice)
            0: void'(tx_queue_0.pop_front());
            1: void'(tx_queue_1.pop_front());
            default: void'(tx_queue_2.pop_front());
          endcase
          tx_count[choice]--;
          sent[choice]++;
        end
      end
    end
  end

  // Receiver: arrivals, link checks and credit returns
  always @(posedge clk) begin
    if (!rx_seeded) begin
      seed_process(32'(Seed) * 977 + 2);
      rx_seeded = 1;
    end
    cycle <= cycle + 1;
    rx_credit <= 0;
    rx_bubble <= 0;
    rx_mark_req <= 0;
    if (rst_n && enabled && rx_mark_ask_next) begin
      rx_mark_req <= 1;
      rx_mark_ask_next = 0;
      rx_mark_asked = 1;
    end
    if (rst_n && enabled && rx_mark_ack) begin
      if (!rx_mark_asked) fail(Name, "mark acknowledgement without a request");
      rx_mark_asked = 0;
      rx_mark_acks++;
    end
    if (rst_n && rx_valid) begin
      int vc;
      int kind;
      vc = int'(rx_vc);
      kind = ftype(rx_flit);
      if (!enabled) fail(Name, "flit from the router on a disabled link");
      if (vc == 3) begin
        fail(Name, "flit on VC3");
      end else begin
        if (vc == 0 && rx_dateline) fail(Name, "flit on VC0 of a dateline link");
        if (vc < 2 && kind > TypeToken)
          fail(Name, $sformatf("management flit 0x%016h on VC%0d", rx_flit, vc));
        if (vc == 2 && kind <= TypeToken)
          fail(Name, $sformatf("spike or token 0x%016h on VC2", rx_flit));
        rx_slots[vc]++;
        received[vc]++;
        if (rx_slots[vc] > rx_initial)
          fail(Name, $sformatf("VC%0d flit without a credit (%0d slots used of %0d)", vc,
                               rx_slots[vc], rx_initial));
        if (vc < 2 && kind == TypeToken) begin
          if (check_tokens && fparity(rx_flit) != (rx_token_base + rx_tokens[vc]) % 2)
            fail(Name, $sformatf("token %0d on VC%0d has parity %0d", rx_tokens[vc], vc,
                                 fparity(rx_flit)));
          rx_tokens[vc]++;
        end
        arrivals.push_back('{vc: vc, flit: rx_flit, cycle: cycle});
        case (vc)
          0: rx_due_0.push_back(due_time());
          1: rx_due_1.push_back(due_time());
          default: rx_due_2.push_back(due_time());
        endcase
      end
    end

    // Return at most one credit per VC per cycle, due times taken in order.
    // A spurious credit goes out in a cycle without a real one.
    if (rst_n && enabled) begin
      bit returned[3];
      returned = '{0, 0, 0};
      if (!credit_hold[0] && rx_due_0.size() != 0 && rx_due_0[0] <= cycle + 1) begin
        void'(rx_due_0.pop_front());
        returned[0] = 1;
      end
      if (!credit_hold[1] && rx_due_1.size() != 0 && rx_due_1[0] <= cycle + 1) begin
        void'(rx_due_1.pop_front());
        returned[1] = 1;
      end
      if (!credit_hold[2] && rx_due_2.size() != 0 && rx_due_2[0] <= cycle + 1) begin
        void'(rx_due_2.pop_front());
        returned[2] = 1;
        rx_bubble <= bubble_next;
        bubble_next = 0;
      end
      for (int v = 0; v < 3; v++) begin
        if (returned[v]) begin
          rx_credit[v] <= 1;
          rx_slots[v]--;
        end else if (spurious[v] != 0) begin
          rx_credit[v] <= 1;
          spurious[v]--;
        end
      end
    end
  end

endmodule

// Testbench constants, flit helpers and the shared failure log

package fa_tb_pkg;

  // Ports and virtual channels
  localparam int East = 0;
  localparam int West = 1;
  localparam int North = 2;
  localparam int South = 3;
  localparam int Local = 4;
  localparam int NumTorus = 4;
  localparam int NumVcs = 3;

  // Flit types
  localparam int TypeSpike = 0;
  localparam int TypeToken = 1;
  localparam int TypeWrite = 2;
  localparam int TypeRead = 3;
  localparam int TypeResponse = 4;

  // Register word addresses
  localparam int RegId = 'h000;
  localparam int RegCtrl = 'h001;
  localparam int RegPosition = 'h002;
  localparam int RegSize = 'h003;
  localparam int RegPortEnable = 'h004;
  localparam int RegCredits = 'h005;
  localparam int RegFlush = 'h006;
  localparam int RegFlushFlags = 'h007;
  localparam int RegRemoteDest = 'h008;
  localparam int RegRemoteAddr = 'h009;
  localparam int RegRemoteWdata = 'h00A;
  localparam int RegRemoteCmd = 'h00B;
  localparam int RegRemoteStatus = 'h00C;
  localparam int RegRemoteRdata = 'h00D;
  localparam int RegRemoteTimeout = 'h00E;
  localparam int RegErrStatus = 'h010;
  localparam int RegErrCount = 'h020;
  localparam int RegTable = 'h400;
  localparam logic [31:0] IdValue = 32'h4641_0180;

  // Error classes
  localparam int ErrTurn = 0;
  localparam int ErrDisabledBranch = 1;
  localparam int ErrNoBranch = 2;
  localparam int ErrBadVc = 3;
  localparam int ErrBadType = 4;
  localparam int ErrDeadChannel = 5;
  localparam int ErrUndeliverable = 6;
  localparam int ErrCreditOverflow = 7;
  localparam int ErrTokenRepeat = 8;
  localparam int ErrSlotOverflow = 9;
  localparam int ErrStrayResponse = 10;
  localparam int ErrInjParity = 11;
  localparam int ErrRemoteReject = 12;
  localparam int NumErrClasses = 13;

  typedef logic [63:0] flit_t;

  // One flit seen on a link or at a core
  typedef struct {
    int    vc;
    flit_t flit;
    longint cycle;
  } arrival_t;

  // Failure log
  int unsigned fail_count = 0;
  string first_failure = "";

  function automatic void fail(string who, string msg);
    if (fail_count == 0) first_failure = {who, ": ", msg};
    fail_count++;
    $display("[%0t] ERROR %s: %s", $time, who, msg);
  endfunction

  function automatic string port_name(int port);
    case (port)
      East: return "east";
      West: return "west";
      North: return "north";
      South: return "south";
      default: return "local";
    endcase
  endfunction

  function automatic int opposite(int port);
    case (port)
      East: return West;
      West: return East;
      North: return South;
      South: return North;
      default: return Local;
    endcase
  endfunction

  function automatic bit is_x_port(int port);
    return port == East || port == West;
  endfunction

  // Datelines
  function automatic bit dateline_out(int port, int x, int y, int width, int height);
    case (port)
      East: return x == width - 1;
      West: return x == 0;
      North: return y == height - 1;
      South: return y == 0;
      default: return 0;
    endcase
  endfunction

  function automatic bit dateline_in(int port, int x, int y, int width, int height);
    case (port)
      West: return x == 0;
      East: return x == width - 1;
      South: return y == 0;
      North: return y == height - 1;
      default: return 0;
    endcase
  endfunction

  // Spike and token fields
  function automatic int ftype(flit_t flit);
    return int'(flit[63:61]);
  endfunction

  function automatic int fparity(flit_t flit);
    return int'(flit[60]);
  endfunction

  function automatic int ftree(flit_t flit);
    return int'(flit[59:48]);
  endfunction

  function automatic int fsrc_x(flit_t flit);
    return int'(flit[47:40]);
  endfunction

  function automatic int fsrc_y(flit_t flit);
    return int'(flit[39:32]);
  endfunction

  // Tests tag every spike with a 32-bit id in the reserved and payload fields
  function automatic int unsigned fid(flit_t flit);
    return flit[31:0];
  endfunction

  function automatic flit_t make_spike(int parity, int tree, int src_x, int src_y,
                                       int unsigned id);
    flit_t flit;
    flit[63:61] = 3'(TypeSpike);
    flit[60] = 1'(parity);
    flit[59:48] = 12'(tree);
    flit[47:40] = 8'(src_x);
    flit[39:32] = 8'(src_y);
    flit[31:0] = id;
    return flit;
  endfunction

  function automatic flit_t make_token(int parity);
    flit_t flit = '0;
    flit[63:61] = 3'(TypeToken);
    flit[60] = 1'(parity);
    return flit;
  endfunction

  function automatic flit_t with_source(flit_t flit, int src_x, int src_y);
    flit[47:40] = 8'(src_x);
    flit[39:32] = 8'(src_y);
    return flit;
  endfunction

  // Management flits
  function automatic flit_t make_mgmt(int kind, int dest_x, int dest_y, int addr, bit error,
                                      logic [31:0] data);
    flit_t flit;
    flit[63:61] = 3'(kind);
    flit[60:53] = 8'(dest_x);
    flit[52:45] = 8'(dest_y);
    flit[44:33] = 12'(addr);
    flit[32] = error;
    flit[31:0] = data;
    return flit;
  endfunction

  function automatic flit_t make_read(int dest_x, int dest_y, int addr, int req_x, int req_y,
                                      int tag);
    logic [31:0] data = '0;
    data[31:24] = 8'(req_x);
    data[23:16] = 8'(req_y);
    data[1:0] = 2'(tag);
    return make_mgmt(TypeRead, dest_x, dest_y, addr, 1'b0, data);
  endfunction

  // Branch rules of the route stage, written from the routing table of the
  // specification. Returns the surviving mask, the VC1 bit per torus output and
  // the number of removed branches per class (TURN, DISABLED_BRANCH, NO_BRANCH).
  function automatic int spike_branches(int in_port, int in_vc, int mask, int port_enable,
                                        int dateline_outputs, output int vc1_mask,
                                        output int turns, output int disabled,
                                        output int no_branch);
    int keep = 0;
    vc1_mask = 0;
    turns = 0;
    disabled = 0;
    no_branch = 0;
    for (int out = 0; out < 5; out++) begin
      bit legal = 1;
      bit vc1 = 0;
      bit dateline = dateline_outputs[out];
      if (!mask[out]) continue;
      if (out == Local) begin
        legal = 1;
      end else if (in_port == Local) begin
        vc1 = dateline;
      end else if (out == in_port) begin
        legal = 0;
      end else if (!is_x_port(in_port) && is_x_port(out)) begin
        legal = 0;
      end else if (is_x_port(in_port) != is_x_port(out)) begin
        vc1 = dateline;
      end else if (in_vc == 0) begin
        vc1 = dateline;
      end else begin
        legal = !dateline;
        vc1 = 1;
      end
      if (!legal) begin
        turns++;
        continue;
      end
      if (out != Local && !port_enable[out]) begin
        disabled++;
        continue;
      end
      keep |= 1 << out;
      if (vc1) vc1_mask |= 1 << out;
    end
    if (keep == 0) no_branch = 1;
    return keep;
  endfunction

  // Random numbers. Every process has its own generator, which this simulator
  // seeds the same in every run, so each process that draws numbers seeds
  // itself from run_seed first. The bench sets run_seed at time zero.
  int unsigned run_seed = 1;

  function automatic void seed_process(int unsigned salt);
    process::self().srandom(int'(run_seed * 32'd2654435761 + salt));
  endfunction

  function automatic int unsigned pick(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

endpackage

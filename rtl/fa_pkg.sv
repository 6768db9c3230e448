// Shared definitions of the Fritillary-AER router

package fa_pkg;

  // Sizes
  localparam int unsigned FlitWidth = 64;
  localparam int unsigned NumPorts = 5;
  localparam int unsigned NumTorus = 4;
  localparam int unsigned NumVcs = 3;
  localparam int unsigned VcWidth = 2;
  // Slot geometry of the shipped build. Units that hold slots take the slot
  // count as a parameter and derive their own widths, and the testbenches use these.
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned SlotsPerVc = 8;
  localparam int unsigned NumSlots = NumVcs * SlotsPerVc;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned SlotIdxWidth = $clog2(SlotsPerVc);
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned CreditWidth = 4;
  localparam int unsigned MaxCredits = 8;
  localparam int unsigned CoordWidth = 8;
  localparam int unsigned TreeWidth = 12;
  localparam int unsigned NumTrees = 4096;
  localparam int unsigned MaskWidth = NumPorts;
  localparam int unsigned RegAddrWidth = 12;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned PayloadWidth = 16;
  localparam int unsigned TagWidth = 2;
  localparam int unsigned PortWidth = 3;

  // Header sideband of a slot: type, parity and tree ID of a spike, or type and
  // destination of a management flit, the top bits of the flit
  localparam int unsigned HeadWidth = 19;
  localparam int unsigned HeadLsb = FlitWidth - HeadWidth;

  // Slot memory: two banks per input, the even and the odd slots of every
  // pool, each in its own macro with one read port
  localparam int unsigned NumBanks = 2;
  localparam int unsigned SlotMemWords = 64;

  // Route table geometry: four entries per word, one entry per byte
  localparam int unsigned EntriesPerWord = 4;
  localparam int unsigned TableWords = NumTrees / EntriesPerWord;
  localparam int unsigned TableWordWidth = $clog2(TableWords);
  localparam int unsigned EntryBits = 8;

  // Port indices
  localparam int unsigned PortEast = 0;
  localparam int unsigned PortWest = 1;
  localparam int unsigned PortNorth = 2;
  localparam int unsigned PortSouth = 3;
  localparam int unsigned PortLocal = 4;

  // Virtual channels
  localparam int unsigned Vc0 = 0;
  localparam int unsigned Vc1 = 1;
  localparam int unsigned Vc2 = 2;

  // Flush channel numbering: torus channel is port * 2 + vc, then local
  localparam int unsigned NumSpikeChans = 2 * NumTorus;
  localparam int unsigned NumFlushChans = NumSpikeChans + 1;
  localparam int unsigned FlushLocalChan = NumSpikeChans;

  typedef enum logic [2:0] {
    FlitSpike = 3'd0,
    FlitToken = 3'd1,
    FlitWrite = 3'd2,
    FlitRead  = 3'd3,
    FlitResp0 = 3'd4,
    FlitResp1 = 3'd5,
    FlitResp2 = 3'd6,
    FlitResp3 = 3'd7
  } flit_type_e;

  // Spike and flush token layout
  typedef struct packed {
    flit_type_e              ftype;
    logic                    parity;
    logic [TreeWidth-1:0]    tree;
    logic [CoordWidth-1:0]   src_x;
    logic [CoordWidth-1:0]   src_y;
    logic [15:0]             reserved;
    logic [PayloadWidth-1:0] payload;
  } spike_flit_t;

  // Management write, read and response layout
  typedef struct packed {
    flit_type_e              ftype;
    logic [CoordWidth-1:0]   dest_x;
    logic [CoordWidth-1:0]   dest_y;
    logic [RegAddrWidth-1:0] addr;
    logic                    error;
    logic [DataWidth-1:0]    data;
  } mgmt_flit_t;

  // Requester fields inside the data word of a read
  typedef struct packed {
    logic [CoordWidth-1:0] req_x;
    logic [CoordWidth-1:0] req_y;
    logic [13:0]           reserved;
    logic [TagWidth-1:0]   tag;
  } read_info_t;

  // Configuration held in the management registers
  typedef struct packed {
    logic                                 enable;
    logic [CoordWidth-1:0]                my_x;
    logic [CoordWidth-1:0]                my_y;
    logic [CoordWidth-1:0]                width_m1;
    logic [CoordWidth-1:0]                height_m1;
    logic [NumTorus-1:0]                  port_en;
    logic [NumTorus-1:0][CreditWidth-1:0] init_credits;
  } cfg_t;

  // Error classes
  typedef enum logic [3:0] {
    ErrTurn           = 4'd0,
    ErrDisabledBranch = 4'd1,
    ErrNoBranch       = 4'd2,
    ErrBadVc          = 4'd3,
    ErrBadType        = 4'd4,
    ErrDeadChannel    = 4'd5,
    ErrUndeliverable  = 4'd6,
    ErrCreditOverflow = 4'd7,
    ErrTokenRepeat    = 4'd8,
    ErrSlotOverflow   = 4'd9,
    ErrStrayResponse  = 4'd10,
    ErrInjParity      = 4'd11,
    ErrRemoteReject   = 4'd12
  } err_class_e;

  localparam int unsigned NumErr = 13;
  localparam int unsigned ErrIncWidth = 5;
  typedef logic [NumErr-1:0][ErrIncWidth-1:0] err_inc_t;

  // Error sources, in the order of the management unit's input
  localparam int unsigned ErrSrcInput = 0;
  localparam int unsigned ErrSrcRoute = NumPorts;
  localparam int unsigned ErrSrcOutput = 2 * NumPorts;
  localparam int unsigned ErrSrcLocal = 2 * NumPorts + NumTorus;
  localparam int unsigned ErrSrcFlush = ErrSrcLocal + 1;
  localparam int unsigned NumErrSrc = ErrSrcFlush + 1;

  // Register word addresses (byte address bits 13:2)
  localparam logic [RegAddrWidth-1:0] RegId = 12'h000;
  localparam logic [RegAddrWidth-1:0] RegCtrl = 12'h001;
  localparam logic [RegAddrWidth-1:0] RegPosition = 12'h002;
  localparam logic [RegAddrWidth-1:0] RegSize = 12'h003;
  localparam logic [RegAddrWidth-1:0] RegPortEnable = 12'h004;
  localparam logic [RegAddrWidth-1:0] RegCredits = 12'h005;
  localparam logic [RegAddrWidth-1:0] RegFlush = 12'h006;
  localparam logic [RegAddrWidth-1:0] RegFlushFlags = 12'h007;
  localparam logic [RegAddrWidth-1:0] RegRemoteDest = 12'h008;
  localparam logic [RegAddrWidth-1:0] RegRemoteAddr = 12'h009;
  localparam logic [RegAddrWidth-1:0] RegRemoteWdata = 12'h00A;
  localparam logic [RegAddrWidth-1:0] RegRemoteCmd = 12'h00B;
  localparam logic [RegAddrWidth-1:0] RegRemoteStatus = 12'h00C;
  localparam logic [RegAddrWidth-1:0] RegRemoteRdata = 12'h00D;
  localparam logic [RegAddrWidth-1:0] RegRemoteTimeout = 12'h00E;
  localparam logic [RegAddrWidth-1:0] RegErrStatus = 12'h010;
  localparam logic [RegAddrWidth-1:0] RegErrCountBase = 12'h020;
  localparam logic [RegAddrWidth-1:0] RegTableBase = 12'h400;

  localparam logic [DataWidth-1:0] BlockId = 32'h4641_0181;

  // Port helpers
  function automatic logic [PortWidth-1:0] opposite_port(input logic [PortWidth-1:0] port);
    case (port)
      PortWidth'(PortEast): opposite_port = PortWidth'(PortWest);
      PortWidth'(PortWest): opposite_port = PortWidth'(PortEast);
      PortWidth'(PortNorth): opposite_port = PortWidth'(PortSouth);
      PortWidth'(PortSouth): opposite_port = PortWidth'(PortNorth);
      default: opposite_port = PortWidth'(PortLocal);
    endcase
  endfunction

  function automatic logic is_x_port(input logic [PortWidth-1:0] port);
    is_x_port = (port == PortWidth'(PortEast)) || (port == PortWidth'(PortWest));
  endfunction

  function automatic logic is_y_port(input logic [PortWidth-1:0] port);
    is_y_port = (port == PortWidth'(PortNorth)) || (port == PortWidth'(PortSouth));
  endfunction

  // The helpers below take the whole configuration to keep call sites short,
  // so most of its fields are unused in each one.
  /* verilator lint_off UNUSEDSIGNAL */

  // A torus port's link wraps around its ring, in both directions
  function automatic logic is_dateline(input cfg_t cfg, input logic [PortWidth-1:0] port);
    case (port)
      PortWidth'(PortEast): is_dateline = (cfg.my_x == cfg.width_m1);
      PortWidth'(PortWest): is_dateline = (cfg.my_x == '0);
      PortWidth'(PortNorth): is_dateline = (cfg.my_y == cfg.height_m1);
      PortWidth'(PortSouth): is_dateline = (cfg.my_y == '0);
      default: is_dateline = 1'b0;
    endcase
  endfunction

  typedef struct packed {
    logic legal;
    logic turn_fault;
    logic vc1;
  } branch_t;

  // Spike branch rules: U-turns, Y to X turns and a second dateline crossing on
  // VC1 are turn faults. The local output is always legal and ignores vc1.
  function automatic branch_t spike_branch(input logic [PortWidth-1:0] in_port, input logic in_vc1,
                                           input logic [PortWidth-1:0] out_port,
                                           input logic out_dateline);
    spike_branch = '0;
    if (out_port == PortWidth'(PortLocal)) begin
      spike_branch.legal = 1'b1;
    end else if (in_port == PortWidth'(PortLocal)) begin
      spike_branch.legal = 1'b1;
      spike_branch.vc1   = out_dateline;
    end else if (out_port == in_port) begin
      spike_branch.turn_fault = 1'b1;
    end else if (is_y_port(in_port) && is_x_port(out_port)) begin
      spike_branch.turn_fault = 1'b1;
    end else if (out_port != opposite_port(in_port)) begin
      spike_branch.legal = 1'b1;
      spike_branch.vc1   = out_dateline;
    end else if (out_dateline && in_vc1) begin
      spike_branch.turn_fault = 1'b1;
    end else begin
      spike_branch.legal = 1'b1;
      spike_branch.vc1   = in_vc1 || out_dateline;
    end
  endfunction

  // Management routing: X first, shorter way round each ring, ties east or north
  typedef struct packed {
    logic                 in_torus;
    logic [PortWidth-1:0] port;
  } mgmt_route_t;

  function automatic mgmt_route_t mgmt_route(input cfg_t cfg, input logic [CoordWidth-1:0] dest_x,
                                             input logic [CoordWidth-1:0] dest_y);
    logic [CoordWidth:0] width;
    logic [CoordWidth:0] height;
    logic [CoordWidth:0] dist_x;
    logic [CoordWidth:0] dist_y;
    width = {1'b0, cfg.width_m1} + 1'b1;
    height = {1'b0, cfg.height_m1} + 1'b1;
    dist_x = (dest_x >= cfg.my_x) ? {1'b0, dest_x} - {1'b0, cfg.my_x}
                                  : {1'b0, dest_x} + width - {1'b0, cfg.my_x};
    dist_y = (dest_y >= cfg.my_y) ? {1'b0, dest_y} - {1'b0, cfg.my_y}
                                  : {1'b0, dest_y} + height - {1'b0, cfg.my_y};
    mgmt_route.in_torus = (dest_x <= cfg.width_m1) && (dest_y <= cfg.height_m1);
    if (dist_x != '0) begin
      mgmt_route.port = ({dist_x, 1'b0} <= {1'b0, width}) ? PortWidth'(PortEast)
                                                          : PortWidth'(PortWest);
    end else if (dist_y != '0) begin
      mgmt_route.port = ({dist_y, 1'b0} <= {1'b0, height}) ? PortWidth'(PortNorth)
                                                           : PortWidth'(PortSouth);
    end else begin
      mgmt_route.port = PortWidth'(PortLocal);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A VC2 flit continues straight when it leaves opposite the port it came in on
  function automatic logic mgmt_continues(input logic [PortWidth-1:0] in_port,
                                          input logic [PortWidth-1:0] out_port);
    mgmt_continues = (in_port != PortWidth'(PortLocal)) && (out_port == opposite_port(in_port));
  endfunction

  // Management hops that break the turn rules: a U-turn, or y into x
  function automatic logic mgmt_turn_fault(input logic [PortWidth-1:0] in_port,
                                           input logic [PortWidth-1:0] out_port);
    mgmt_turn_fault = (in_port != PortWidth'(PortLocal)) &&
        ((out_port == in_port) || (is_y_port(in_port) && is_x_port(out_port)));
  endfunction

  function automatic logic is_response(input logic [FlitWidth-1:0] flit);
    is_response = flit[FlitWidth-1];
  endfunction

endpackage

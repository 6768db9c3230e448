// Remote access requester

// A command from the register block builds one management flit and offers it to
// the injection stage. A write ends when the flit has been handed to the local
// input. A read then waits for the response with its tag and address, or for
// the timeout. A read that times out, or is aborted after the injection stage
// took its flit, keeps its tag held until the late response or a free command
// releases it, so that the late response can never complete a later read.
// Abort never withdraws a flit that the injection stage has already taken,
// because that stage must hold its flit until the local input accepts it.
module fa_mgmt_remote
  import fa_pkg::*;
#(
    parameter int unsigned TimeoutWidth = 24,
    parameter int unsigned NumTags      = 4
) (
    input logic clk,
    input logic rst_n,
    // Only the coordinates and the torus size are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Command and its registers
    input logic [  CoordWidth-1:0] dest_x,
    input logic [  CoordWidth-1:0] dest_y,
    input logic [RegAddrWidth-1:0] addr,
    input logic [   DataWidth-1:0] wdata,
    input logic [TimeoutWidth-1:0] timeout_cycles,
    input logic                    cmd_write,
    input logic                    cmd_read,
    input logic                    cmd_abort,
    input logic [     NumTags-1:0] cmd_free,

    // Status
    output logic                 busy,
    output logic                 done,
    output logic                 error,
    output logic                 timed_out,
    output logic [  NumTags-1:0] held_tags,
    output logic [DataWidth-1:0] rdata,

    // Flit toward the injection stage
    output logic                 out_valid,
    output logic [FlitWidth-1:0] out_flit,
    input  logic                 out_load,
    input  logic                 out_sent,

    // Responses from the local output
    input  logic                 rsp_valid,
    input  logic [FlitWidth-1:0] rsp_flit,
    output logic                 stray,

    // Read in flight
    output logic                read_waiting,
    output logic [TagWidth-1:0] read_tag
);

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseOffer,
    PhaseStage,
    PhaseWait
  } phase_e;

  phase_e                        phase;
  logic                          is_read_q;
  logic       [    TagWidth-1:0] tag_q;
  logic       [RegAddrWidth-1:0] addr_q;
  logic       [    TagWidth-1:0] next_tag;
  logic       [TimeoutWidth-1:0] timer;
  logic       [  TimeoutWidth:0] elapsed;
  mgmt_flit_t                    flit_q;

  // Response matching
  // A response is matched on its tag and address, so its destination is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  mgmt_flit_t                    rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    TagWidth-1:0] rsp_tag;
  logic                          rsp_match;
  logic                          timeout_hit;

  assign rsp = rsp_flit;
  assign rsp_tag = rsp.ftype[TagWidth-1:0];
  assign rsp_match = rsp_valid && (phase == PhaseWait) && (rsp_tag == tag_q) && (rsp.addr == addr_q);
  assign stray = rsp_valid && !rsp_match;

  assign elapsed = {1'b0, timer} + 1'b1;
  assign timeout_hit = (phase == PhaseWait) && !rsp_match && (timeout_cycles != '0) &&
                       (elapsed >= {1'b0, timeout_cycles});

  // Read whose flit has left or is leaving
  logic read_sent;

  assign read_sent = is_read_q && (((phase == PhaseOffer) && out_load) ||
                                   (phase == PhaseStage) || (phase == PhaseWait));

  // Next free tag from the rotating counter
  // The tag of a read in flight counts as used, so a read started together
  // with an abort never takes the tag of the read it ends.
  logic [ NumTags-1:0] tags_in_use;
  logic                tag_found;
  logic [TagWidth-1:0] tag_pick;

  assign tags_in_use = held_tags | ((busy && is_read_q) ? NumTags'(1) << tag_q : '0);

  always_comb begin
    tag_found = 1'b0;
    tag_pick  = next_tag;
    for (int step = 0; step < NumTags; step++) begin
      if (!tag_found && !tags_in_use[next_tag+TagWidth'(step)]) begin
        tag_found = 1'b1;
        tag_pick  = next_tag + TagWidth'(step);
      end
    end
  end

  // Command checks and the new flit
  logic       start;
  logic       outside;
  logic       refused;
  mgmt_flit_t new_flit;
  read_info_t info;

  assign start   = cmd_write || cmd_read;
  assign outside = (dest_x > cfg.width_m1) || (dest_y > cfg.height_m1);
  assign refused = outside || (cmd_read && !tag_found);

  always_comb begin
    info            = '0;
    info.req_x      = cfg.my_x;
    info.req_y      = cfg.my_y;
    info.tag        = tag_pick;

    new_flit        = '0;
    new_flit.ftype  = cmd_read ? FlitRead : FlitWrite;
    new_flit.dest_x = dest_x;
    new_flit.dest_y = dest_y;
    new_flit.addr   = addr;
    new_flit.data   = cmd_read ? info : wdata;
  end

  // Command state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase     <= PhaseIdle;
      is_read_q <= 1'b0;
      tag_q     <= '0;
      next_tag  <= '0;
      done      <= 1'b0;
      error     <= 1'b0;
      timed_out <= 1'b0;
      held_tags <= '0;
    end else begin
      // A tag held in this cycle stays held
      held_tags <= held_tags & ~cmd_free;

      // Progress of the access in flight
      unique case (phase)
        PhaseOffer: begin
          if (out_load) begin
            phase <= PhaseStage;
          end
        end
        PhaseStage: begin
          if (out_sent) begin
            phase <= is_read_q ? PhaseWait : PhaseIdle;
            done  <= !is_read_q;
          end
        end
        PhaseWait: begin
          if (rsp_match) begin
            phase <= PhaseIdle;
            done  <= 1'b1;
            error <= rsp.error;
          end else if (timeout_hit) begin
            phase            <= PhaseIdle;
            done             <= 1'b1;
            timed_out        <= 1'b1;
            held_tags[tag_q] <= 1'b1;
          end
        end
        default: ;
      endcase

      // A late response frees its held tag
      if (stray && held_tags[rsp_tag]) begin
        held_tags[rsp_tag] <= 1'b0;
      end

      // Abort holds the tag of a read that has left and is not answered now
      if (cmd_abort) begin
        phase <= PhaseIdle;
        if (read_sent && !rsp_match) begin
          held_tags[tag_q] <= 1'b1;
        end
      end

      if (start) begin
        done      <= refused;
        error     <= refused;
        timed_out <= 1'b0;
        if (refused) begin
          phase <= PhaseIdle;
        end else begin
          phase     <= PhaseOffer;
          is_read_q <= cmd_read;
          if (cmd_read) begin
            tag_q    <= tag_pick;
            next_tag <= tag_pick + 1'b1;
          end
        end
      end
    end
  end

  // Flit, address and timer
  always_ff @(posedge clk) begin
    if (start && !refused) begin
      flit_q <= new_flit;
      addr_q <= addr;
    end
  end

  always_ff @(posedge clk) begin
    if (phase == PhaseStage) begin
      timer <= '0;
    end else if (phase == PhaseWait) begin
      timer <= elapsed[TimeoutWidth-1:0];
    end
  end

  // Read data of the last completed read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata <= '0;
    end else if (rsp_match) begin
      rdata <= rsp.data;
    end
  end

  assign busy = (phase != PhaseIdle);
  assign out_valid = (phase == PhaseOffer);
  assign out_flit = flit_q;
  assign read_waiting = (phase == PhaseWait);
  assign read_tag = tag_q;

endmodule
